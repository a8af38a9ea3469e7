// Free ITT table for the CmdSN order proof

module cw_task_itt
  import cw_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  sess_t        probe_session,
    input  logic  [31:0] probe_itt,
    input  logic         insert,
    input  task_t        insert_task,
    input  logic         remove,
    input  task_t        remove_task,
    input  logic         lookup,
    output logic         lookup_found,
    output task_t        lookup_task
);

  // Answer from the ITT bits, which the harness drives freely, because the table only steers lookups
  assign lookup_found = probe_itt[3];
  assign lookup_task = task_t'(probe_itt[31:4]);

  logic unused;
  assign unused = ^{clk, rst_n, probe_session, probe_itt[2:0], insert, insert_task, remove,
                    remove_task, lookup};

endmodule
