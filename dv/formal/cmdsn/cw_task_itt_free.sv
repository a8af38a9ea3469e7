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
    output logic             probe_overflowed,
    output hash_loc_t        insert_loc,
    input  logic             insert,
    input  task_t            insert_task,
    input  logic             remove,
    input  hash_loc_t        remove_loc,
    input  task_t            remove_task,
    input  logic             lookup,
    input  logic             search,
    output logic             search_busy,
    output logic             search_ready,
    output logic             lookup_found,
    output task_t            lookup_task
);

  // Answer from the ITT bits, which the harness drives freely, because the table only steers lookups
  assign probe_overflowed = probe_itt[0];
  assign insert_loc = '0;
  assign search_busy = probe_itt[1];
  assign search_ready = probe_itt[2];
  assign lookup_found = probe_itt[3];
  assign lookup_task = task_t'(probe_itt[31:4]);

  logic unused;
  assign unused = ^{clk, rst_n, probe_set, probe_session, insert, insert_task, remove, remove_loc,
                    remove_task, lookup, search};

endmodule
