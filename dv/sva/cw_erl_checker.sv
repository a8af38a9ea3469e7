// Error recovery checker

module cw_erl_checker
  import cw_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        work_valid,
    input logic                        work_ready,
    input tx_work_t                    work_data,
    input logic                        recover_valid,
    input logic                        recover_ready,
    input recover_t                    recover_data,
    input logic                        tcptx_valid,
    input logic                        tcptx_ready,
    input conn_cmd_t                   tcptx_data,
    input logic                        pdurx_valid,
    input logic                        pdurx_ready,
    input conn_cmd_t                   pdurx_data,
    input logic                        event_valid,
    input logic                        event_ready,
    input conn_event_t                 event_data,
    input logic                        sess_req_valid,
    input logic                        sess_req_ready,
    input logic                        sess_req_write,
    input sess_t                       sess_req_index,
    input logic                        other_req_valid,
    input logic                        other_req_write,
    input logic                        next_req_valid,
    input logic        [ConnCount-1:0] down,
    input logic        [ConnCount-1:0] stopping,
    input logic                        snack_request,
    input logic                        snack_wait,
    input logic                        snack_ready,
    input logic                        session_request,
    input logic                        session_wait,
    input logic                        error_valid,
    input logic                        error_is_snack
);

  // Hold valid and data until each transfer
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && !work_ready |=> work_valid && $stable(
      work_data
  ))
  else $error("cw_erl: tx_work changed before its transfer");

  assert property (@(posedge clk) disable iff (!rst_n)
      recover_valid && !recover_ready |=> recover_valid && $stable(
      recover_data
  ))
  else $error("cw_erl: recover changed before its transfer");

  assert property (@(posedge clk) disable iff (!rst_n)
      tcptx_valid && !tcptx_ready |=> tcptx_valid && $stable(
      tcptx_data
  ))
  else $error("cw_erl: tcptx_cmd changed before its transfer");

  assert property (@(posedge clk) disable iff (!rst_n)
      pdurx_valid && !pdurx_ready |=> pdurx_valid && $stable(
      pdurx_data
  ))
  else $error("cw_erl: pdurx_cmd changed before its transfer");

  assert property (@(posedge clk) disable iff (!rst_n)
      event_valid && !event_ready |=> event_valid && $stable(
      event_data
  ))
  else $error("cw_erl: event_out changed before its transfer");

  assert property (@(posedge clk) disable iff (!rst_n)
      sess_req_valid && !sess_req_ready |=> sess_req_valid && $stable(
      sess_req_index
  ))
  else $error("cw_erl: session read changed before it was accepted");

  // Check the transmit work kinds
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid |-> work_data.kind inside {TXW_REJECT, TXW_STATUS_REPLAY})
  else $error("cw_erl: unexpected transmit work");

  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && work_data.kind == TXW_REJECT |->
      work_data.reason inside {8'(REJECT_DATA_DIGEST), 8'(REJECT_PROTOCOL), 8'(REJECT_IMMEDIATE)})
  else $error("cw_erl: Reject with an unexpected reason");

  // Check that every Reject carries one whole BHS
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid && work_data.kind == TXW_REJECT |-> work_data.length == offset_t'(BhsBytes))
  else $error("cw_erl: Reject whose data is not one BHS");

  assert property (@(posedge clk) disable iff (!rst_n)
      tcptx_valid |-> tcptx_data.op inside {CONN_DROP, CONN_STOP})
  else $error("cw_erl: tcptx command other than CONN_DROP or CONN_STOP");

  assert property (@(posedge clk) disable iff (!rst_n) pdurx_valid |-> pdurx_data.op == CONN_STOP)
  else $error("cw_erl: pdurx command other than CONN_STOP");

  // Check that erl only reads context
  assert property (@(posedge clk) disable iff (!rst_n)
      !(sess_req_valid && sess_req_write) && !other_req_write && !other_req_valid)
  else $error("cw_erl: context write or unused context port in use");

  // Check that the transmit context is read only for the SNACK at the head
  assert property (@(posedge clk) disable iff (!rst_n)
      next_req_valid |-> error_valid && error_is_snack && !snack_ready)
  else $error("cw_erl: transmit context read without a SNACK");

  // Check that the SNACK lookup and the session abort never share the session port
  assert property (@(posedge clk) disable iff (!rst_n)
      !((snack_request || snack_wait) && (session_request || session_wait)))
  else $error("cw_erl: SNACK lookup and session abort read at the same time");

  // Check that a finished lookup belongs to a SNACK still at the input head
  assert property (@(posedge clk) disable iff (!rst_n)
      snack_ready |-> error_valid && error_is_snack && !snack_request && !snack_wait)
  else $error("cw_erl: SNACK lookup result without its SNACK");

  // Check that a stopping connection is down
  assert property (@(posedge clk) disable iff (!rst_n) (stopping & ~down) == '0)
  else $error("cw_erl: a connection is stopping but not down");

  // Check that no control is unknown out of reset
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {work_valid, recover_valid, tcptx_valid, pdurx_valid, event_valid, sess_req_valid}
  ))
  else $error("cw_erl: unknown control");

endmodule

bind cw_erl cw_erl_checker u_cw_erl_checker (
    .clk(clk),
    .rst_n(rst_n),
    .work_valid(tx_work.valid),
    .work_ready(tx_work.ready),
    .work_data(tx_work.data),
    .recover_valid(recover.valid),
    .recover_ready(recover.ready),
    .recover_data(recover.data),
    .tcptx_valid(tcptx_cmd.valid),
    .tcptx_ready(tcptx_cmd.ready),
    .tcptx_data(tcptx_cmd.data),
    .pdurx_valid(pdurx_cmd.valid),
    .pdurx_ready(pdurx_cmd.ready),
    .pdurx_data(pdurx_cmd.data),
    .event_valid(event_out.valid),
    .event_ready(event_out.ready),
    .event_data(event_out.data),
    .sess_req_valid(sess_cfg.req_valid),
    .sess_req_ready(sess_cfg.req_ready),
    .sess_req_write(sess_cfg.req_write),
    .sess_req_index(sess_cfg.req_index),
    .other_req_valid(sess_seq.req_valid || task_cmd.req_valid || task_tx.req_valid),
    .next_req_valid(pdu_tx.req_valid),
    .other_req_write(pdu_tx.req_write || sess_seq.req_write || task_cmd.req_write ||
                     task_tx.req_write),
    .down(down_q),
    .stopping(stopping_q),
    .snack_request(snack_request_q),
    .snack_wait(snack_wait_q),
    .snack_ready(snack_ready_q),
    .session_request(session_request_q),
    .session_wait(session_wait_q),
    .error_valid(error_valid),
    .error_is_snack(error_head.kind == RXERR_SNACK)
);
