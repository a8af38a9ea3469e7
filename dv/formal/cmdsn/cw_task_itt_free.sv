// Free ITT table for the CmdSN order proof

module cw_task_itt
  import cw_pkg::*;
  import cw_task_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  hash_set_t        probe_set,
    input  sess_t            probe_session,
    input  logic      [31:0] probe_itt,
    output logic             insert_ok,
    output hash_loc_t        insert_loc,
    input  logic             insert,
    input  task_t            insert_task,
    input  logic             remove,
    input  hash_loc_t        remove_loc,
    input  logic             lookup,
    output logic             lookup_found,
    output task_t            lookup_task
);

  // Answer from the ITT bits, which the harness drives freely, because the table only steers verdicts
  assign insert_ok = probe_itt[0];
  assign insert_loc = '0;
  assign lookup_found = probe_itt[1];
  assign lookup_task = task_t'(probe_itt[31:2]);

  logic unused;
  assign unused = ^{clk, rst_n, probe_set, probe_session, insert, insert_task, remove, remove_loc, lookup};

endmodule
