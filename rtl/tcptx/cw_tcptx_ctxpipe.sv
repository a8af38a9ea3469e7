// TCP transmit send context pipeline

module cw_tcptx_ctxpipe
  import cw_pkg::*;
  import cw_tcptx_pkg::*;
(
    input logic    clk,
    input logic    free_clk,
    input logic    rst_n,
    input cw_cfg_t cfg,
    input time_us_t now_us,

    // Operations from the scheduler
    input  logic op_valid,
    output logic op_ready,
    input  op_t  op,

    // Context ports
    cw_ctx_if.client tcp_tx,
    cw_ctx_if.client conn_cfg,

    // Slot cache read
    output logic              cache_read,
    output conn_t             cache_conn,
    input  slot_entry_t       cache_entry          [2],
    input  logic        [1:0] cache_valid,
    output logic              cache_invalidate,
    output conn_t             cache_invalidate_conn,

    // Segments and slot loads
    input  logic       staging_idle,
    output logic       desc_push,
    output seg_desc_t  desc,
    input  logic       desc_pop,
    output logic       load_push,
    output slot_load_t load,
    input  logic       load_pop,

    // Timer, event and slot release outputs
    output logic        timer_push,
    output timer_cmd_t  timer,
    input  logic        timer_full,
    output logic        event_push,
    output conn_event_t conn_event,
    input  logic [ConnCount-1:0] event_waiting,
    output logic        acked_push,
    output tx_acked_t   acked,
    input  logic        acked_full,

    // Results to the scheduler
    output logic result_valid,
    output conn_t result_conn,
    output logic result_more,
    output logic [1:0] result_pinned,
    output logic result_load,
    output logic result_ack_clear,
    output logic result_halt,
    output logic retire_valid,
    output conn_t retire_conn,
    output logic service_allowed,
    output logic busy
);

  logic [1:0] spare_count_1;

  localparam int unsigned Inflight = 4;
  localparam int unsigned HeldDepth = 16;
  localparam int unsigned SettledDepth = 8;
  localparam int unsigned HeldPointerWidth = $clog2(HeldDepth);
  localparam int unsigned SettledPointerWidth = $clog2(SettledDepth);
  localparam int unsigned SlotDepth = 8;
  localparam int unsigned SlotPointerWidth = $clog2(SlotDepth);
  localparam int unsigned ResponseDepth = 2 * Inflight;
  localparam int unsigned ResponsePointerWidth = $clog2(ResponseDepth);
  localparam int unsigned ResponseCountWidth = $clog2(ResponseDepth + 1);
  localparam int unsigned WriteDepth = 2;
  localparam int unsigned WriteRamDepth = 8;
  localparam int unsigned WritePointerWidth = $clog2(WriteRamDepth);
  localparam int unsigned DescCredits = 2;
  localparam int unsigned LoadCredits = 4;
  localparam int unsigned CountWidth = $clog2(Inflight + 1);
  localparam time_us_t TimerDelayLimit = time_us_t'(1 << 30);

  typedef struct packed {
    logic  write;
    conn_t index;
  } port_req_t;

  logic                                   op_room;
  logic                                   op_head_valid;
  logic        [          CountWidth-1:0] op_count_q;
  op_t                                    op_read;
  logic        [ResponsePointerWidth-1:0] op_write_pointer_q;
  logic                                   tx_read_ready;
  logic                                   tx_read_valid;
  conn_t                                  tx_read_conn;
  logic                                   cfg_read_ready;
  logic                                   tx_rsp_valid;
  tcp_tx_ctx_t                            tx_rsp;
  logic                                   cfg_rsp_valid;
  cfg_lite_t                              cfg_rsp;
  logic        [ResponsePointerWidth-1:0] tx_rsp_write_pointer_q;
  logic        [ResponsePointerWidth-1:0] cfg_rsp_write_pointer_q;
  logic        [ResponsePointerWidth-1:0] rsp_read_pointer_q;
  logic        [  ResponseCountWidth-1:0] tx_rsp_count_q;
  logic        [  ResponseCountWidth-1:0] cfg_rsp_count_q;
  logic                                   write_ready;
  logic                                   write_valid;
  conn_t                                  write_head;
  logic                                   write_pop;
  logic                                   write_push;
  tcp_tx_ctx_t                            write_data;
  logic        [   WritePointerWidth-1:0] write_in_pointer_q;
  logic        [   WritePointerWidth-1:0] write_out_pointer_q;
  logic                                   tx_read_pop;
  logic                                   issue;
  logic                                   pop;
  logic                                   head_ready;
  logic                                   taken_q;
  op_t                                    op_ram;
  op_t                                    op_hold_q;
  tcp_tx_ctx_t                            tx_rsp_ram;
  tcp_tx_ctx_t                            tx_rsp_hold_q;
  cfg_lite_t                              cfg_rsp_ram;
  cfg_lite_t                              cfg_rsp_hold_q;
  logic                                   advance;
  logic                                   port_valid_q;
  port_req_t                              port_q;
  logic                                   port_take;
  logic                                   port_load;
  logic                                   p1_valid_q;
  time_us_t                               p1_now_q;
  work_t                                  p1_work;
  logic                                   ack_valid;
  work_t                                  ack_work;
  logic                                   pipe_in_valid;
  pipe_in_t                               pipe_in;
  logic                                   pipe_valid;
  logic        [                    31:0] pipe;
  logic        [                    31:0] pipe_outstanding;
  logic                                   pipe_board_empty;
  logic                                   cursor_lost;
  logic                                   ack_hold_valid_q;
  work_t                                  ack_hold_q;
  work_t                                  hold_work;
  logic        [                    39:0] cursor_read;
  logic        [                    39:0] cursor_write;
  logic                                   last_valid;
  work_t                                  last_work;
  logic                                   desc_reserve;
  logic                                   load_reserve;
  logic        [                     1:0] desc_credit_q;
  logic        [                     2:0] load_credit_q;
  logic        [          CountWidth-1:0] unused_count            [2];
  early_t                                 early;
  logic        [                    31:0] keepalive_idle_us;
  logic        [                    31:0] keepalive_interval_us;
  held_t                                  held_in;
  held_t                                  held_head;
  logic                                   held_write;
  logic                                   held_read;
  logic        [    HeldPointerWidth-1:0] held_write_pointer_q;
  logic        [    HeldPointerWidth-1:0] held_read_pointer_q;
  slot_entry_t                            slot_in;
  slot_entry_t                            slot_head;
  logic                                   slot_write;
  logic        [    SlotPointerWidth-1:0] slot_write_pointer_q;
  logic        [    SlotPointerWidth-1:0] slot_read_pointer_q;
  logic                                   settled_valid;
  settled_t                               settled_in;
  settled_t                               settled_head;
  logic                                   settled_write;
  logic        [ SettledPointerWidth-1:0] settled_write_pointer_q;
  logic        [ SettledPointerWidth-1:0] settled_read_pointer_q;
  logic        [                     2:0] segment_valid_q;
  cw_cfg_t                                cfg_q;

  // Register the limits, so no input path reaches into a stage. The copy runs on the free-running
  // clock to follow the configuration while the unit's clock is stopped.
  always_ff @(posedge free_clk) begin
    cfg_q <= cfg;
  end

  // Queue the operation and its two context reads
  assign issue = op_valid && op_ready;
  assign op_ready = op_room && tx_read_ready && cfg_read_ready;

  // Count the operations in flight. The operations themselves wait in a RAM that the first
  // stage reads as the operation starts, beside the two responses.
  assign op_room = rst_n && op_count_q != CountWidth'(Inflight);
  assign op_head_valid = op_count_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_count_q <= '0;
    end else begin
      op_count_q <= op_count_q + CountWidth'(issue) - CountWidth'(pop);
    end
  end

  cw_sram_1r1w #(
      .Depth(ResponseDepth),
      .Width($bits(op_t)),
      .Macro(1'b1),
      .Hold(1'b0)
  ) u_op (
      .clk          (clk),
      .write_enable (issue),
      .write_address(op_write_pointer_q),
      .write_data   (op),
      .read_enable  (head_ready),
      .read_address (rsp_read_pointer_q),
      .read_data    (op_ram)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_write_pointer_q <= '0;
    end else if (issue) begin
      op_write_pointer_q <= op_write_pointer_q + 1'b1;
    end
  end

  cw_fifo #(
      .Width($bits(conn_t)),
      .Depth(Inflight)
  ) u_tx_read_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue),
      .push_ready(tx_read_ready),
      .push_data (op.conn),
      .pop_valid (tx_read_valid),
      .pop_ready (tx_read_pop),
      .pop_data  (tx_read_conn),
      .count     (unused_count[0])
  );

  cw_fifo #(
      .Width($bits(conn_t)),
      .Depth(Inflight)
  ) u_cfg_read_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue),
      .push_ready(cfg_read_ready),
      .push_data (op.conn),
      .pop_valid (conn_cfg.req_valid),
      .pop_ready (conn_cfg.req_ready),
      .pop_data  (conn_cfg.req_index),
      .count     (unused_count[1])
  );

  assign conn_cfg.req_write = 1'b0;
  assign conn_cfg.req_data = '0;

  // Hold one request on the send context port, write-backs first
  assign port_take = port_valid_q && tcp_tx.req_ready;
  assign port_load = !port_valid_q || port_take;
  assign write_pop = port_load && write_valid;
  assign tx_read_pop = port_load && !write_valid && tx_read_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_valid_q <= 1'b0;
    end else if (port_load) begin
      port_valid_q <= write_valid || tx_read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (port_load) begin
      if (write_valid) begin
        port_q.write <= 1'b1;
        port_q.index <= write_head;
      end else begin
        port_q.write <= 1'b0;
        port_q.index <= tx_read_conn;
      end
    end
  end

  assign tcp_tx.req_valid = port_valid_q;
  assign tcp_tx.req_write = port_q.write;
  assign tcp_tx.req_index = port_q.index;
  assign tcp_tx.req_data = write_data;
  assign retire_valid = port_take && port_q.write;
  assign retire_conn = port_q.index;

  // Responses land in RAMs with room for every read in flight, and the first stage reads
  // them from there, so no flop copy of a whole context waits in a queue. The RAMs are twice
  // as deep as needed, because at four words they would be built from flops.
  cw_sram_1r1w #(
      .Depth(ResponseDepth),
      .Width($bits(tcp_tx_ctx_t)),
      .Hold(1'b0)
  ) u_tx_rsp (
      .clk          (clk),
      .write_enable (tcp_tx.rsp_valid),
      .write_address(tx_rsp_write_pointer_q),
      .write_data   (tcp_tx.rsp_data),
      .read_enable  (head_ready),
      .read_address (rsp_read_pointer_q),
      .read_data    (tx_rsp_ram)
  );

  cw_sram_1r1w #(
      .Depth(ResponseDepth),
      .Width($bits(cfg_lite_t)),
      .Hold(1'b0)
  ) u_cfg_rsp (
      .clk          (clk),
      .write_enable (conn_cfg.rsp_valid),
      .write_address(cfg_rsp_write_pointer_q),
      .write_data   (cfg_lite_of(conn_cfg.rsp_data)),
      .read_enable  (head_ready),
      .read_address (rsp_read_pointer_q),
      .read_data    (cfg_rsp_ram)
  );

  assign tx_rsp_valid  = tx_rsp_count_q != '0;
  assign cfg_rsp_valid = cfg_rsp_count_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_rsp_write_pointer_q <= '0;
      cfg_rsp_write_pointer_q <= '0;
      rsp_read_pointer_q <= '0;
      tx_rsp_count_q <= '0;
      cfg_rsp_count_q <= '0;
    end else begin
      if (tcp_tx.rsp_valid) begin
        tx_rsp_write_pointer_q <= tx_rsp_write_pointer_q + 1'b1;
      end
      if (conn_cfg.rsp_valid) begin
        cfg_rsp_write_pointer_q <= cfg_rsp_write_pointer_q + 1'b1;
      end
      if (pop) begin
        rsp_read_pointer_q <= rsp_read_pointer_q + 1'b1;
      end
      tx_rsp_count_q <= tx_rsp_count_q + ResponseCountWidth'(tcp_tx.rsp_valid) -
          ResponseCountWidth'(pop);
      cfg_rsp_count_q <= cfg_rsp_count_q + ResponseCountWidth'(conn_cfg.rsp_valid) -
          ResponseCountWidth'(pop);
    end
  end

  // Start an operation once both contexts are back
  assign head_ready = op_head_valid && tx_rsp_valid && cfg_rsp_valid;
  assign pop = advance && head_ready;

  // Hold the words of the operation in the first stage. The three RAMs read the head
  // whenever it is ready, not only on a pop, because the stall term of the pop is late and
  // the read enables load it with dozens of macro pins. The first stage takes the RAM words
  // only in the cycle after a pop and its own copy after that.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
    end else begin
      taken_q <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (taken_q) begin
      op_hold_q <= op_ram;
      tx_rsp_hold_q <= tx_rsp_ram;
      cfg_rsp_hold_q <= cfg_rsp_ram;
    end
  end

  assign op_read = taken_q ? op_ram : op_hold_q;
  assign tx_rsp  = taken_q ? tx_rsp_ram : tx_rsp_hold_q;
  assign cfg_rsp = taken_q ? cfg_rsp_ram : cfg_rsp_hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else if (advance) begin
      p1_valid_q <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      p1_now_q <= now_us;
    end
  end

  // The header fields go to the held store instead of down the stages. Only the two header
  // flags the window and SACK logic reads stay in the work.
  always_comb begin
    p1_work = '0;
    p1_work.op = op_read;
    p1_work.now = p1_now_q;
    p1_work.ctx = tx_rsp;
    p1_work.cfg = cfg_rsp;
    p1_work.cfg.hdr = '0;
    p1_work.cfg.hdr.ts_enabled = cfg_rsp.hdr.ts_enabled;
    p1_work.cfg.hdr.sack_enabled = cfg_rsp.hdr.sack_enabled;
  end

  // Hold them once per operation in flight, in operation order, with the early fields of the
  // context and the time the operation started. The stages keep order and never drop an
  // operation, so entries are read back in the order they were written, as the operation
  // enters the last stage.
  assign held_write = advance && p1_valid_q;
  assign held_read  = advance && segment_valid_q[2];
  assign held_in.hdr = cfg_rsp.hdr;
  assign held_in.early = early;
  assign held_in.now = p1_now_q;

  cw_sram_1r1w #(
      .Depth(HeldDepth),
      .Width($bits(held_t))
  ) u_held (
      .clk          (clk),
      .write_enable (held_write),
      .write_address(held_write_pointer_q),
      .write_data   (held_in),
      .read_enable  (held_read),
      .read_address (held_read_pointer_q),
      .read_data    (held_head)
  );

  // Track the operations of the send decision stages, whose last one reads both stores
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      segment_valid_q <= '0;
    end else if (advance) begin
      segment_valid_q <= {segment_valid_q[1:0], ack_hold_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_write_pointer_q <= '0;
      held_read_pointer_q <= '0;
      settled_write_pointer_q <= '0;
      settled_read_pointer_q <= '0;
    end else begin
      if (held_write) begin
        held_write_pointer_q <= held_write_pointer_q + 1'b1;
      end
      if (held_read) begin
        held_read_pointer_q <= held_read_pointer_q + 1'b1;
        settled_read_pointer_q <= settled_read_pointer_q + 1'b1;
      end
      if (settled_write) begin
        settled_write_pointer_q <= settled_write_pointer_q + 1'b1;
      end
    end
  end

  cw_tcptx_ackproc u_ackproc (
      .clk                  (clk),
      .free_clk             (free_clk),
      .rst_n                (rst_n),
      .advance              (advance),
      .cfg                  (cfg_q),
      .in_valid             (p1_valid_q),
      .in_work              (p1_work),
      .out_valid            (ack_valid),
      .out_work             (ack_work),
      .pipe_valid           (pipe_in_valid),
      .pipe_in              (pipe_in),
      .early                (early),
      .keepalive_idle_us    (keepalive_idle_us),
      .keepalive_interval_us(keepalive_interval_us),
      .settled_valid        (settled_valid),
      .settled              (settled_in)
  );

  // Keep the context fields that the send decision leaves alone out of its stages, one entry
  // per operation between the scoreboard merge and the last stage. The store is forced into
  // a macro, because at 8 words it is under the flop limit of the wrapper and would cost
  // 2,792 flops.
  assign settled_write = advance && settled_valid;

  cw_sram_1r1w #(
      .Depth(SettledDepth),
      .Width($bits(settled_t)),
      .Macro(1'b1)
  ) u_settled (
      .clk          (clk),
      .write_enable (settled_write),
      .write_address(settled_write_pointer_q),
      .write_data   (settled_in),
      .read_enable  (held_read),
      .read_address (settled_read_pointer_q),
      .read_data    (settled_head)
  );

  // Hold the work one cycle, so the pipe estimate is ready for the send decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_hold_valid_q <= 1'b0;
    end else if (advance) begin
      ack_hold_valid_q <= ack_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      ack_hold_q <= ack_work;
    end
  end

  // Retransmission cursor of SACK recovery: the slot and offset of HighRxt. It is read
  // alongside the hold stage and written with the context. With HighRxt at snd_una the cursor
  // is the position of snd_una, so the store needs no reset. One register file macro holds
  // it for far less area than 2,560 flops and their read multiplexer. A connection has one
  // operation in flight, so the read and the write never meet on one word.
  cw_sram_1r1w #(
      .Depth(ConnCount),
      .Width(40),
      .Macro(1'b1)
  ) u_cursor (
      .clk          (clk),
      .write_enable (advance && last_valid),
      .write_address(last_work.op.conn),
      .write_data   (cursor_write),
      .read_enable  (advance),
      .read_address (ack_work.op.conn),
      .read_data    (cursor_read)
  );

  // Read the slot cache beside the cursor, once the ACK has settled the send position
  assign cache_read = advance && ack_valid;
  assign cache_conn = ack_work.op.conn;

  // Attach the cached slot of the send position. The cursor, snd_una and snd_nxt may each sit
  // in either cache entry, so the entry is picked only here, after the ACK stage. A slot that
  // fails the compare is loaded again.
  always_comb begin
    logic        parity;
    logic [15:0] hold_ring_mask;
    hold_work = ack_hold_q;
    hold_ring_mask = ack_hold_q.cfg.ring_shift >= 8'd16 ? 16'hFFFF :
        (16'h1 << ack_hold_q.cfg.ring_shift[3:0]) - 1'b1;
    if (ack_hold_q.ctx.ext.rxt_len == '0) begin
      hold_work.rxt_slot   = ack_hold_q.ctx.una_slot;
      hold_work.rxt_offset = ack_hold_q.ctx.una_slot_offset;
    end else begin
      hold_work.rxt_slot   = cursor_read[39:24];
      hold_work.rxt_offset = cursor_read[23:0];
    end

    // Pick the send position. NextSeg sends a lost hole before new data and new data before
    // a hole not yet lost (RFC 6675, section 4). The rescue ends at snd_max, so it is cut from
    // the slot of snd_nxt, or from the slot before when snd_nxt starts a slot.
    hold_work.sack_recovery = ack_hold_q.cfg.hdr.sack_enabled && ack_hold_q.ctx.in_recovery;
    hold_work.cursor_mode = hold_work.sack_recovery && ack_hold_q.rxt_room &&
        (ack_hold_q.ctx.ext.retx_pending ||
         (ack_hold_q.rxt_below_top && (cursor_lost || !ack_hold_q.new_ready)));
    hold_work.rescue_mode = hold_work.sack_recovery && ack_hold_q.rescue_ready &&
        !ack_hold_q.ctx.ext.retx_pending && ack_hold_q.ctx.snd_nxt == ack_hold_q.ctx.snd_max;
    hold_work.pos_retx = ack_hold_q.ctx.ext.retx_pending || hold_work.cursor_mode ||
        hold_work.rescue_mode;
    if (hold_work.cursor_mode) begin
      hold_work.pos_seq = ack_hold_q.rxt_seq;
      hold_work.pos_slot = hold_work.rxt_slot;
      hold_work.pos_offset = hold_work.rxt_offset;
    end else if (hold_work.rescue_mode) begin
      hold_work.pos_seq = ack_hold_q.ctx.snd_max;
      hold_work.pos_slot = ack_hold_q.ctx.nxt_slot_offset != '0 ? ack_hold_q.ctx.nxt_slot :
          (ack_hold_q.ctx.nxt_slot - 1'b1) & hold_ring_mask;
      hold_work.pos_offset = ack_hold_q.ctx.nxt_slot_offset;
    end else if (ack_hold_q.ctx.ext.retx_pending) begin
      hold_work.pos_seq = ack_hold_q.ctx.snd_una;
      hold_work.pos_slot = ack_hold_q.ctx.una_slot;
      hold_work.pos_offset = ack_hold_q.ctx.una_slot_offset;
    end else begin
      hold_work.pos_seq = ack_hold_q.ctx.snd_nxt;
      hold_work.pos_slot = ack_hold_q.ctx.nxt_slot;
      hold_work.pos_offset = ack_hold_q.ctx.nxt_slot_offset;
    end
    parity = hold_work.pos_slot[0];

    // The stages carry the slot index, the data length and the digest flags (for the wire
    // length). The contents go to the slot store.
    hold_work.cache_parity = parity;
    hold_work.cache = '0;
    hold_work.cache.slot = cache_entry[parity].slot;
    hold_work.cache.start = cache_entry[parity].start;
    hold_work.cache.contents.data_len = cache_entry[parity].contents.data_len;
    hold_work.cache.contents.header_digest_on = cache_entry[parity].contents.header_digest_on;
    hold_work.cache.contents.data_digest_on = cache_entry[parity].contents.data_digest_on;
    hold_work.cache.contents.data_digest_valid = cache_entry[parity].contents.data_digest_valid;
    hold_work.cache_valid = cache_valid[parity];
    hold_work.cache_next = '0;
    hold_work.cache_next.slot = cache_entry[!parity].slot;
    hold_work.cache_next.start = cache_entry[!parity].start;
    hold_work.cache_next_valid = cache_valid[!parity];
    slot_in = cache_entry[parity];
  end

  // Hold the slot contents in operation order, written here and read with the held fields
  assign slot_write = advance && ack_hold_valid_q;

  cw_sram_1r1w #(
      .Depth(SlotDepth),
      .Width($bits(slot_entry_t))
  ) u_slot (
      .clk          (clk),
      .write_enable (slot_write),
      .write_address(slot_write_pointer_q),
      .write_data   (slot_in),
      .read_enable  (held_read),
      .read_address (slot_read_pointer_q),
      .read_data    (slot_head)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_write_pointer_q <= '0;
      slot_read_pointer_q  <= '0;
    end else begin
      if (slot_write) begin
        slot_write_pointer_q <= slot_write_pointer_q + 1'b1;
      end
      if (held_read) begin
        slot_read_pointer_q <= slot_read_pointer_q + 1'b1;
      end
    end
  end

  cw_tcptx_pipe u_pipe (
      .clk        (clk),
      .rst_n      (rst_n),
      .advance    (advance),
      .in_valid   (pipe_in_valid),
      .in_data    (pipe_in),
      .out_valid  (pipe_valid),
      .pipe       (pipe),
      .outstanding(pipe_outstanding),
      .board_empty(pipe_board_empty),
      .cursor_lost(cursor_lost)
  );

  cw_tcptx_segment u_segment (
      .clk                  (clk),
      .rst_n                (rst_n),
      .advance              (advance),
      .cfg                  (cfg_q),
      .staging_idle         (staging_idle),
      .desc_credit          (desc_credit_q != '0),
      .load_credit          (load_credit_q != '0),
      .desc_reserve         (desc_reserve),
      .load_reserve         (load_reserve),
      .in_valid             (ack_hold_valid_q),
      .in_work              (hold_work),
      .pipe                 (pipe),
      .keepalive_idle_us    (keepalive_idle_us),
      .keepalive_interval_us(keepalive_interval_us),
      .out_valid            (last_valid),
      .out_work             (last_work)
  );

  // Count descriptor and load slots downstream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_credit_q <= 2'(DescCredits);
      load_credit_q <= 3'(LoadCredits);
    end else begin
      desc_credit_q <= desc_credit_q - 2'(desc_reserve) + 2'(desc_pop);
      load_credit_q <= load_credit_q - 3'(load_reserve) + 3'(load_pop);
    end
  end

  assign service_allowed = desc_credit_q != '0;

  // Finish the operation: sequence advance, timers, events and the write-back
  tcp_tx_ctx_t        final_ctx;
  logic               need_timer;
  logic               need_event;
  logic               need_acked;
  logic               timer_retry;
  logic        [15:0] ring_mask;
  seq_t               seg_end;
  seq_t               seg_end_retx;
  logic        [15:0] cursor_slot;
  pdu_len_t           cursor_offset;

  // The last stage reads only the fields it finishes with
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    tcp_tx_ctx_t c;
    tx_ext_t     ext;
    work_t       w;
    logic        live;
    logic        rto_needed;
    logic        rto_arm;
    logic        persist_arm;
    logic        seq_used;
    w = last_work;
    c = with_early(with_settled(w.ctx, settled_head), held_head.early);
    ext = c.ext;
    live = c.state != TCP_CLOSED && c.state != TCP_DOWN;
    ring_mask = w.cfg.ring_shift >= 8'd16 ? 16'hFFFF : (16'h1 << w.cfg.ring_shift[3:0]) - 1'b1;
    seg_end = c.snd_nxt + seq_t'(w.seg_len);
    seg_end_retx = w.emit_seq + seq_t'(w.seg_len);
    seq_used = 1'b0;

    // advance the send position
    if (w.emit) begin
      c.ip_id = c.ip_id + 1'b1;
    end
    cursor_slot   = w.rxt_slot;
    cursor_offset = w.rxt_offset;
    if (w.emit && w.emit_kind == SEG_DATA && w.rescue) begin
      // the rescue sets RescueRxt to RecoveryPoint and leaves HighRxt and the cursor alone
      // (RFC 6675, section 4)
      c.bytes_acked = c.recover;
    end else if (w.emit && w.emit_kind == SEG_DATA && w.pos_retx && w.cfg.hdr.sack_enabled) begin
      // NextSeg: HighRxt and the cursor move past the segment. RescueRxt is the end of the
      // first retransmission (RFC 6675, section 5), but never above RecoveryPoint, because the
      // segment can run on into bytes first sent during recovery.
      if (ext.retx_pending) begin
        if (seq_lt(c.recover, seg_end_retx)) begin
          if (seq_lt(c.bytes_acked, c.recover)) begin
            c.bytes_acked = c.recover;
          end
        end else if (seq_lt(c.bytes_acked, seg_end_retx)) begin
          c.bytes_acked = seg_end_retx;
        end
      end
      ext.retx_pending = 1'b0;
      ext.rxt_len = ext.rxt_len + rxt_len_t'(w.seg_len);
      if (w.slot_end) begin
        cursor_slot   = (cursor_slot + 1'b1) & ring_mask;
        cursor_offset = '0;
      end else begin
        cursor_offset = cursor_offset + pdu_len_t'(w.seg_len);
      end
    end else if (w.emit && w.emit_kind == SEG_DATA && w.pos_retx) begin
      ext.retx_pending = 1'b0;
      ext.rxt_len = rxt_len_t'(w.seg_len);
    end else if (w.emit && w.emit_kind == SEG_DATA) begin
      seq_used = 1'b1;
      if (!w.retransmit) begin
        c.snd_max = seg_end;
        if (!c.rtt_active) begin
          c.rtt_active = 1'b1;
          c.rtt_seq = seg_end;
          c.rtt_stamp = held_head.now;
        end
      end
      c.snd_nxt = seg_end;
      if (w.slot_end) begin
        if (!ext.mark_valid) begin
          ext.mark_valid = 1'b1;
          ext.mark_slot  = c.nxt_slot;
          ext.mark_seq   = seg_end;
        end
        c.nxt_slot = (c.nxt_slot + 1'b1) & ring_mask;
        c.nxt_slot_offset = '0;
      end else begin
        c.nxt_slot_offset = c.nxt_slot_offset + pdu_len_t'(w.seg_len);
      end
    end
    if (w.emit && w.emit_flags.fin) begin
      seq_used = 1'b1;
      ext.retx_pending = 1'b0;
      c.snd_nxt = c.stream_end + 1'b1;
      c.snd_max = c.stream_end + 1'b1;
      c.fin_sent = 1'b1;
      if (c.state == TCP_ESTABLISHED) begin
        c.state = TCP_FIN_WAIT_1;
      end else if (c.state == TCP_CLOSE_WAIT) begin
        c.state = TCP_LAST_ACK;
      end
    end
    // step the send position over SACKed bytes
    if (w.rxt_jump != '0 && w.cursor_mode) begin
      ext.rxt_len   = ext.rxt_len + rxt_len_t'(w.rxt_jump);
      cursor_offset = cursor_offset + pdu_len_t'(w.rxt_jump);
    end else if (w.rxt_jump != '0) begin
      c.snd_nxt = c.snd_nxt + w.rxt_jump;
      c.nxt_slot_offset = c.nxt_slot_offset + pdu_len_t'(w.rxt_jump);
    end

    if (w.cursor_skip) begin
      cursor_offset = cursor_offset - w.slot_len;
      cursor_slot   = (cursor_slot + 1'b1) & ring_mask;
    end else if (w.slot_skip && w.pos_retx) begin
      c.una_slot_offset = c.una_slot_offset - w.slot_len;
      c.una_slot = (c.una_slot + 1'b1) & ring_mask;
    end else if (w.slot_skip) begin
      c.nxt_slot_offset = c.nxt_slot_offset - w.slot_len;
      c.nxt_slot = (c.nxt_slot + 1'b1) & ring_mask;
    end
    if (w.rtt_update) begin
      c.rto_us = w.rto_base[31:24] != '0 ? '1 : w.rto_base[23:0];
    end

    // one timer command per operation, the others retried or cancelled lazily
    rto_needed = live && c.snd_una != c.snd_max && c.snd_wnd != '0;
    rto_arm = rto_needed && (!c.rto_armed || w.timed_out || w.rto_restart);
    persist_arm = live && c.snd_wnd == '0 && (w.avail_positive || c.snd_una != c.snd_max) &&
        (!c.persist_armed || w.persist_rearm);
    timer = '0;
    timer.conn = w.op.conn;
    need_timer = 1'b1;
    timer_retry = 1'b0;
    if (w.op.kind == OP_OPEN && w.cfg.valid && w.cfg.keepalive_enabled) begin
      timer.kind = TIMER_KEEPALIVE;
      timer.arm = 1'b1;
      timer.delay_us = keepalive_idle_us;
    end else if (w.keepalive_rearm) begin
      timer.kind = TIMER_KEEPALIVE;
      timer.arm = 1'b1;
      timer.delay_us = w.keepalive_delay;
      timer_retry = rto_arm || persist_arm;
    end else if (rto_arm) begin
      timer.kind = TIMER_RTO;
      timer.arm = 1'b1;
      timer.delay_us = w.timed_out ? w.rto_backoff_delay : w.rto_delay;
      c.rto_armed = 1'b1;
      timer_retry = persist_arm;
    end else if (persist_arm) begin
      timer.kind = TIMER_PERSIST;
      timer.arm = 1'b1;
      timer.delay_us = w.persist_rearm ? w.persist_backoff_delay : w.persist_delay;
      c.persist_armed = 1'b1;
      if (c.rto_armed && !rto_needed) begin
        c.rto_armed = 1'b0;
      end
    end else if (c.rto_armed && !rto_needed) begin
      timer.kind  = TIMER_RTO;
      timer.arm   = 1'b0;
      c.rto_armed = 1'b0;
    end else begin
      need_timer = 1'b0;
    end
    // keep every delay inside the range the timer takes
    if (timer.delay_us >= TimerDelayLimit) begin
      timer.delay_us = TimerDelayLimit - 1'b1;
    end else if (timer.delay_us == '0) begin
      timer.delay_us = time_us_t'(1);
    end
    c.ext = ext;
    final_ctx = c;
    cursor_write = {cursor_slot, cursor_offset};

    need_event = w.event_due;
    conn_event.conn = w.op.conn;
    conn_event.kind = w.event_kind;
    need_acked = w.acked_due;
    acked = '0;
    acked.conn = w.op.conn;
    acked.acked_slot = c.una_slot;
  end
  // verilator lint_on UNUSEDSIGNAL

  // Stall when an output queue is full, or when the connection's event slot is still taken.
  // The timer queue stalls the last stage whether or not it arms a timer, because the timer
  // decision comes after the sequence add and would put that add in front of every stage
  // enable. The timer unit drains its queue on its own.
  assign advance = !(last_valid && (timer_full ||
                                    (need_event && event_waiting[last_work.op.conn]) ||
                                    (need_acked && acked_full) || !write_ready));

  assign timer_push = advance && last_valid && need_timer;
  assign event_push = advance && last_valid && need_event;
  assign acked_push = advance && last_valid && need_acked;

  // Queue the write-backs. The context words wait in a RAM, which is read as the write
  // takes the port, so the port register holds only the connection.
  assign write_push = advance && last_valid;

  cw_fifo #(
      .Width($bits(conn_t)),
      .Depth(WriteDepth)
  ) u_write_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(write_push),
      .push_ready(write_ready),
      .push_data (last_work.op.conn),
      .pop_valid (write_valid),
      .pop_ready (write_pop),
      .pop_data  (write_head),
      .count     (spare_count_1)
  );

  cw_sram_1r1w #(
      .Depth(WriteRamDepth),
      .Width($bits(tcp_tx_ctx_t))
  ) u_write (
      .clk          (clk),
      .write_enable (write_push),
      .write_address(write_in_pointer_q),
      .write_data   (final_ctx),
      .read_enable  (write_pop),
      .read_address (write_out_pointer_q),
      .read_data    (write_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_in_pointer_q  <= '0;
      write_out_pointer_q <= '0;
    end else begin
      if (write_push) begin
        write_in_pointer_q <= write_in_pointer_q + 1'b1;
      end
      if (write_pop) begin
        write_out_pointer_q <= write_out_pointer_q + 1'b1;
      end
    end
  end

  // Segment descriptor
  assign desc_push = advance && last_valid && last_work.emit;

  always_comb begin
    desc = '0;
    desc.kind = last_work.emit_kind;
    desc.conn = last_work.op.conn;
    desc.seq = last_work.emit_seq;
    desc.flags = last_work.emit_flags;
    desc.ip_id = held_head.early.ip_id;
    desc.hdr = held_head.hdr;
    desc.len = last_work.seg_len;
    desc.offset = last_work.pos_offset;
    desc.first_tx = !last_work.retransmit;
    desc.slot_index = last_work.ring_first + ring_index_t'(last_work.pos_slot);
    desc.slot = slot_head.contents;
  end

  // Slot load request
  assign load_push = advance && last_valid && last_work.load;
  assign load.conn = last_work.op.conn;
  assign load.slot = last_work.load_slot;
  assign load.index = last_work.ring_first + ring_index_t'(last_work.load_slot);
  assign load.seq = last_work.load_seq;
  assign load.seq_is_end = last_work.load_from_end;

  // Results to the scheduler and the slot cache
  assign result_valid = advance && last_valid;
  assign result_conn = last_work.op.conn;
  assign result_more = last_work.more || timer_retry;
  assign result_ack_clear = last_work.ack_clear;
  // An entry stays pinned while it holds the contents of the next slot to send or of the one
  // after
  always_comb begin
    logic [15:0] send_slot;
    logic [15:0] after;
    if (last_work.cursor_mode) begin
      send_slot = final_ctx.ext.rxt_len == '0 ? final_ctx.una_slot : cursor_slot;
    end else begin
      send_slot = final_ctx.ext.retx_pending ? final_ctx.una_slot : final_ctx.nxt_slot;
    end
    after = (send_slot + 1'b1) & ring_mask;
    for (int unsigned parity = 0; parity < 2; parity++) begin
      logic [15:0] entry_slot;
      logic        entry_valid;
      entry_slot = last_work.cache_parity == 1'(parity) ? last_work.cache.slot :
          last_work.cache_next.slot;
      entry_valid = last_work.cache_parity == 1'(parity) ? last_work.slot_hit :
          last_work.next_hit;
      result_pinned[parity] = entry_valid && !last_work.rewound &&
          (entry_slot == send_slot || entry_slot == after);
    end
  end
  assign result_load = last_work.load;
  assign result_halt = last_work.dropped;
  assign cache_invalidate = advance && last_valid && last_work.rewound;
  assign cache_invalidate_conn = last_work.op.conn;

  assign busy = op_head_valid || port_valid_q || write_valid || p1_valid_q || ack_valid ||
      ack_hold_valid_q || last_valid || tx_read_valid || conn_cfg.req_valid;

  (* unused *) logic unused;
  assign unused = ^{
    spare_count_1,
    unused_count[0],
    unused_count[1],
    pipe_valid,
    pipe_outstanding,
    pipe_board_empty,
    slot_head.slot,
    slot_head.start
  };

endmodule
