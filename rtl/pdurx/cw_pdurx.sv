// PDU receive

module cw_pdurx
  import cw_pkg::*;
  import cw_pdurx_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    // Only the DRAM bases of the configuration are used, and the session and task tables are
    // not read by this unit
    // verilator lint_off UNUSEDSIGNAL
           cw_cfg_if.sink      cfg,
    output logic               busy,
    output logic [ConnCount-1:0] error_backlog,
           cw_msg_if.rx        rx_chunk,
           cw_msg_if.tx        hdr_req,
           cw_msg_if.rx        hdr_rsp,
           cw_msg_if.tx        pdu_end,
           cw_msg_if.tx        rx_error,
           cw_msg_if.tx        fw_header,
           cw_msg_if.rx        conn_cmd,
           cw_msg_if.rx        erl_cmd,
           cw_msg_if.tx        stopped,
    // verilator lint_on UNUSEDSIGNAL
           cw_ctx_if.client    pdu_rx,
           cw_ctx_if.client    conn_cfg,
    // verilator lint_off UNUSEDSIGNAL
           cw_ctx_if.client    sess_cfg,
           cw_ctx_if.client    task_cmd,
    // verilator lint_on UNUSEDSIGNAL
           cw_dma_wr_if.client dma_wr
);

  localparam int unsigned InputDepth = 16;
  localparam int unsigned ErrorDepth = 4;

  typedef enum logic [2:0] {
    OPEN_IDLE,
    OPEN_DRAIN,
    OPEN_READ,
    OPEN_RESPONSE,
    OPEN_FETCH,
    OPEN_FETCHED,
    OPEN_WRITE
  } open_state_e;

  // Pipeline enable, from registered room only
  logic        advance;
  logic        place_ready;
  logic        write_ready;
  logic        error_room;

  // Commands from firmware and erl
  logic                 stop_taken;
  logic [ConnCount-1:0] stop_pending_q;
  logic                 stop_valid_q;
  conn_t                stop_conn_q;
  logic                 open_valid_q;
  conn_cmd_t            open_command_q;
  open_state_e open_state_q;
  logic        open_done;
  conn_t       open_conn;

  // Take nothing in reset or in the cycle after it
  logic        running_q;
  logic        accepting;

  always_ff @(posedge clk) begin
    running_q <= rst_n;
  end

  assign accepting = rst_n && running_q && cfg.init_done;

  // Take every command at once, apart from an open behind another open and a stop of the
  // connection that an open is waiting for. Stops then wait for the parse stage as one pending
  // bit per connection, so no command of firmware waits for task or the place stage.
  logic firmware_stop;
  logic firmware_open;
  logic erl_stop;
  logic erl_open;
  logic firmware_take;
  logic erl_take;

  assign firmware_stop = conn_cmd.data.op == CONN_STOP || conn_cmd.data.op == CONN_DROP;
  assign firmware_open = conn_cmd.data.op == CONN_OPEN || conn_cmd.data.op == CONN_UPDATE;
  assign erl_stop = erl_cmd.data.op == CONN_STOP || erl_cmd.data.op == CONN_DROP;
  assign erl_open = erl_cmd.data.op == CONN_OPEN || erl_cmd.data.op == CONN_UPDATE;

  assign conn_cmd.ready = accepting && !(open_valid_q && (firmware_open ||
      (firmware_stop && open_command_q.conn == conn_cmd.data.conn)));
  assign erl_cmd.ready = accepting && !(open_valid_q && (erl_open ||
      open_command_q.conn == erl_cmd.data.conn)) && !(erl_open && conn_cmd.valid && firmware_open);
  assign firmware_take = conn_cmd.valid && conn_cmd.ready;
  assign erl_take = erl_cmd.valid && erl_cmd.ready;

  // Queue stops, and hand pending ones to the parse stage in turn
  logic                 stop_pick_valid;
  conn_t                stop_pick;
  logic [ConnCount-1:0] stop_pick_grant;
  logic [ConnCount-1:0] stop_pending_next;

  cw_arbiter #(
      .Count(ConnCount)
  ) u_stop_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (stop_pending_q),
      .advance    (!stop_valid_q),
      .grant      (stop_pick_grant),
      .grant_index(stop_pick),
      .grant_valid(stop_pick_valid)
  );

  always_comb begin
    stop_pending_next = stop_pending_q;
    if (!stop_valid_q) begin
      stop_pending_next = stop_pending_next & ~stop_pick_grant;
    end
    if (firmware_take && firmware_stop) begin
      stop_pending_next[conn_cmd.data.conn] = 1'b1;
    end
    if (erl_take && erl_stop) begin
      stop_pending_next[erl_cmd.data.conn] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_pending_q <= '0;
      stop_valid_q   <= 1'b0;
    end else begin
      stop_pending_q <= stop_pending_next;
      if (!stop_valid_q) begin
        stop_valid_q <= stop_pick_valid;
      end else if (stop_taken) begin
        stop_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!stop_valid_q) begin
      stop_conn_q <= stop_pick;
    end
  end

  // Hold an open or update until it is done. FIN and CLOSE change nothing here.
  logic open_start;
  logic reopen_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_valid_q <= 1'b0;
    end else if ((firmware_take && firmware_open) || (erl_take && erl_open)) begin
      open_valid_q <= 1'b1;
    end else if (open_done) begin
      open_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (firmware_take && firmware_open) begin
      open_command_q <= conn_cmd.data;
    end else if (erl_take && erl_open) begin
      open_command_q <= erl_cmd.data;
    end
  end

  // Start only after every earlier stop of the connection has entered the pipeline
  assign open_start = open_valid_q && !stop_pending_q[open_conn] &&
      !(stop_valid_q && stop_conn_q == open_conn);
  assign reopen_done = open_done && open_command_q.op == CONN_OPEN;
  assign open_conn = open_command_q.conn;

  // Stopped connections: every connection starts stopped until it is opened
  logic [ConnCount-1:0] conn_stopped_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      conn_stopped_q <= '1;
    end else begin
      if (stop_taken) begin
        conn_stopped_q[stop_conn_q] <= 1'b1;
      end
      if (reopen_done) begin
        conn_stopped_q[open_conn] <= 1'b0;
      end
    end
  end

  // Input beats
  logic                                 input_push;
  logic                                 input_push_ready;
  logic                                 input_pop_valid;
  rx_chunk_t                            input_pop_data;
  logic                                 input_pop;
  logic                                 context_full;
  logic      [$clog2(InputDepth+1)-1:0] input_count;

  // Take no chunk while an open is held, so it applies between the chunks before and after it
  assign rx_chunk.ready = accepting && input_push_ready && !context_full && !open_valid_q;
  assign input_push = rx_chunk.valid && rx_chunk.ready;

  cw_fifo #(
      .Width($bits(rx_chunk_t)),
      .Depth(InputDepth)
  ) u_input_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(input_push),
      .push_ready(input_push_ready),
      .push_data (rx_chunk.data),
      .pop_valid (input_pop_valid),
      .pop_ready (input_pop),
      .pop_data  (input_pop_data),
      .count     (input_count)
  );

  // Context prefetch and write-back
  logic        context_valid;
  logic        context_continue;
  rx_context_t context_data;
  logic        context_pop;
  logic        wb_valid;
  conn_t       wb_conn;
  rx_context_t wb_data;
  logic        context_write_valid;
  conn_t       context_write_conn;
  rx_context_t context_write_data;
  logic        context_hit;
  logic        context_busy;
  rx_context_t open_context;
  logic        fetch_ready;
  logic        fetch_done;
  rx_context_t fetch_data;

  assign context_write_valid = wb_valid || (open_state_q == OPEN_WRITE && write_ready);
  assign context_write_conn = wb_valid ? wb_conn : open_conn;
  assign context_write_data = wb_valid ? wb_data : open_context;
  assign open_done = open_state_q == OPEN_WRITE && write_ready && !wb_valid;

  cw_pdurx_context u_context (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (input_push && rx_chunk.data.first),
      .push_conn    (rx_chunk.data.conn),
      .full         (context_full),
      .forget_valid (open_done),
      .forget_conn  (open_conn),
      .head_valid   (context_valid),
      .head_continue(context_continue),
      .head_data    (context_data),
      .head_pop     (context_pop),
      .write_valid  (context_write_valid),
      .write_conn   (context_write_conn),
      .write_data   (context_write_data),
      .write_ready  (write_ready),
      .query_conn   (open_conn),
      .query_hit    (context_hit),
      .fetch_valid  (open_state_q == OPEN_FETCH),
      .fetch_conn   (open_conn),
      .fetch_ready  (fetch_ready),
      .fetch_done   (fetch_done),
      .fetch_data   (fetch_data),
      .pdu_rx       (pdu_rx),
      .busy         (context_busy)
  );

  // Parse stage, held while the check stage owns the place stage input
  logic                        check_hold;
  logic                        resolve_valid;
  resolve_t                    resolve;
  logic                        resolve_taken;
  logic                        sub_valid;
  sub_beat_t                   sub_beat;
  logic         [        31:0] load_crc;
  logic         [BhsWidth-1:0] load_bhs;
  parse_state_t                parse_state;
  logic                        parse_active;
  conn_t                       parse_conn;
  logic         [ConnCount-1:0] parse_waiting;
  logic                        release_valid;
  conn_t                       release_conn;

  cw_pdurx_parse u_parse (
      .clk             (clk),
      .rst_n           (rst_n),
      .advance         (advance && !check_hold),
      .head_valid      (input_pop_valid),
      .head            (input_pop_data),
      .head_pop        (input_pop),
      .conn_stopped    (conn_stopped_q),
      .context_valid   (context_valid),
      .context_continue(context_continue),
      .context_data    (context_data),
      .context_pop     (context_pop),
      .stop_valid      (stop_valid_q),
      .stop_conn       (stop_conn_q),
      .stop_taken      (stop_taken),
      .resolve_valid   (resolve_valid),
      .resolve         (resolve),
      .resolve_taken   (resolve_taken),
      .sub_valid       (sub_valid),
      .sub_beat        (sub_beat),
      .load_crc        (load_crc),
      .load_bhs        (load_bhs),
      .state           (parse_state),
      .active          (parse_active),
      .active_conn     (parse_conn),
      .waiting         (parse_waiting),
      .release_valid   (release_valid),
      .release_conn    (release_conn)
  );

  // Check stage
  logic           item_valid;
  place_item_t    item;
  logic           error_valid;
  rx_error_t      error;
  logic           check_busy;
  logic           writes_idle;
  logic           park_valid;
  conn_t          park_conn;
  park_place_e    park_place;
  park_record_t   park_record;
  logic           [ParkPlaces-1:0][ConnCount-1:0] parked;
  logic           park_busy;

  // Connection settings for the check stage, written when a connection is opened or updated
  logic      limit_write;
  // verilator lint_off UNUSEDSIGNAL
  conn_cfg_t open_config;
  // verilator lint_on UNUSEDSIGNAL

  cw_pdurx_check u_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .advance       (advance),
      .sub_valid     (sub_valid),
      .sub_beat      (sub_beat),
      .load_crc      (load_crc),
      .load_bhs      (load_bhs),
      .parse_state   (parse_state),
      .write_valid   (wb_valid),
      .write_conn    (wb_conn),
      .write_data    (wb_data),
      .request_valid (hdr_req.valid),
      .request       (hdr_req.data),
      .request_ready (hdr_req.ready),
      .response_valid(hdr_rsp.valid),
      .response      (hdr_rsp.data),
      .response_ready(hdr_rsp.ready),
      .resolve_valid (resolve_valid),
      .resolve       (resolve),
      .resolve_taken (resolve_taken),
      .release_valid (release_valid),
      .release_conn  (release_conn),
      .item_valid    (item_valid),
      .item          (item),
      .error_valid   (error_valid),
      .error         (error),
      .error_room    (error_room),
      .park_valid    (park_valid),
      .park_conn     (park_conn),
      .park_place    (park_place),
      .park_record   (park_record),
      .parked        (parked),
      .writes_idle   (writes_idle),
      .limit_write   (limit_write),
      .limit_conn    (open_conn),
      .limit_value   (open_config.target_max_recv_dsl),
      .hold          (check_hold),
      .busy          (check_busy)
  );

  // Requests that wait for fw, dropped when their connection's stop is taken
  cw_pdurx_park u_park (
      .clk           (clk),
      .rst_n         (rst_n),
      .park_valid    (park_valid),
      .park_conn     (park_conn),
      .park_place    (park_place),
      .park_record   (park_record),
      .drop_valid    (stop_taken),
      .drop_conn     (stop_conn_q),
      .parked        (parked),
      .firmware_valid(fw_header.valid),
      .firmware      (fw_header.data),
      .firmware_ready(fw_header.ready),
      .busy          (park_busy)
  );

  // Place stage
  logic place_busy;

  cw_pdurx_place u_place (
      .clk              (clk),
      .rst_n            (rst_n),
      .advance          (advance),
      .ready            (place_ready),
      .task_buffer_base (cfg.cfg.task_buffer_base),
      .task_buffer_shift(cfg.cfg.task_buffer_shift),
      .control_base     (cfg.cfg.control_base),
      .item_valid       (item_valid),
      .item             (item),
      .dma_wr           (dma_wr),
      .pdu_end          (pdu_end),
      .stopped          (stopped),
      .writes_idle      (writes_idle),
      .busy             (place_busy)
  );

  // Receive errors
  logic [$clog2(ErrorDepth+1)-1:0] error_count;
  logic                            error_push_ready;

  cw_fifo #(
      .Width($bits(rx_error_t)),
      .Depth(ErrorDepth)
  ) u_error_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(error_valid),
      .push_ready(error_push_ready),
      .push_data (error),
      .pop_valid (rx_error.valid),
      .pop_ready (rx_error.ready),
      .pop_data  (rx_error.data),
      .count     (error_count)
  );

  assign error_room = error_push_ready && error_count <= ($clog2(ErrorDepth + 1))'(ErrorDepth - 2);
  assign advance = place_ready && write_ready && error_room;

  // Open or update a connection once nothing of it is in flight
  logic        open_header_digest_q;
  logic        open_data_digest_q;
  sess_t       open_session_q;
  rx_context_t fetched_q;
  logic        conn_idle;

  assign conn_idle = !context_hit && !(parse_active && parse_conn == open_conn) &&
      !parse_waiting[open_conn] && !(sub_valid && sub_beat.conn == open_conn);

  // Take the digest flags, the session and the target's MaxRecvDataSegmentLength
  assign open_config = conn_cfg.rsp_data;
  assign limit_write = open_state_q == OPEN_RESPONSE && conn_cfg.rsp_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_state_q <= OPEN_IDLE;
    end else begin
      case (open_state_q)
        OPEN_IDLE: begin
          if (open_start) begin
            open_state_q <= OPEN_DRAIN;
          end
        end
        OPEN_DRAIN: begin
          if (conn_idle) begin
            open_state_q <= OPEN_READ;
          end
        end
        OPEN_READ: begin
          if (conn_cfg.req_ready) begin
            open_state_q <= OPEN_RESPONSE;
          end
        end
        OPEN_RESPONSE: begin
          if (conn_cfg.rsp_valid) begin
            open_state_q <= open_command_q.op == CONN_UPDATE ? OPEN_FETCH : OPEN_WRITE;
          end
        end
        OPEN_FETCH: begin
          if (fetch_ready) begin
            open_state_q <= OPEN_FETCHED;
          end
        end
        OPEN_FETCHED: begin
          if (fetch_done) begin
            open_state_q <= OPEN_WRITE;
          end
        end
        OPEN_WRITE: begin
          if (open_done) begin
            open_state_q <= OPEN_IDLE;
          end
        end
        default: open_state_q <= OPEN_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (open_state_q == OPEN_RESPONSE && conn_cfg.rsp_valid) begin
      open_header_digest_q <= open_config.header_digest;
      open_data_digest_q   <= open_config.data_digest;
      open_session_q       <= open_config.session;
    end
    if (open_state_q == OPEN_FETCHED && fetch_done) begin
      fetched_q <= fetch_data;
    end
  end

  // An update keeps the stream state and takes only the digests and the session
  always_comb begin
    open_context               = '0;
    open_context.header_digest = open_header_digest_q;
    open_context.data_digest   = open_data_digest_q;
    open_context.session       = open_session_q;
    open_context.phase         = PARSE_BHS;
    open_context.remaining     = pdu_len_t'(BhsBytes);
    open_context.crc           = CrcSeed;
    open_context.dest          = DEST_NONE;
    if (open_command_q.op == CONN_UPDATE) begin
      open_context               = fetched_q;
      open_context.header_digest = open_header_digest_q;
      open_context.data_digest   = open_data_digest_q;
      open_context.session       = open_session_q;
    end
  end

  assign conn_cfg.req_valid = open_state_q == OPEN_READ;
  assign conn_cfg.req_write = 1'b0;
  assign conn_cfg.req_index = open_conn;
  assign conn_cfg.req_data = '0;

  // Session and task tables are not read by this unit
  assign sess_cfg.req_valid = 1'b0;
  assign sess_cfg.req_write = 1'b0;
  assign sess_cfg.req_index = '0;
  assign sess_cfg.req_data = '0;
  assign task_cmd.req_valid = 1'b0;
  assign task_cmd.req_write = 1'b0;
  assign task_cmd.req_index = '0;
  assign task_cmd.req_data = '0;

  logic backlog_busy;

  assign busy = input_count != '0 || context_busy || parse_active || parse_waiting != '0 ||
      sub_valid || check_busy || place_busy || rx_error.valid || stop_pending_q != '0 ||
      stop_valid_q || open_valid_q || backlog_busy || park_busy;

  // Errors queued per connection, from registered pushes and pops
  localparam int unsigned ErrorCountWidth = $clog2(ErrorDepth + 1);
  typedef logic [ErrorCountWidth-1:0] error_count_t;

  logic                 error_push_q;
  conn_t                error_push_conn_q;
  logic                 error_pop_q;
  conn_t                error_pop_conn_q;
  error_count_t         conn_error_count_q   [ConnCount];
  error_count_t         conn_error_count_next[ConnCount];
  logic [ConnCount-1:0] error_backlog_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_push_q <= 1'b0;
      error_pop_q  <= 1'b0;
    end else begin
      error_push_q <= error_valid && error_push_ready;
      error_pop_q  <= rx_error.valid && rx_error.ready;
    end
  end

  always_ff @(posedge clk) begin
    error_push_conn_q <= error.conn;
    error_pop_conn_q  <= rx_error.data.conn;
  end

  always_comb begin
    for (int unsigned conn = 0; conn < ConnCount; conn++) begin
      conn_error_count_next[conn] = conn_error_count_q[conn];
      if (error_push_q && error_push_conn_q == conn_t'(conn)) begin
        conn_error_count_next[conn] = conn_error_count_next[conn] + 1'b1;
      end
      if (error_pop_q && error_pop_conn_q == conn_t'(conn)) begin
        conn_error_count_next[conn] = conn_error_count_next[conn] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_backlog_q <= '0;
      for (int unsigned conn = 0; conn < ConnCount; conn++) begin
        conn_error_count_q[conn] <= '0;
      end
    end else begin
      for (int unsigned conn = 0; conn < ConnCount; conn++) begin
        conn_error_count_q[conn] <= conn_error_count_next[conn];
        error_backlog_q[conn] <= conn_error_count_next[conn] != '0;
      end
    end
  end

  assign error_backlog = error_backlog_q;

  // Keep the clock running until a registered push or pop has reached its counter
  assign backlog_busy = error_push_q || error_pop_q;

endmodule
