// PDU receive check stage checker

module cw_pdurx_check_checker (
    input logic clk,
    input logic rst_n,
    input logic data_failed,
    input logic header_idle,
    input logic hold,
    input logic run_step,
    input logic error_valid
);

  // Check that a data digest error finds the header dispatch idle, so its report can wait there
  assert property (@(posedge clk) disable iff (!rst_n) data_failed |-> header_idle)
  else $error("cw_pdurx_check: data digest error while a header is dispatched");

  // Check that no run is taken while the dispatch owns the place stage input
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !run_step)
  else $error("cw_pdurx_check: run taken while the place stage input is held");

  // Check that no control is unknown out of reset
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {data_failed, hold, run_step, error_valid}
  ))
  else $error("cw_pdurx_check: unknown control");

endmodule

bind cw_pdurx_check cw_pdurx_check_checker u_cw_pdurx_check_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .data_failed(data_failed),
    .header_idle(header_state_q == HEADER_IDLE),
    .hold       (hold),
    .run_step   (run_step),
    .error_valid(error_valid)
);
