// Error recovery stop testbench

module tb_erl_stop;
  import cw_pkg::*;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // ------------------------------------------------------------------------
  // Interfaces and the unit
  // ------------------------------------------------------------------------
  cw_cfg_if cfg_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(.T(rx_error_t)) rx_error (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(.T(recover_t)) fw_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(.T(conn_event_t)) tcprx_event (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(.T(conn_event_t)) tcptx_event (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(.T(conn_t)) pdurx_stopped (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(.T(dma_error_t)) axi_error (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(.T(tx_work_t)) tx_work (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(.T(reject_header_t)) reject_header (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(.T(recover_t)) recover (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(.T(conn_cmd_t)) tcptx_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(.T(conn_cmd_t)) pdurx_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(.T(conn_cmd_t)) tcprx_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(.T(conn_event_t)) event_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(pdu_tx_ctx_t),
      .Depth(ConnCount)
  ) pdu_tx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(sess_cfg_t),
      .Depth(SessCount)
  ) sess_cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(sess_seq_t),
      .Depth(SessCount)
  ) sess_seq (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(task_cmd_t),
      .Depth(TaskCount)
  ) task_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(task_tx_t),
      .Depth(TaskCount)
  ) task_tx (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic busy;

  cw_erl u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg_bus),
      .busy         (busy),
      .rx_error     (rx_error),
      .fw_cmd       (fw_cmd),
      .tcprx_event  (tcprx_event),
      .tcptx_event  (tcptx_event),
      .pdurx_stopped(pdurx_stopped),
      .axi_error    (axi_error),
      .tx_work      (tx_work),
      .reject_header(reject_header),
      .recover      (recover),
      .tcptx_cmd    (tcptx_cmd),
      .pdurx_cmd    (pdurx_cmd),
      .tcprx_cmd    (tcprx_cmd),
      .event_out    (event_out),
      .pdu_tx       (pdu_tx),
      .sess_cfg     (sess_cfg),
      .sess_seq     (sess_seq),
      .task_cmd     (task_cmd),
      .task_tx      (task_tx)
  );

  // No context is read by the stops
  assign pdu_tx.req_ready = 1'b1;
  assign pdu_tx.rsp_valid = 1'b0;
  assign pdu_tx.rsp_data = '0;
  assign sess_cfg.req_ready = 1'b1;
  assign sess_cfg.rsp_valid = 1'b0;
  assign sess_cfg.rsp_data = '0;
  assign sess_seq.req_ready = 1'b1;
  assign sess_seq.rsp_valid = 1'b0;
  assign sess_seq.rsp_data = '0;
  assign task_cmd.req_ready = 1'b1;
  assign task_cmd.rsp_valid = 1'b0;
  assign task_cmd.rsp_data = '0;
  assign task_tx.req_ready = 1'b1;
  assign task_tx.rsp_valid = 1'b0;
  assign task_tx.rsp_data = '0;
  assign rx_error.valid = 1'b0;
  assign rx_error.data = '0;
  assign tcprx_event.valid = 1'b0;
  assign tcprx_event.data = '0;

  // ------------------------------------------------------------------------
  // Outputs, recorded as they are taken
  // ------------------------------------------------------------------------
  conn_cmd_t   seen_tcptx[$];
  conn_cmd_t   seen_pdurx[$];
  conn_cmd_t   seen_tcprx[$];
  conn_event_t seen_events[$];
  recover_t    seen_recover[$];

  assign tx_work.ready = 1'b1;
  assign reject_header.ready = 1'b1;
  assign recover.ready = 1'b1;
  assign tcptx_cmd.ready = 1'b1;
  assign pdurx_cmd.ready = 1'b1;
  assign tcprx_cmd.ready = 1'b1;
  logic events_taken = 1'b1;
  assign event_out.ready = events_taken;

  always @(posedge clk) begin
    if (rst_n) begin
      if (tcptx_cmd.valid) seen_tcptx.push_back(tcptx_cmd.data);
      if (pdurx_cmd.valid) seen_pdurx.push_back(pdurx_cmd.data);
      if (tcprx_cmd.valid) seen_tcprx.push_back(tcprx_cmd.data);
      if (event_out.valid && event_out.ready) seen_events.push_back(event_out.data);
      if (recover.valid) seen_recover.push_back(recover.data);
      if (tx_work.valid) $fatal(1, "tb_erl_stop: transmit work %0d for connection %0d",
                                tx_work.data.kind, tx_work.data.conn);
    end
  end

  // ------------------------------------------------------------------------
  // Stimulus and checks
  // ------------------------------------------------------------------------
  task automatic pulse_fw(recover_kind_e kind, int unsigned conn);
    // offer the message between edges, and hold it until an edge takes it
    @(negedge clk);
    fw_cmd.data = '{kind: kind, conn: conn_t'(conn), default: '0};
    fw_cmd.valid = 1'b1;
    while (!fw_cmd.ready) @(negedge clk);
    @(negedge clk);
    fw_cmd.valid = 1'b0;
  endtask

  task automatic pulse_stopped(int unsigned conn);
    // offer the message between edges, and hold it until an edge takes it
    @(negedge clk);
    pdurx_stopped.data = conn_t'(conn);
    pdurx_stopped.valid = 1'b1;
    while (!pdurx_stopped.ready) @(negedge clk);
    @(negedge clk);
    pdurx_stopped.valid = 1'b0;
  endtask

  task automatic pulse_tcptx_event(conn_event_e kind, int unsigned conn);
    // offer the message between edges, and hold it until an edge takes it
    @(negedge clk);
    tcptx_event.data = '{conn: conn_t'(conn), kind: kind};
    tcptx_event.valid = 1'b1;
    while (!tcptx_event.ready) @(negedge clk);
    @(negedge clk);
    tcptx_event.valid = 1'b0;
  endtask

  task automatic pulse_axi(int unsigned conn);
    @(negedge clk);
    axi_error.data = '{region: REGION_TASK_BUFFER, conn: conn_t'(conn), write: 1'b0,
                       addr: 40'h1000};
    axi_error.valid = 1'b1;
    @(negedge clk);
    axi_error.valid = 1'b0;
  endtask

  task automatic expect_cmd(string port, conn_cmd_t seen[$], conn_op_e op, int unsigned conn);
    if (seen.size() != 1 || seen[0].op != op || seen[0].conn != conn_t'(conn)) begin
      $fatal(1, "tb_erl_stop: %s got %0d commands, expected op %0d for connection %0d", port,
             seen.size(), op, conn);
    end
  endtask

  task automatic expect_event(conn_event_e kind, int unsigned conn);
    if (seen_events.size() != 1 || seen_events[0].kind != kind ||
        seen_events[0].conn != conn_t'(conn)) begin
      $fatal(1, "tb_erl_stop: %0d events, expected only %0d on connection %0d", seen_events.size(),
             kind, conn);
    end
    if (seen_recover.size() != 1 || seen_recover[0].kind != RECOVER_CONN_DOWN ||
        seen_recover[0].conn != conn_t'(conn)) begin
      $fatal(1, "tb_erl_stop: %0d recovery messages, expected RECOVER_CONN_DOWN of connection %0d",
             seen_recover.size(), conn);
    end
  endtask

  task automatic clear_seen();
    seen_tcptx.delete();
    seen_pdurx.delete();
    seen_tcprx.delete();
    seen_events.delete();
    seen_recover.delete();
  endtask

  // Stop a connection on an AXI error while firmware leaves the event queue full
  task automatic run_full_events();
    int unsigned fin_conns[5] = '{4, 5, 6, 4, 1};

    for (int unsigned conn = 1; conn <= 6; conn++) pulse_fw(RECOVER_CONN_OPEN, conn);
    repeat (20) @(posedge clk);
    clear_seen();

    // Fill the event queue and leave a FIN of connection 1 waiting at the input
    $display("[%0d] firmware stops taking events, five FIN events arrive", cycle);
    @(negedge clk);
    events_taken = 1'b0;
    foreach (fin_conns[index]) pulse_tcptx_event(EVT_PEER_FIN, fin_conns[index]);
    repeat (20) @(posedge clk);
    if (!event_out.valid) $fatal(1, "tb_erl_stop: no event offered to firmware");

    // Check the stop goes out with the queue still full
    $display("[%0d] AXI error on connection 1", cycle);
    pulse_axi(1);
    repeat (20) @(posedge clk);
    expect_cmd("tcptx_cmd", seen_tcptx, CONN_STOP, 1);
    expect_cmd("pdurx_cmd", seen_pdurx, CONN_STOP, 1);
    expect_cmd("tcprx_cmd", seen_tcprx, CONN_STOP, 1);

    // Check the events keep their order once firmware pops again, the down event last
    pulse_stopped(1);
    repeat (20) @(posedge clk);
    if (seen_events.size() != 0 || seen_recover.size() != 0) begin
      $fatal(1, "tb_erl_stop: %0d events and %0d recovery messages while the queue was full",
             seen_events.size(), seen_recover.size());
    end
    $display("[%0d] firmware takes events again", cycle);
    @(negedge clk);
    events_taken = 1'b1;
    repeat (40) @(posedge clk);
    if (seen_events.size() != 6) begin
      $fatal(1, "tb_erl_stop: %0d events after the queue drained, expected 6", seen_events.size());
    end
    foreach (fin_conns[index]) begin
      if (seen_events[index].kind != EVT_PEER_FIN ||
          seen_events[index].conn != conn_t'(fin_conns[index])) begin
        $fatal(1, "tb_erl_stop: event %0d is kind %0d on connection %0d, expected FIN on %0d",
               index, seen_events[index].kind, seen_events[index].conn, fin_conns[index]);
      end
    end
    seen_events = seen_events[5:$];
    expect_event(EVT_DROPPED, 1);
    clear_seen();
  endtask

  initial begin
    fw_cmd.valid = 1'b0;
    fw_cmd.data = '0;
    pdurx_stopped.valid = 1'b0;
    pdurx_stopped.data = '0;
    tcptx_event.valid = 1'b0;
    tcptx_event.data = '0;
    axi_error.valid = 1'b0;
    axi_error.data = '0;
    cfg_bus.cfg = '0;
    cfg_bus.init_done = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    cfg_bus.init_done <= 1'b1;
    repeat (5) @(posedge clk);

    if ($test$plusargs("full_events")) begin
      run_full_events();
      repeat (20) @(posedge clk);
      if (busy) $fatal(1, "tb_erl_stop: unit still busy at the end");
      $display("tb_erl_stop: AXI error stop with a full event queue checked");
      $display("TEST PASSED");
      $finish;
    end

    // open connections 1 to 3
    for (int unsigned conn = 1; conn <= 3; conn++) pulse_fw(RECOVER_CONN_OPEN, conn);
    repeat (20) @(posedge clk);
    clear_seen();

    // An AXI error stops tcptx, pdurx and tcprx without a segment
    $display("[%0d] AXI error on connection 1", cycle);
    pulse_axi(1);
    repeat (20) @(posedge clk);
    expect_cmd("tcptx_cmd", seen_tcptx, CONN_STOP, 1);
    expect_cmd("pdurx_cmd", seen_pdurx, CONN_STOP, 1);
    expect_cmd("tcprx_cmd", seen_tcprx, CONN_STOP, 1);
    if (seen_events.size() != 0) $fatal(1, "tb_erl_stop: event before pdurx has stopped");
    pulse_stopped(1);
    repeat (20) @(posedge clk);
    expect_event(EVT_DROPPED, 1);
    clear_seen();

    // A drop by firmware completes only after tcptx has answered it as its RST is queued
    $display("[%0d] firmware drop of connection 2", cycle);
    pulse_fw(RECOVER_CONN_DOWN, 2);
    repeat (20) @(posedge clk);
    expect_cmd("tcptx_cmd", seen_tcptx, CONN_DROP, 2);
    expect_cmd("pdurx_cmd", seen_pdurx, CONN_STOP, 2);
    expect_cmd("tcprx_cmd", seen_tcprx, CONN_STOP, 2);
    pulse_stopped(2);
    repeat (200) @(posedge clk);
    if (seen_events.size() != 0 || seen_recover.size() != 0) begin
      $fatal(1, "tb_erl_stop: the drop completed before tcptx answered it");
    end
    $display("[%0d] tcptx answers the drop", cycle);
    pulse_tcptx_event(EVT_DROPPED, 2);
    repeat (20) @(posedge clk);
    expect_event(EVT_DROPPED, 2);
    clear_seen();

    // The retransmission limit stops pdurx and tcprx and reports the limit
    $display("[%0d] retransmission limit of connection 3", cycle);
    pulse_tcptx_event(EVT_RETX_LIMIT, 3);
    repeat (20) @(posedge clk);
    if (seen_tcptx.size() != 0) $fatal(1, "tb_erl_stop: command to tcptx after its own drop");
    expect_cmd("pdurx_cmd", seen_pdurx, CONN_STOP, 3);
    expect_cmd("tcprx_cmd", seen_tcprx, CONN_STOP, 3);
    pulse_stopped(3);
    repeat (20) @(posedge clk);
    expect_event(EVT_RETX_LIMIT, 3);

    repeat (20) @(posedge clk);
    if (busy) $fatal(1, "tb_erl_stop: unit still busy at the end");
    $display("tb_erl_stop: AXI error stop, firmware drop and retransmission limit checked");
    $display("TEST PASSED");
    $finish;
  end

endmodule
