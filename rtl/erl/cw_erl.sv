// Error recovery

module cw_erl
  import cw_pkg::*;
  import cw_erl_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
           cw_cfg_if.sink   cfg,
    output logic            busy,
           cw_msg_if.rx     rx_error,
           cw_msg_if.rx     fw_cmd,
           cw_msg_if.rx     tcprx_event,
           cw_msg_if.rx     tcptx_event,
           cw_msg_if.rx     pdurx_stopped,
           cw_msg_if.rx     axi_error,
           cw_msg_if.tx     tx_work,
           cw_msg_if.tx     reject_header,
           cw_msg_if.tx     recover,
           cw_msg_if.tx     tcptx_cmd,
           cw_msg_if.tx     pdurx_cmd,
           cw_msg_if.tx     tcprx_cmd,
           cw_msg_if.tx     event_out,
           cw_ctx_if.client pdu_tx,
           cw_ctx_if.client sess_cfg,
           cw_ctx_if.client sess_seq,
           cw_ctx_if.client task_cmd,
           cw_ctx_if.client task_tx
);

  localparam int unsigned InputDepth = 2;
  localparam int unsigned OutputDepth = 4;
  localparam int unsigned RejectHeaderDepth = 2;
  localparam int unsigned EventDepth = 256;
  localparam int unsigned InputCountWidth = $clog2(InputDepth + 1);
  localparam int unsigned OutputCountWidth = $clog2(OutputDepth + 1);

  // --------------------------------------------------------------------------
  // Input queues
  // --------------------------------------------------------------------------
  logic                                               stopped_valid;
  logic                                               stopped_pop;
  conn_t                                              stopped_head;
  logic                                               error_valid;
  logic                                               error_pop;
  rx_error_t                                          error_head;
  logic                                               rx_event_valid;
  logic                                               rx_event_pop;
  conn_event_t                                        rx_event_head;
  logic                                               tx_event_valid;
  logic                                               tx_event_pop;
  conn_event_t                                        tx_event_head;
  logic                                               command_valid;
  logic                                               command_pop;
  recover_t                                           command_head;
  logic        [SourceCount-1:0][InputCountWidth-1:0] input_count;

  cw_fifo #(
      .Width($bits(conn_t)),
      .Depth(InputDepth)
  ) u_stopped (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pdurx_stopped.valid),
      .push_ready(pdurx_stopped.ready),
      .push_data (pdurx_stopped.data),
      .pop_valid (stopped_valid),
      .pop_ready (stopped_pop),
      .pop_data  (stopped_head),
      .count     (input_count[SOURCE_STOPPED])
  );

  cw_fifo #(
      .Width($bits(rx_error_t)),
      .Depth(InputDepth)
  ) u_error (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rx_error.valid),
      .push_ready(rx_error.ready),
      .push_data (rx_error.data),
      .pop_valid (error_valid),
      .pop_ready (error_pop),
      .pop_data  (error_head),
      .count     (input_count[SOURCE_RX_ERROR])
  );

  cw_fifo #(
      .Width($bits(conn_event_t)),
      .Depth(InputDepth)
  ) u_rx_event (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tcprx_event.valid),
      .push_ready(tcprx_event.ready),
      .push_data (tcprx_event.data),
      .pop_valid (rx_event_valid),
      .pop_ready (rx_event_pop),
      .pop_data  (rx_event_head),
      .count     (input_count[SOURCE_TCPRX_EVENT])
  );

  cw_fifo #(
      .Width($bits(conn_event_t)),
      .Depth(InputDepth)
  ) u_tx_event (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tcptx_event.valid),
      .push_ready(tcptx_event.ready),
      .push_data (tcptx_event.data),
      .pop_valid (tx_event_valid),
      .pop_ready (tx_event_pop),
      .pop_data  (tx_event_head),
      .count     (input_count[SOURCE_TCPTX_EVENT])
  );

  cw_fifo #(
      .Width($bits(recover_t)),
      .Depth(InputDepth)
  ) u_command (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fw_cmd.valid),
      .push_ready(fw_cmd.ready),
      .push_data (fw_cmd.data),
      .pop_valid (command_valid),
      .pop_ready (command_pop),
      .pop_data  (command_head),
      .count     (input_count[SOURCE_FW_CMD])
  );

  assign input_count[SOURCE_SESSION]   = '0;
  assign input_count[SOURCE_AXI_ERROR] = '0;

  // --------------------------------------------------------------------------
  // AXI errors: one pending bit per connection, because dma never waits
  // --------------------------------------------------------------------------
  logic       [ConnCount-1:0] axi_pending_q;
  logic                       axi_valid;
  conn_t                      axi_head;
  logic                       axi_pop;
  dma_error_t                 axi_report;
  logic                       axi_per_conn;

  assign axi_report = axi_error.data;
  assign axi_error.ready = 1'b1;
  assign axi_per_conn = axi_report.region inside {REGION_TASK_BUFFER, REGION_SENSE,
      REGION_REASSEMBLY, REGION_TX_RING, REGION_STATUS_RING, REGION_CONTROL};
  assign axi_valid = axi_pending_q != '0;

  // Serve the lowest connection first
  always_comb begin
    axi_head = '0;
    for (int unsigned index = 0; index < ConnCount; index++) begin
      if (axi_pending_q[ConnCount-1-index]) begin
        axi_head = conn_t'(ConnCount - 1 - index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi_pending_q <= '0;
    end else begin
      if (axi_pop) begin
        axi_pending_q[axi_head] <= 1'b0;
      end
      if (axi_error.valid && axi_per_conn) begin
        axi_pending_q[axi_report.conn] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Session abort: read the session's connections, then drop each one
  // --------------------------------------------------------------------------
  // The SNACK lookup further down shares the session table port
  logic                                snack_request_q;
  logic                                snack_wait_q;
  logic                                snack_ready_q;
  logic                                snack_level_q;
  logic                                snack_busy;
  logic                                snack_head;
  logic                                snack_start;
  sess_t                               snack_session;
  logic                                snack_acknowledged;
  logic                                session_request_q;
  logic                                session_wait_q;
  sess_t                               session_q;
  logic      [        ConnPerSess-1:0] session_mask_q;
  conn_t     [        ConnPerSess-1:0] session_conn_q;
  logic                                session_busy;
  logic                                session_start;
  logic                                session_valid;
  logic      [$clog2(ConnPerSess)-1:0] session_slot;
  conn_t                               session_head;
  logic                                session_pop;
  sess_cfg_t                           session_cfg;

  assign session_busy  = session_request_q || session_wait_q || session_mask_q != '0;
  assign session_valid = session_mask_q != '0;
  assign session_cfg   = sess_cfg.rsp_data;

  // Pick the lowest connection slot still to drop
  always_comb begin
    session_slot = '0;
    for (int unsigned slot = 0; slot < ConnPerSess; slot++) begin
      if (session_mask_q[ConnPerSess-1-slot]) begin
        session_slot = ($clog2(ConnPerSess))'(ConnPerSess - 1 - slot);
      end
    end
  end

  assign session_head = session_conn_q[session_slot];

  // The session abort and the SNACK lookup never read at the same time
  assign sess_cfg.req_valid = session_request_q || snack_request_q;
  assign sess_cfg.req_write = 1'b0;
  assign sess_cfg.req_index = snack_request_q ? snack_session : session_q;
  assign sess_cfg.req_data = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      session_request_q <= 1'b0;
      session_wait_q <= 1'b0;
      session_mask_q <= '0;
    end else begin
      if (session_start) begin
        session_request_q <= 1'b1;
      end else if (session_request_q && sess_cfg.req_ready) begin
        session_request_q <= 1'b0;
        session_wait_q <= 1'b1;
      end
      if (session_wait_q && sess_cfg.rsp_valid && !snack_wait_q) begin
        session_wait_q <= 1'b0;
        session_mask_q <= session_cfg.valid ? session_cfg.conn_valid : '0;
      end else if (session_pop) begin
        session_mask_q[session_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (session_start) begin
      session_q <= sess_t'(command_head.task_index);
    end
    if (session_wait_q && sess_cfg.rsp_valid) begin
      session_conn_q <= session_cfg.conn_index;
    end
  end

  // --------------------------------------------------------------------------
  // SNACK lookup: read the session's recovery level and the connection's next StatSN, then judge
  // a Status SNACK one cycle later
  // --------------------------------------------------------------------------
  logic          next_request_q;
  logic          next_wait_q;
  logic          snack_judge_q;
  sn_t           next_stat_sn_q;
  pdu_tx_ctx_t   next_ctx;
  logic          snack_status;
  sn_t           snack_exp_stat_sn;
  sn_t           snack_beg_run;
  sn_t           snack_run_length;
  sn_t           sent_count;
  sn_t           acked_distance;
  logic          replay_fits;
  logic          replay_q;
  sn_t           replay_sn_q;
  replay_count_t replay_left_q;
  logic          replay_last;
  logic          replay_step;

  assign snack_busy = snack_request_q || snack_wait_q || next_request_q || next_wait_q ||
      snack_judge_q;
  assign snack_head = error_valid && error_head.kind == RXERR_SNACK;
  assign snack_session = sess_t'(error_head.task_index);
  assign snack_start = snack_head && !snack_busy && !snack_ready_q && !session_busy &&
      !session_start;
  assign snack_acknowledged = snack_ready_q && snack_level_q &&
      error_head.bhs[8*BhsFlagsByte+:4] == 4'(SNACK_DATA_ACK);
  assign next_ctx = pdu_tx.rsp_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snack_request_q <= 1'b0;
      snack_wait_q <= 1'b0;
      next_request_q <= 1'b0;
      next_wait_q <= 1'b0;
      snack_judge_q <= 1'b0;
      snack_ready_q <= 1'b0;
    end else begin
      if (snack_start) begin
        snack_request_q <= 1'b1;
      end else if (snack_request_q && sess_cfg.req_ready) begin
        snack_request_q <= 1'b0;
        snack_wait_q <= 1'b1;
      end
      if (snack_wait_q && sess_cfg.rsp_valid) begin
        snack_wait_q <= 1'b0;
      end
      if (snack_start) begin
        next_request_q <= 1'b1;
      end else if (next_request_q && pdu_tx.req_ready) begin
        next_request_q <= 1'b0;
        next_wait_q <= 1'b1;
      end
      if (next_wait_q && pdu_tx.rsp_valid) begin
        next_wait_q <= 1'b0;
      end
      snack_judge_q <= (snack_request_q || snack_wait_q || next_request_q || next_wait_q) &&
          !(snack_request_q || (snack_wait_q && !sess_cfg.rsp_valid)) &&
          !(next_request_q || (next_wait_q && !pdu_tx.rsp_valid));
      if (snack_judge_q) begin
        snack_ready_q <= 1'b1;
      end else if (error_pop) begin
        snack_ready_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (snack_wait_q && sess_cfg.rsp_valid) begin
      snack_level_q <= session_cfg.valid && session_cfg.erl != 2'd0;
    end
    if (next_wait_q && pdu_tx.rsp_valid) begin
      next_stat_sn_q <= next_ctx.stat_sn;
    end
  end

  assign pdu_tx.req_valid = next_request_q;
  assign pdu_tx.req_write = 1'b0;
  assign pdu_tx.req_index = error_head.conn;
  assign pdu_tx.req_data  = '0;

  // Read the big-endian SNACK fields
  always_comb begin
    for (int unsigned byte_index = 0; byte_index < 4; byte_index++) begin
      snack_exp_stat_sn[(3-byte_index)*8+:8] = error_head.bhs[(BhsExpStatSnByte+byte_index)*8+:8];
      snack_beg_run[(3-byte_index)*8+:8] = error_head.bhs[(BhsBegRunByte+byte_index)*8+:8];
      snack_run_length[(3-byte_index)*8+:8] = error_head.bhs[(BhsRunLengthByte+byte_index)*8+:8];
    end
  end

  // A Status SNACK is replayed only when every StatSN it names has been sent, is not yet
  // acknowledged and still sits in the status ring. RunLength 0 names every StatSN sent.
  assign snack_status = snack_level_q && error_head.bhs[8*BhsFlagsByte+:4] == 4'(SNACK_STATUS);
  assign sent_count = next_stat_sn_q - snack_beg_run;
  assign acked_distance = snack_beg_run - snack_exp_stat_sn;
  assign replay_fits = !sent_count[$bits(
      sn_t
  )-1] && sent_count != '0 && sent_count <= sn_t'(ReplayDepth) && !acked_distance[$bits(
      sn_t
  )-1] && snack_run_length <= sent_count;

  // Step through the run, one StatSN per turn
  assign replay_last = replay_left_q == replay_count_t'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_q <= 1'b0;
    end else if (snack_judge_q) begin
      replay_q <= snack_status && replay_fits;
    end else if (error_pop) begin
      replay_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (snack_judge_q) begin
      replay_sn_q   <= snack_beg_run;
      replay_left_q <= replay_count_t'(snack_run_length != '0 ? snack_run_length : sent_count);
    end else if (replay_step) begin
      replay_sn_q   <= replay_sn_q + 32'd1;
      replay_left_q <= replay_left_q - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Source selection
  // --------------------------------------------------------------------------
  // connection state, kept below
  logic        [ConnCount-1:0] down_q;
  logic        [ConnCount-1:0] stopping_q;
  conn_event_e [ConnCount-1:0] cause_q;
  logic        [ConnCount-1:0] echo_q;

  logic [        SourceCount-1:0] source_request;
  logic [        SourceCount-1:0] source_grant;
  logic [$clog2(SourceCount)-1:0] source_index;
  logic                           source_valid;
  logic                           advance;
  logic                           act;
  logic                           axi_bypass;
  logic [$clog2(SourceCount)-1:0] action_index;

  // A stop that sent tcptx a drop completes only once tcptx has answered it, which it does as
  // the RST is queued, so firmware cannot close the connection before its RST. A stop also
  // waits for the events that tcprx and tcptx queued before it, so its down event comes last.
  assign source_request[SOURCE_STOPPED] = stopped_valid &&
      !(stopping_q[stopped_head] && echo_q[stopped_head]) && !rx_event_valid && !tx_event_valid;
  assign source_request[SOURCE_RX_ERROR] = error_valid && (!snack_head || snack_ready_q);
  assign source_request[SOURCE_TCPRX_EVENT] = rx_event_valid;
  assign source_request[SOURCE_TCPTX_EVENT] = tx_event_valid;
  assign source_request[SOURCE_FW_CMD] = command_valid;
  assign source_request[SOURCE_SESSION] = session_valid;
  assign source_request[SOURCE_AXI_ERROR] = axi_valid;

  cw_arbiter #(
      .Count(SourceCount)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (source_request),
      .advance    (advance),
      .grant      (source_grant),
      .grant_index(source_index),
      .grant_valid(source_valid)
  );

  // --------------------------------------------------------------------------
  // Action
  // --------------------------------------------------------------------------
  action_t                     action;
  logic                        outputs_ready;
  logic                        tx_work_ready;
  logic                        reject_header_ready;
  logic                        reject_needed;
  logic                        reject_push;
  logic                        recover_ready;
  logic                        tcptx_cmd_ready;
  logic                        pdurx_cmd_ready;
  logic                        tcprx_cmd_ready;
  logic                        event_ready;

  cw_erl_decide u_decide (
      .source_index      (action_index),
      .stopped_head      (stopped_head),
      .error_head        (error_head),
      .rx_event_head     (rx_event_head),
      .tx_event_head     (tx_event_head),
      .command_head      (command_head),
      .session_head      (session_head),
      .axi_head          (axi_head),
      .down              (down_q),
      .stopping          (stopping_q),
      .cause             (cause_q),
      .echo              (echo_q),
      .session_busy      (session_busy || snack_busy),
      .snack_acknowledged(snack_acknowledged),
      .replay            (replay_q),
      .replay_sn         (replay_sn_q),
      .replay_last       (replay_last),
      .action            (action)
  );

  // Take an AXI error past the arbiter while the event queue is full, because its stop queues no
  // event and must not wait for firmware to pop. The arbiter keeps its grant, so the inputs that
  // wait for the queue keep their order.
  assign axi_bypass = axi_valid && !event_ready;
  assign action_index = axi_bypass ? ($clog2(SourceCount))'(SOURCE_AXI_ERROR) : source_index;

  // Need room only in the queues the action pushes to
  assign reject_needed = action.tx_work_valid && action.tx_work.kind == TXW_REJECT;
  assign outputs_ready = (!action.tx_work_valid || tx_work_ready) &&
      (!reject_needed || reject_header_ready) && (!action.recover_valid || recover_ready) &&
      (!action.tcptx_cmd_valid || tcptx_cmd_ready) &&
      (!action.pdurx_cmd_valid || pdurx_cmd_ready) &&
      (!action.tcprx_cmd_valid || tcprx_cmd_ready) && (!action.event_valid || event_ready);
  assign act = cfg.init_done && (source_valid || axi_bypass) && outputs_ready && !action.hold;
  assign advance = act && !axi_bypass;

  assign stopped_pop = advance && source_grant[SOURCE_STOPPED];
  assign error_pop = advance && source_grant[SOURCE_RX_ERROR] && !action.keep;
  assign replay_step = advance && source_grant[SOURCE_RX_ERROR] && replay_q;
  assign rx_event_pop = advance && source_grant[SOURCE_TCPRX_EVENT];
  assign tx_event_pop = advance && source_grant[SOURCE_TCPTX_EVENT];
  assign command_pop = advance && source_grant[SOURCE_FW_CMD];
  assign session_pop = advance && source_grant[SOURCE_SESSION];
  assign axi_pop = (advance && source_grant[SOURCE_AXI_ERROR]) || (act && axi_bypass);
  assign session_start = act && action.session_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      down_q <= '1;
      stopping_q <= '0;
    end else if (act) begin
      if (action.set_down) begin
        down_q[action.conn] <= 1'b1;
      end
      if (action.clear_down) begin
        down_q[action.conn] <= 1'b0;
      end
      if (action.set_stopping) begin
        stopping_q[action.conn] <= 1'b1;
      end
      if (action.clear_stopping) begin
        stopping_q[action.conn] <= 1'b0;
      end
    end
  end

  // Drop events still to come back from tcptx
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      echo_q <= '0;
    end else if (act) begin
      if (action.set_echo) begin
        echo_q[action.conn] <= 1'b1;
      end
      if (action.clear_echo) begin
        echo_q[action.conn] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (act && action.set_stopping) begin
      cause_q[action.conn] <= action.cause;
    end
  end

  // --------------------------------------------------------------------------
  // Output queues
  // --------------------------------------------------------------------------
  logic [4:0][OutputCountWidth-1:0] output_count;
  logic [$clog2(RejectHeaderDepth+1)-1:0] reject_header_count;
  logic [$clog2(EventDepth+1)-1:0] event_count;

  cw_fifo #(
      .Width($bits(tx_work_t)),
      .Depth(OutputDepth)
  ) u_tx_work (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(act && action.tx_work_valid),
      .push_ready(tx_work_ready),
      .push_data (action.tx_work),
      .pop_valid (tx_work.valid),
      .pop_ready (tx_work.ready),
      .pop_data  (tx_work.data),
      .count     (output_count[0])
  );

  // Send the rejected header beside its Reject, because pdutx copies it into the status ring
  reject_header_t reject_header_data;

  assign reject_push = act && reject_needed;
  assign reject_header_data.conn = action.tx_work.conn;
  assign reject_header_data.bhs = error_head.bhs;

  cw_fifo #(
      .Width($bits(reject_header_t)),
      .Depth(RejectHeaderDepth)
  ) u_reject_header (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(reject_push),
      .push_ready(reject_header_ready),
      .push_data (reject_header_data),
      .pop_valid (reject_header.valid),
      .pop_ready (reject_header.ready),
      .pop_data  (reject_header.data),
      .count     (reject_header_count)
  );

  cw_fifo #(
      .Width($bits(recover_t)),
      .Depth(OutputDepth)
  ) u_recover (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(act && action.recover_valid),
      .push_ready(recover_ready),
      .push_data (action.recover),
      .pop_valid (recover.valid),
      .pop_ready (recover.ready),
      .pop_data  (recover.data),
      .count     (output_count[1])
  );

  cw_fifo #(
      .Width($bits(conn_cmd_t)),
      .Depth(OutputDepth)
  ) u_tcptx_cmd (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(act && action.tcptx_cmd_valid),
      .push_ready(tcptx_cmd_ready),
      .push_data (action.tcptx_cmd),
      .pop_valid (tcptx_cmd.valid),
      .pop_ready (tcptx_cmd.ready),
      .pop_data  (tcptx_cmd.data),
      .count     (output_count[2])
  );

  cw_fifo #(
      .Width($bits(conn_cmd_t)),
      .Depth(OutputDepth)
  ) u_pdurx_cmd (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(act && action.pdurx_cmd_valid),
      .push_ready(pdurx_cmd_ready),
      .push_data (action.pdurx_cmd),
      .pop_valid (pdurx_cmd.valid),
      .pop_ready (pdurx_cmd.ready),
      .pop_data  (pdurx_cmd.data),
      .count     (output_count[3])
  );

  cw_fifo #(
      .Width($bits(conn_cmd_t)),
      .Depth(OutputDepth)
  ) u_tcprx_cmd (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(act && action.tcprx_cmd_valid),
      .push_ready(tcprx_cmd_ready),
      .push_data (action.tcprx_cmd),
      .pop_valid (tcprx_cmd.valid),
      .pop_ready (tcprx_cmd.ready),
      .pop_data  (tcprx_cmd.data),
      .count     (output_count[4])
  );

  // Hold every event that the connections can queue before firmware has to pop, so no input
  // waits for firmware's event queue
  cw_fifo #(
      .Width($bits(conn_event_t)),
      .Depth(EventDepth),
      .Macro(1'b1)
  ) u_event (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(act && action.event_valid),
      .push_ready(event_ready),
      .push_data (action.event_out),
      .pop_valid (event_out.valid),
      .pop_ready (event_out.ready),
      .pop_data  (event_out.data),
      .count     (event_count)
  );

  // --------------------------------------------------------------------------
  // Context ports that the later recovery levels read
  // --------------------------------------------------------------------------
  assign sess_seq.req_valid = 1'b0;
  assign sess_seq.req_write = 1'b0;
  assign sess_seq.req_index = '0;
  assign sess_seq.req_data = '0;
  assign task_cmd.req_valid = 1'b0;
  assign task_cmd.req_write = 1'b0;
  assign task_cmd.req_index = '0;
  assign task_cmd.req_data = '0;
  assign task_tx.req_valid = 1'b0;
  assign task_tx.req_write = 1'b0;
  assign task_tx.req_index = '0;
  assign task_tx.req_data = '0;

  assign busy = input_count != '0 || output_count != '0 || reject_header_count != '0 ||
      event_count != '0 || stopping_q != '0 || session_busy ||
      snack_busy || snack_ready_q || axi_valid;

  // Level 0 reads only the session table; the other ports and the settings serve later levels
  logic unused_inputs;
  assign unused_inputs = ^{
    cfg.cfg,
    next_ctx,
    acked_distance,
    sess_seq.req_ready,
    sess_seq.rsp_valid,
    sess_seq.rsp_data,
    task_cmd.req_ready,
    task_cmd.rsp_valid,
    task_cmd.rsp_data,
    task_tx.req_ready,
    task_tx.rsp_valid,
    task_tx.rsp_data,
    session_cfg,
    axi_report.write,
    axi_report.addr
  };

endmodule
