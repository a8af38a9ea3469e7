// Error recovery stop testbench

module tb_erl_stop;
  import cw_pkg::*;

  // Events the unit holds for firmware, and the longest an input may wait while they are held
  localparam int unsigned EventDepth = 256;
  localparam int unsigned TakeLimit = 16;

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
  // Cycles an input may wait for its ready, 0 for no limit
  int unsigned take_limit = 0;
  int unsigned longest_wait = 0;

  // Let two threads share an input
  semaphore fw_lock = new(1);
  semaphore stopped_lock = new(1);

  task automatic count_wait(string port, int unsigned waited);
    if (waited > longest_wait) longest_wait = waited;
    if (take_limit != 0 && waited > take_limit) begin
      $fatal(1, "tb_erl_stop: %s input not taken within %0d cycles", port, take_limit);
    end
  endtask

  task automatic pulse_fw(recover_kind_e kind, int unsigned conn, int unsigned task_index = 0);
    int unsigned waited = 0;
    fw_lock.get(1);
    // offer the message between edges, and hold it until an edge takes it
    @(negedge clk);
    fw_cmd.data = '{kind: kind, conn: conn_t'(conn), task_index: task_t'(task_index), default: '0};
    fw_cmd.valid = 1'b1;
    while (!fw_cmd.ready) begin
      @(negedge clk);
      waited++;
      count_wait("fw_cmd", waited);
    end
    @(negedge clk);
    fw_cmd.valid = 1'b0;
    fw_lock.put(1);
  endtask

  task automatic pulse_stopped(int unsigned conn);
    int unsigned waited = 0;
    stopped_lock.get(1);
    // offer the message between edges, and hold it until an edge takes it
    @(negedge clk);
    pdurx_stopped.data = conn_t'(conn);
    pdurx_stopped.valid = 1'b1;
    while (!pdurx_stopped.ready) begin
      @(negedge clk);
      waited++;
      count_wait("pdurx_stopped", waited);
    end
    @(negedge clk);
    pdurx_stopped.valid = 1'b0;
    stopped_lock.put(1);
  endtask

  task automatic pulse_tcptx_event(conn_event_e kind, int unsigned conn);
    int unsigned waited = 0;
    // offer the message between edges, and hold it until an edge takes it
    @(negedge clk);
    tcptx_event.data = '{conn: conn_t'(conn), kind: kind};
    tcptx_event.valid = 1'b1;
    while (!tcptx_event.ready) begin
      @(negedge clk);
      waited++;
      count_wait("tcptx_event", waited);
    end
    @(negedge clk);
    tcptx_event.valid = 1'b0;
  endtask

  task automatic pulse_tcprx_event(conn_event_e kind, int unsigned conn);
    int unsigned waited = 0;
    // offer the message between edges, and hold it until an edge takes it
    @(negedge clk);
    tcprx_event.data = '{conn: conn_t'(conn), kind: kind};
    tcprx_event.valid = 1'b1;
    while (!tcprx_event.ready) begin
      @(negedge clk);
      waited++;
      count_wait("tcprx_event", waited);
    end
    @(negedge clk);
    tcprx_event.valid = 1'b0;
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
    int unsigned fin_conns[$];
    int unsigned other_conns[3] = '{4, 5, 6};

    for (int unsigned conn = 1; conn <= 6; conn++) pulse_fw(RECOVER_CONN_OPEN, conn);
    repeat (20) @(posedge clk);
    clear_seen();

    // Fill the event queue and leave a FIN of connection 1 waiting at the input
    for (int unsigned index = 0; index < EventDepth; index++) begin
      fin_conns.push_back(other_conns[index%3]);
    end
    fin_conns.push_back(1);
    $display("[%0d] firmware stops taking events, %0d FIN events arrive", cycle, fin_conns.size());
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
    repeat (EventDepth + 100) @(posedge clk);
    if (seen_events.size() != fin_conns.size() + 1) begin
      $fatal(1, "tb_erl_stop: %0d events after the queue drained, expected %0d", seen_events.size(),
             fin_conns.size() + 1);
    end
    foreach (fin_conns[index]) begin
      if (seen_events[index].kind != EVT_PEER_FIN ||
          seen_events[index].conn != conn_t'(fin_conns[index])) begin
        $fatal(1, "tb_erl_stop: event %0d is kind %0d on connection %0d, expected FIN on %0d",
               index, seen_events[index].kind, seen_events[index].conn, fin_conns[index]);
      end
    end
    seen_events = seen_events[fin_conns.size():$];
    expect_event(EVT_DROPPED, 1);
    clear_seen();
  endtask

  // Compare a recorded output with the expected one, entry by entry
  task automatic compare_commands(string port, conn_cmd_t seen[$], conn_cmd_t expected[$]);
    if (seen.size() != expected.size()) begin
      $fatal(1, "tb_erl_stop: %s got %0d commands, expected %0d", port, seen.size(),
             expected.size());
    end
    foreach (expected[index]) begin
      if (seen[index] != expected[index]) begin
        $fatal(1, "tb_erl_stop: %s command %0d is op %0d on connection %0d, expected op %0d on %0d",
               port, index, seen[index].op, seen[index].conn, expected[index].op,
               expected[index].conn);
      end
    end
  endtask

  // Let every connection queue its events before firmware pops any. With commands set, firmware
  // stops a quarter of the connections itself and aborts and reassigns tasks meanwhile.
  task automatic run_held_events(bit with_commands, int unsigned hold_cycles);
    int unsigned order[$];
    int unsigned event_conns[$];
    int unsigned quiet_conns[$];
    conn_event_t expected_events[$];
    conn_cmd_t expected_tcptx[$];
    conn_cmd_t expected_pdurx[$];
    conn_cmd_t expected_tcprx[$];
    recover_t expected_down[$];
    recover_t expected_fw[$];
    recover_t seen_down[$];
    recover_t seen_fw[$];
    int unsigned released;
    int unsigned events_pushed;

    for (int unsigned conn = 0; conn < ConnCount; conn++) begin
      pulse_fw(RECOVER_CONN_OPEN, conn);
      if (with_commands && conn % 4 == 3) quiet_conns.push_back(conn);
      else event_conns.push_back(conn);
    end
    repeat (20) @(posedge clk);
    clear_seen();
    take_limit = TakeLimit;
    longest_wait = 0;
    @(negedge clk);
    events_taken = 1'b0;
    $display("[%0d] firmware stops taking events, %0d connections report and go down", cycle,
             event_conns.size());

    fork
      // Report, drop and stop every connection, one step for every connection a round
      begin
        for (int unsigned round = 0; round < 6; round++) begin
          order = event_conns;
          order.shuffle();
          foreach (order[index]) begin
            int unsigned conn = order[index];
            case (round)
              // peer FIN, forwarded at once
              0: begin
                pulse_tcprx_event(EVT_PEER_FIN, conn);
                expected_events.push_back('{conn: conn_t'(conn), kind: EVT_PEER_FIN});
              end
              // drop by firmware: RST, and both receive paths stop
              1: begin
                pulse_fw(RECOVER_CONN_DOWN, conn);
                expected_tcptx.push_back('{op: CONN_DROP, conn: conn_t'(conn)});
                expected_pdurx.push_back('{op: CONN_STOP, conn: conn_t'(conn)});
                expected_tcprx.push_back('{op: CONN_STOP, conn: conn_t'(conn)});
              end
              // a peer RST and a retransmission limit during the stop are forwarded
              2: begin
                pulse_tcprx_event(EVT_PEER_RST, conn);
                expected_events.push_back('{conn: conn_t'(conn), kind: EVT_PEER_RST});
              end
              3: begin
                pulse_tcptx_event(EVT_RETX_LIMIT, conn);
                expected_events.push_back('{conn: conn_t'(conn), kind: EVT_RETX_LIMIT});
              end
              // tcptx answers the drop, which erl swallows
              4: pulse_tcptx_event(EVT_DROPPED, conn);
              // pdurx has stopped: the tasks end, then the down event
              default: begin
                pulse_stopped(conn);
                expected_down.push_back('{kind: RECOVER_CONN_DOWN, conn: conn_t'(conn),
                                          default: '0});
                expected_events.push_back('{conn: conn_t'(conn), kind: EVT_DROPPED});
              end
            endcase
            // space the inputs so they are taken in the order sent
            repeat (6) @(posedge clk);
          end
        end
      end

      // Stop the other connections by firmware and keep sending task commands
      begin
        if (with_commands) begin
          foreach (quiet_conns[index]) begin
            int unsigned conn = quiet_conns[index];
            pulse_stopped(conn);
            expected_down.push_back('{kind: RECOVER_CONN_DOWN, conn: conn_t'(conn), default: '0});
            for (int unsigned step = 0; step < 8; step++) begin
              recover_kind_e kind;
              int unsigned task_index;
              kind = step % 2 == 0 ? RECOVER_TASK_ABORT : RECOVER_REASSIGN;
              task_index = $urandom_range(TaskCount - 1);
              pulse_fw(kind, conn, task_index);
              expected_fw.push_back('{kind: kind, conn: conn_t'(conn),
                                      task_index: task_t'(task_index), default: '0});
              repeat ($urandom_range(20)) @(posedge clk);
            end
          end
        end
      end
    join

    // Drops of connections that firmware stopped itself are reported at once
    if (with_commands) begin
      foreach (quiet_conns[index]) begin
        pulse_fw(RECOVER_CONN_DOWN, quiet_conns[index]);
        expected_events.push_back('{conn: conn_t'(quiet_conns[index]), kind: EVT_DROPPED});
        repeat (3) @(posedge clk);
      end
    end
    take_limit = 0;
    $display("[%0d] every input taken, the longest wait was %0d cycles, %0d events queued", cycle,
             longest_wait, expected_events.size());

    // Hold the events, and check every command has gone out meanwhile
    repeat (hold_cycles) @(posedge clk);
    if (seen_events.size() != 0) $fatal(1, "tb_erl_stop: event taken while firmware held them");
    if (!busy) $fatal(1, "tb_erl_stop: unit not busy while it holds events");
    compare_commands("tcptx_cmd", seen_tcptx, expected_tcptx);
    compare_commands("pdurx_cmd", seen_pdurx, expected_pdurx);
    compare_commands("tcprx_cmd", seen_tcprx, expected_tcprx);
    foreach (seen_recover[index]) begin
      if (seen_recover[index].kind == RECOVER_CONN_DOWN) seen_down.push_back(seen_recover[index]);
      else seen_fw.push_back(seen_recover[index]);
    end
    if (seen_down.size() != expected_down.size() || seen_fw.size() != expected_fw.size()) begin
      $fatal(1, "tb_erl_stop: %0d downs and %0d task commands to task, expected %0d and %0d",
             seen_down.size(), seen_fw.size(), expected_down.size(), expected_fw.size());
    end
    foreach (expected_fw[index]) begin
      if (seen_fw[index] != expected_fw[index]) begin
        $fatal(1, "tb_erl_stop: task command %0d is kind %0d for %0d, expected kind %0d for %0d",
               index, seen_fw[index].kind, seen_fw[index].conn, expected_fw[index].kind,
               expected_fw[index].conn);
      end
    end
    expected_down.sort() with (item.conn);
    seen_down.sort() with (item.conn);
    foreach (expected_down[index]) begin
      if (seen_down[index] != expected_down[index]) begin
        $fatal(1, "tb_erl_stop: connection down %0d names connection %0d, expected %0d", index,
               seen_down[index].conn, expected_down[index].conn);
      end
    end

    // Take the events with random gaps and check each comes out once, in the order queued
    $display("[%0d] firmware takes events again", cycle);
    events_pushed = expected_events.size();
    released = 0;
    while (seen_events.size() < events_pushed && released < 40 * events_pushed) begin
      @(negedge clk);
      events_taken = $urandom_range(3) != 0;
      released++;
    end
    @(negedge clk);
    events_taken = 1'b1;
    repeat (100) @(posedge clk);
    if (seen_events.size() != events_pushed) begin
      $fatal(1, "tb_erl_stop: %0d events came out, expected %0d", seen_events.size(),
             events_pushed);
    end
    foreach (expected_events[index]) begin
      if (seen_events[index] != expected_events[index]) begin
        $fatal(1, "tb_erl_stop: event %0d is kind %0d on connection %0d, expected kind %0d on %0d",
               index, seen_events[index].kind, seen_events[index].conn,
               expected_events[index].kind, expected_events[index].conn);
      end
    end
    $display("[%0d] %0d events came out in order", cycle, events_pushed);
    clear_seen();
  endtask

  initial begin
    fw_cmd.valid = 1'b0;
    fw_cmd.data = '0;
    pdurx_stopped.valid = 1'b0;
    pdurx_stopped.data = '0;
    tcptx_event.valid = 1'b0;
    tcptx_event.data = '0;
    tcprx_event.valid = 1'b0;
    tcprx_event.data = '0;
    axi_error.valid = 1'b0;
    axi_error.data = '0;
    cfg_bus.cfg = '0;
    cfg_bus.init_done = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    cfg_bus.init_done <= 1'b1;
    repeat (5) @(posedge clk);

    if ($test$plusargs("held_events")) begin
      int unsigned hold_cycles;
      int unsigned seed;
      if (!$value$plusargs("hold=%d", hold_cycles)) hold_cycles = 20000;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      run_held_events($test$plusargs("commands"), hold_cycles);
      repeat (20) @(posedge clk);
      if (busy) $fatal(1, "tb_erl_stop: unit still busy at the end");
      $display("tb_erl_stop: events held by firmware checked");
      $display("TEST PASSED");
      $finish;
    end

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
