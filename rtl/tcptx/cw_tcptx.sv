// TCP transmit

module cw_tcptx
  import cw_pkg::*;
  import cw_tcptx_pkg::*;
(
    input  logic               clk,
    input  logic               free_clk,
    input  logic               rst_n,
           cw_cfg_if.sink      cfg,
           cw_level_if.rx      time_base,
    output logic               busy,
    output logic               raw_sent,
    output logic               retransmit,
           cw_msg_if.rx        ack_fields,
           cw_msg_if.rx        rx_event,
           cw_msg_if.rx        timer_expiry,
           cw_msg_if.tx        timer_cmd,
           cw_msg_if.rx        tx_prefetch,
           cw_msg_if.rx        tx_hint,
           cw_level_if.rx      slot_writes,
           cw_msg_if.tx        tx_acked,
           cw_msg_if.rx        raw_frame,
           cw_msg_if.rx        conn_cmd,
           cw_msg_if.rx        erl_cmd,
           cw_msg_if.tx        event_out,
           cw_ctx_if.client    tcp_tx,
           cw_ctx_if.client    tcp_rx,
           cw_ctx_if.client    conn_cfg,
           cw_dma_rd_if.client dma_rd,
           cw_dma_wr_if.client dma_wr,
    output mac_data_t          m_axis_tx_tdata,
    output mac_keep_t          m_axis_tx_tkeep,
    output logic               m_axis_tx_tlast,
    output logic               m_axis_tx_tuser,
    output logic               m_axis_tx_tvalid,
    input  logic               m_axis_tx_tready
);

  logic [2:0] spare_count_1;
  logic [1:0] spare_count_2;
  logic [1:0] spare_count_3;
  logic [1:0] spare_count_4;
  logic [1:0] spare_count_5;
  logic [2:0] spare_count_6;
  logic [2:0] spare_count_7;
  logic [2:0] spare_count_8;
  logic [1:0] spare_count_9;
  logic spare_ready_10;

  localparam int unsigned InputDepth = 4;
  localparam int unsigned CommandDepth = 2;
  localparam int unsigned OutputDepth = 4;
  localparam int unsigned DescDepth = 2;

  time_base_t time_now;
  assign time_now = time_base.data;

  // ------------------------------------------------------------------------
  // Input queues
  // ------------------------------------------------------------------------
  logic        ack_valid;
  ack_fields_t ack_head;
  logic        ack_pop;
  logic        hint_valid;
  tx_hint_t    hint_head;
  logic        hint_pop;
  logic        cmd_valid;
  conn_cmd_t   cmd_head;
  logic        cmd_pop;
  logic        erl_valid;
  conn_cmd_t   erl_head;
  logic        erl_pop;
  logic        raw_valid;
  raw_frame_t  raw_head;
  logic        raw_pop;
  logic        running_q;
  logic        ack_fields_space;
  logic        tx_hint_space;
  logic        conn_cmd_space;
  logic        erl_cmd_space;
  logic        raw_frame_space;

  cw_fifo #(
      .Width($bits(ack_fields_t)),
      .Depth(InputDepth)
  ) u_ack_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ack_fields.valid && running_q),
      .push_ready(ack_fields_space),
      .push_data (ack_fields.data),
      .pop_valid (ack_valid),
      .pop_ready (ack_pop),
      .pop_data  (ack_head),
      .count     (spare_count_1)
  );

  cw_fifo #(
      .Width($bits(tx_hint_t)),
      .Depth(CommandDepth)
  ) u_hint_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tx_hint.valid && running_q),
      .push_ready(tx_hint_space),
      .push_data (tx_hint.data),
      .pop_valid (hint_valid),
      .pop_ready (hint_pop),
      .pop_data  (hint_head),
      .count     (spare_count_2)
  );

  cw_fifo #(
      .Width($bits(conn_cmd_t)),
      .Depth(CommandDepth)
  ) u_cmd_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(conn_cmd.valid && running_q),
      .push_ready(conn_cmd_space),
      .push_data (conn_cmd.data),
      .pop_valid (cmd_valid),
      .pop_ready (cmd_pop),
      .pop_data  (cmd_head),
      .count     (spare_count_3)
  );

  cw_fifo #(
      .Width($bits(conn_cmd_t)),
      .Depth(CommandDepth)
  ) u_erl_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(erl_cmd.valid && running_q),
      .push_ready(erl_cmd_space),
      .push_data (erl_cmd.data),
      .pop_valid (erl_valid),
      .pop_ready (erl_pop),
      .pop_data  (erl_head),
      .count     (spare_count_4)
  );

  cw_fifo #(
      .Width($bits(raw_frame_t)),
      .Depth(CommandDepth)
  ) u_raw_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(raw_frame.valid && running_q),
      .push_ready(raw_frame_space),
      .push_data (raw_frame.data),
      .pop_valid (raw_valid),
      .pop_ready (raw_pop),
      .pop_data  (raw_head),
      .count     (spare_count_5)
  );

  // Accept nothing until the cycle after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign ack_fields.ready = ack_fields_space && running_q;
  assign tx_hint.ready = tx_hint_space && running_q;
  assign conn_cmd.ready = conn_cmd_space && running_q;
  assign erl_cmd.ready = erl_cmd_space && running_q;
  assign raw_frame.ready = raw_frame_space && running_q;

  // Event bits and expiries are never stalled
  assign rx_event.ready = 1'b1;
  assign timer_expiry.ready = 1'b1;

  // ------------------------------------------------------------------------
  // Scheduler and context pipeline
  // ------------------------------------------------------------------------
  logic                        op_valid;
  logic                        op_ready;
  op_t                         op;
  logic                        service_allowed;
  logic                        result_valid;
  conn_t                       result_conn;
  logic                        result_more;
  logic        [          1:0] result_pinned;
  logic                        result_load;
  logic                        result_ack_clear;
  logic                        retire_valid;
  conn_t                       retire_conn;
  logic                        load_done;
  logic                        load_ok;
  cache_key_t                  load_key;
  logic                        rx_read_valid;
  conn_t                       rx_read_conn;
  logic                        depart_valid;
  depart_t                     depart;
  logic                        depart_space;
  logic        [ConnCount-1:0] force_pending;
  logic                        sched_pending;
  logic                        hint_write;
  slot_entry_t                 hint_entry;
  logic                        cache_write_busy;
  logic                        cache_read;
  conn_t                       cache_conn;
  slot_entry_t                 cache_entry           [2];
  logic        [          1:0] cache_valid;
  logic                        cache_invalidate;
  conn_t                       cache_invalidate_conn;
  logic                        staging_idle;
  logic                        desc_push;
  seg_desc_t                   desc_in;
  logic                        desc_valid;
  seg_desc_t                   desc_head;
  logic                        desc_pop;
  logic                        load_push;
  slot_load_t                  load;
  logic                        load_pop;
  logic                        timer_push;
  timer_cmd_t                  timer_in;
  logic                        timer_ready;
  logic                        event_push;
  conn_event_t                 event_in;
  logic                        event_ready;
  logic        [ConnCount-1:0] event_waiting_q;
  logic                        acked_push;
  tx_acked_t                   acked_in;
  logic                        acked_ready;
  logic                        pipe_busy;
  logic                        issue_ready;
  logic                        result_halt;
  logic                        halt_cmd_valid;
  logic                        halt_erl_valid;
  logic                        open_valid;
  conn_t                       open_conn;
  open_count_t                 open_count            [ConnCount];
  logic        [ConnCount-1:0] halted;
  tx_acked_t                   acked_stamped;

  // Take a stop as soon as it enters its queue, so no frame of the connection starts after it
  assign halt_cmd_valid = conn_cmd.valid && conn_cmd.ready &&
      conn_cmd.data.op inside {CONN_DROP, CONN_STOP, CONN_CLOSE};
  assign halt_erl_valid = erl_cmd.valid && erl_cmd.ready;

  cw_tcptx_sched u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_event_valid  (rx_event.valid),
      .rx_event        (rx_event.data),
      .expiry_valid    (timer_expiry.valid),
      .expiry          (timer_expiry.data),
      .cmd_valid       (cmd_valid),
      .cmd             (cmd_head),
      .cmd_pop         (cmd_pop),
      .erl_valid       (erl_valid),
      .erl             (erl_head),
      .erl_pop         (erl_pop),
      .ack_valid       (ack_valid),
      .ack             (ack_head),
      .ack_pop         (ack_pop),
      .hint_valid      (hint_valid),
      .hint            (hint_head),
      .hint_pop        (hint_pop),
      .hint_write      (hint_write),
      .hint_entry      (hint_entry),
      .cache_write_busy(cache_write_busy),
      .halt_cmd_valid  (halt_cmd_valid),
      .halt_cmd_conn   (conn_cmd.data.conn),
      .halt_erl_valid  (halt_erl_valid),
      .halt_erl_conn   (erl_cmd.data.conn),
      .open_valid      (open_valid),
      .open_conn       (open_conn),
      .open_count      (open_count),
      .halted          (halted),
      .op_valid        (op_valid),
      .op_ready        (issue_ready),
      .op              (op),
      .service_allowed (service_allowed && !cfg.cfg.stop),
      .result_valid    (result_valid),
      .result_conn     (result_conn),
      .result_more     (result_more),
      .result_pinned   (result_pinned),
      .result_load     (result_load),
      .result_ack_clear(result_ack_clear),
      .result_halt     (result_halt),
      .retire_valid    (retire_valid),
      .retire_conn     (retire_conn),
      .frame_queued    (desc_push),
      .frame_conn      (desc_in.conn),
      .load_done       (load_done),
      .load_ok         (load_ok),
      .load_key        (load_key),
      .rx_read_valid   (rx_read_valid),
      .rx_read_conn    (rx_read_conn),
      .depart_valid    (depart_valid),
      .depart          (depart),
      .depart_space    (depart_space),
      .force_pending   (force_pending),
      .pending         (sched_pending)
  );

  // Nothing is read from the context tables before their init sweep
  assign issue_ready = op_ready && cfg.init_done;

  cw_tcptx_ctxpipe u_ctxpipe (
      .clk                  (clk),
      .free_clk             (free_clk),
      .rst_n                (rst_n),
      .cfg                  (cfg.cfg),
      .now_us               (time_now.now_us),
      .op_valid             (op_valid && cfg.init_done),
      .op_ready             (op_ready),
      .op                   (op),
      .tcp_tx               (tcp_tx),
      .conn_cfg             (conn_cfg),
      .cache_read           (cache_read),
      .cache_conn           (cache_conn),
      .cache_entry          (cache_entry),
      .cache_valid          (cache_valid),
      .cache_invalidate     (cache_invalidate),
      .cache_invalidate_conn(cache_invalidate_conn),
      .staging_idle         (staging_idle),
      .desc_push            (desc_push),
      .desc                 (desc_in),
      .desc_pop             (desc_pop),
      .load_push            (load_push),
      .load                 (load),
      .load_pop             (load_pop),
      .timer_push           (timer_push),
      .timer                (timer_in),
      .timer_full           (!timer_ready),
      .event_push           (event_push),
      .conn_event           (event_in),
      .event_waiting        (event_waiting_q),
      .acked_push           (acked_push),
      .acked                (acked_in),
      .acked_full           (!acked_ready),
      .result_valid         (result_valid),
      .result_conn          (result_conn),
      .result_more          (result_more),
      .result_pinned        (result_pinned),
      .result_load          (result_load),
      .result_ack_clear     (result_ack_clear),
      .result_halt          (result_halt),
      .retire_valid         (retire_valid),
      .retire_conn          (retire_conn),
      .service_allowed      (service_allowed),
      .busy                 (pipe_busy)
  );

  // Output queues
  cw_fifo #(
      .Width($bits(timer_cmd_t)),
      .Depth(OutputDepth)
  ) u_timer_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(timer_push),
      .push_ready(timer_ready),
      .push_data (timer_in),
      .pop_valid (timer_cmd.valid),
      .pop_ready (timer_cmd.ready),
      .pop_data  (timer_cmd.data),
      .count     (spare_count_6)
  );

  // Hold each event in a slot of its connection until the event queue has room. A full queue
  // then stalls only an operation whose connection still has an event waiting, so commands
  // and the operations of other connections go on while erl takes no event.
  conn_event_e          event_kind_q [ConnCount];
  logic                 event_pick_valid;
  conn_t                event_pick;
  logic [ConnCount-1:0] event_pick_grant;
  conn_event_t          event_pick_data;

  cw_arbiter #(
      .Count(ConnCount)
  ) u_event_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (event_waiting_q),
      .advance    (event_ready),
      .grant      (event_pick_grant),
      .grant_index(event_pick),
      .grant_valid(event_pick_valid)
  );

  assign event_pick_data.conn = event_pick;
  assign event_pick_data.kind = event_kind_q[event_pick];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_waiting_q <= '0;
    end else begin
      if (event_ready) begin
        event_waiting_q <= event_waiting_q & ~event_pick_grant;
      end
      if (event_push) begin
        event_waiting_q[event_in.conn] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (event_push) begin
      event_kind_q[event_in.conn] <= event_in.kind;
    end
  end

  cw_fifo #(
      .Width($bits(conn_event_t)),
      .Depth(OutputDepth)
  ) u_event_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(event_pick_valid),
      .push_ready(event_ready),
      .push_data (event_pick_data),
      .pop_valid (event_out.valid),
      .pop_ready (event_out.ready),
      .pop_data  (event_out.data),
      .count     (spare_count_7)
  );

  // Stamp the released slots with the connection's open count. No open of the connection is
  // issued while its operation is in flight, so the count is the one of the operation.
  always_comb begin
    acked_stamped = acked_in;
    acked_stamped.open_count = open_count[acked_in.conn];
  end

  cw_fifo #(
      .Width($bits(tx_acked_t)),
      .Depth(OutputDepth)
  ) u_acked_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(acked_push),
      .push_ready(acked_ready),
      .push_data (acked_stamped),
      .pop_valid (tx_acked.valid),
      .pop_ready (tx_acked.ready),
      .pop_data  (tx_acked.data),
      .count     (spare_count_8)
  );

  // ------------------------------------------------------------------------
  // Slot cache, fetch and MAC output
  // ------------------------------------------------------------------------
  logic               slot_req_valid;
  logic               slot_req_ready;
  dma_req_t           slot_req;
  logic               slot_rsp_ready;
  logic               fetch_req_valid;
  logic               fetch_req_ready;
  dma_req_t           fetch_req;
  logic               fetch_rsp_valid;
  logic               fetch_rsp_ready;
  logic               slot_busy;
  logic               fetch_idle;
  logic               mac_idle;
  logic               payload_sent;
  logic               stage_write;
  stage_addr_t        stage_address;
  mac_data_t          stage_data;
  logic               release_valid;
  logic        [12:0] release_beats;
  logic               meta_valid;
  logic               meta_ready;
  frame_meta_t        meta;
  logic               sum_valid;
  logic               sum_ready;
  frame_sum_t         sum;
  logic        [13:0] staging_reserved;
  logic               read_locked_q;
  logic               early_req_valid;
  logic               early_req_ready;
  dma_req_t           early_req;
  logic               early_busy;
  logic               early_look;
  addr_t              early_addr;
  prefetch_end_t early_end;
  logic               early_hit;
  prefetch_entry_t    early_hit_entry;
  prefetch_entry_t    early_entry;
  prefetch_beat_t early_beat;
  logic               early_ready;
  logic               early_error;
  axi_data_t          early_data;
  logic               early_release;
  addr_t              ring_base_q;

  // Register the ring base for the slot reads and the digest write-backs, so no path runs from
  // the configuration port through their 40-bit adds. The copy runs on the free-running clock to
  // follow the configuration while the unit's clock is stopped.
  always_ff @(posedge free_clk) begin
    ring_base_q <= cfg.cfg.tx_ring_base;
  end

  // Register the open slot writes of pdutx, so no path runs from that port to the read request.
  // Seeing a write open one cycle late is safe, because the hint of the slot being written
  // reaches the slot reads several cycles after the write opens.
  logic [ConnCount-1:0] slot_writes_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_writes_q <= '0;
    end else begin
      slot_writes_q <= slot_writes.data;
    end
  end

  cw_tcptx_slotload u_slotload (
      .clk            (clk),
      .rst_n          (rst_n),
      .ring_base      (ring_base_q),
      .slot_writes    (slot_writes_q),
      .hint_write     (hint_write),
      .hint_key       ({hint_head.conn, hint_head.slot[0]}),
      .hint_entry     (hint_entry),
      .write_busy     (cache_write_busy),
      .read           (cache_read),
      .read_conn      (cache_conn),
      .read_entry     (cache_entry),
      .read_valid     (cache_valid),
      .invalidate     (cache_invalidate),
      .invalidate_conn(cache_invalidate_conn),
      .open_valid     (open_valid),
      .open_conn      (open_conn),
      .load_push      (load_push),
      .load           (load),
      .load_pop       (load_pop),
      .load_done      (load_done),
      .load_ok        (load_ok),
      .load_key       (load_key),
      .req_valid      (slot_req_valid),
      .req_ready      (slot_req_ready),
      .req            (slot_req),
      .rsp_valid      (dma_rd.rsp_valid && !dma_rd.rsp.tag[0] && !dma_rd.rsp.tag[1]),
      .rsp_ready      (slot_rsp_ready),
      .rsp            (dma_rd.rsp),
      .busy           (slot_busy)
  );

  cw_fifo #(
      .Width($bits(seg_desc_t)),
      .Depth(DescDepth)
  ) u_desc_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(desc_push),
      .push_ready(spare_ready_10),
      .push_data (desc_in),
      .pop_valid (desc_valid),
      .pop_ready (desc_pop),
      .pop_data  (desc_head),
      .count     (spare_count_9)
  );

  cw_tcptx_fetch u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .ring_base    (ring_base_q),
      .slot_writes  (slot_writes_q),
      .halted       (halted),
      .desc_valid   (desc_valid),
      .desc         (desc_head),
      .desc_pop     (desc_pop),
      .raw_valid    (raw_valid),
      .raw          (raw_head),
      .raw_pop      (raw_pop),
      .req_valid    (fetch_req_valid),
      .req_ready    (fetch_req_ready),
      .req          (fetch_req),
      .rsp_valid    (fetch_rsp_valid),
      .rsp_ready    (fetch_rsp_ready),
      .rsp          (dma_rd.rsp),
      .early_look     (early_look),
      .early_addr     (early_addr),
      .early_end      (early_end),
      .early_hit      (early_hit),
      .early_hit_entry(early_hit_entry),
      .early_entry    (early_entry),
      .early_beat     (early_beat),
      .early_ready    (early_ready),
      .early_error    (early_error),
      .early_data     (early_data),
      .early_release  (early_release),
      .dma_wr       (dma_wr),
      .stage_write  (stage_write),
      .stage_address(stage_address),
      .stage_data   (stage_data),
      .release_valid(release_valid),
      .release_beats(release_beats),
      .meta_valid   (meta_valid),
      .meta_ready   (meta_ready),
      .meta         (meta),
      .sum_valid    (sum_valid),
      .sum_ready    (sum_ready),
      .sum          (sum),
      .reserved     (staging_reserved),
      .idle         (fetch_idle)
  );

  assign fetch_rsp_valid = dma_rd.rsp_valid && dma_rd.rsp.tag[0];

  // Start the payload read of a completed READ before its slot arrives
  cw_tcptx_prefetch u_prefetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .notice_valid (tx_prefetch.valid),
      .notice_ready (tx_prefetch.ready),
      .notice       (tx_prefetch.data),
      .req_valid    (early_req_valid),
      .req_ready    (early_req_ready),
      .req          (early_req),
      .rsp_valid    (dma_rd.rsp_valid && dma_rd.rsp.tag[1]),
      .rsp          (dma_rd.rsp),
      .look_valid   (early_look),
      .look_addr    (early_addr),
      .look_end     (early_end),
      .look_hit     (early_hit),
      .look_entry   (early_hit_entry),
      .read_entry   (early_entry),
      .read_beat    (early_beat),
      .read_ready   (early_ready),
      .read_error   (early_error),
      .read_data    (early_data),
      .release_valid(early_release),
      .release_entry(early_entry),
      .busy         (early_busy)
  );

  cw_tcptx_mac u_mac (
      .clk                (clk),
      .rst_n              (rst_n),
      .ts_now             (time_now.ts_now),
      .meta_valid         (meta_valid),
      .meta_ready         (meta_ready),
      .meta               (meta),
      .sum_valid          (sum_valid),
      .sum_ready          (sum_ready),
      .sum                (sum),
      .stage_write        (stage_write),
      .stage_write_address(stage_address),
      .stage_write_data   (stage_data),
      .release_valid      (release_valid),
      .release_beats      (release_beats),
      .tcp_rx             (tcp_rx),
      .force_pending      (force_pending),
      .halted             (halted),
      .open_valid         (open_valid),
      .open_conn          (open_conn),
      .rx_read_valid      (rx_read_valid),
      .rx_read_conn       (rx_read_conn),
      .depart_valid       (depart_valid),
      .depart             (depart),
      .depart_space       (depart_space),
      .m_axis_tx_tdata    (m_axis_tx_tdata),
      .m_axis_tx_tkeep    (m_axis_tx_tkeep),
      .m_axis_tx_tlast    (m_axis_tx_tlast),
      .m_axis_tx_tuser    (m_axis_tx_tuser),
      .m_axis_tx_tvalid   (m_axis_tx_tvalid),
      .m_axis_tx_tready   (m_axis_tx_tready),
      .payload_sent       (payload_sent),
      .idle               (mac_idle)
  );

  // Count the frames with payload from the descriptor to the end of the frame. A pure ACK or
  // another control frame on its way out does not stop the next segment from being a lead
  // segment.
  logic [4:0] payload_frames_q;
  logic       payload_queued;
  logic       raw_queued;

  assign payload_queued = desc_push && desc_in.kind == SEG_DATA && desc_in.len != '0;
  assign raw_queued = raw_pop && raw_head.len != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      payload_frames_q <= '0;
    end else begin
      payload_frames_q <= payload_frames_q + 5'(payload_queued) + 5'(raw_queued) -
          5'(payload_sent);
    end
  end

  assign staging_idle = payload_frames_q == '0;

  // Share the DMA read port, early reads first, then slots, then payload, holding a
  // presented request until it is taken. Beats are routed back by tag.
  typedef enum logic [1:0] {
    READ_SLOT,
    READ_FETCH,
    READ_EARLY
  } read_owner_e;

  read_owner_e read_pick;
  read_owner_e read_owner_q;

  always_comb begin
    if (read_locked_q) begin
      read_pick = read_owner_q;
    end else if (early_req_valid) begin
      read_pick = READ_EARLY;
    end else if (slot_req_valid) begin
      read_pick = READ_SLOT;
    end else begin
      read_pick = READ_FETCH;
    end
  end

  always_comb begin
    case (read_pick)
      READ_EARLY: begin
        dma_rd.req_valid = early_req_valid;
        dma_rd.req = early_req;
      end
      READ_SLOT: begin
        dma_rd.req_valid = slot_req_valid;
        dma_rd.req = slot_req;
      end
      default: begin
        dma_rd.req_valid = fetch_req_valid;
        dma_rd.req = fetch_req;
      end
    endcase
  end

  assign early_req_ready = read_pick == READ_EARLY && dma_rd.req_ready;
  assign slot_req_ready = read_pick == READ_SLOT && dma_rd.req_ready;
  assign fetch_req_ready = read_pick == READ_FETCH && dma_rd.req_ready;
  assign dma_rd.rsp_ready = dma_rd.rsp.tag[1] || (dma_rd.rsp.tag[0] ? fetch_rsp_ready :
      slot_rsp_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_locked_q <= 1'b0;
      read_owner_q  <= READ_SLOT;
    end else if (dma_rd.req_valid && !dma_rd.req_ready) begin
      read_locked_q <= 1'b1;
      read_owner_q  <= read_pick;
    end else begin
      read_locked_q <= 1'b0;
    end
  end

  // Report raw frames as their last beat leaves, and data segments sent again
  assign raw_sent = release_valid && !depart_valid;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retransmit <= 1'b0;
    end else begin
      retransmit <= desc_push && desc_in.kind == SEG_DATA && !desc_in.first_tx;
    end
  end

  assign busy = sched_pending || pipe_busy || slot_busy || early_busy || !fetch_idle || !mac_idle ||
      desc_valid || ack_valid || hint_valid || cmd_valid || erl_valid || raw_valid ||
      timer_cmd.valid || event_out.valid || tx_acked.valid || event_waiting_q != '0;

  (* unused *) logic unused;
  assign unused = ^{
    spare_count_1,
    spare_count_2,
    spare_count_3,
    spare_count_4,
    spare_count_5,
    spare_count_6,
    spare_count_7,
    spare_count_8,
    spare_count_9,
    spare_ready_10,
    staging_reserved
  };

endmodule
