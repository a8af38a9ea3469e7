// TCP transmit ACK processing, RTT and congestion window

module cw_tcptx_ackproc
  import cw_pkg::*;
  import cw_tcptx_pkg::*;
(
    input  logic            clk,
    input  logic            free_clk,
    input  logic            rst_n,
    input  logic            advance,
    // Only the TCP limits are read from the configuration
    // verilator lint_off UNUSEDSIGNAL
    input  cw_cfg_t         cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            in_valid,
    input  work_t           in_work,
    output logic            out_valid,
    output work_t           out_work,
    output logic            pipe_valid,
    output pipe_in_t        pipe_in,
    output early_t          early,
    output logic     [31:0] keepalive_idle_us,
    output logic     [31:0] keepalive_interval_us,
    output logic            settled_valid,
    output settled_t        settled
);

  localparam int unsigned Stages = 5;
  localparam logic [31:0] CwndLimit = 32'h4000_0000;
  localparam logic [23:0] RttLimit = 24'hFF_FFFF;

  logic  [Stages-1:0] valid_q;
  work_t              compare_q;
  work_t              result_q;
  work_t              apply_q;
  work_t              board_q;
  work_t              rto_q;
  work_t              compare_next;
  work_t              result_next;
  work_t              apply_next;
  work_t              board_next;
  work_t              rto_next;

  typedef struct packed {
    sack_block_t [SackBlocks-1:0] block;
    logic [SackBlocks-1:0][31:0]  key;
  } sack_set_t;

  // Order two SACK blocks by their distance above the ACK
  function automatic sack_set_t order_pair(sack_set_t set, int unsigned low, int unsigned high);
    sack_set_t result;
    result = set;
    if (set.key[high] < set.key[low]) begin
      result.block[low] = set.block[high];
      result.key[low] = set.key[high];
      result.block[high] = set.block[low];
      result.key[high] = set.key[low];
    end
    return result;
  endfunction

  function automatic logic [31:0] saturate_us(logic [41:0] wide);
    return wide[41:32] != '0 ? 32'hFFFF_FFFF : wide[31:0];
  endfunction

  // Convert the keepalive times to microseconds outside the operation path, on the free-running
  // clock so that the result follows cfg while the unit's clock is stopped. The settings are
  // static while connections are open, so the four cycles the result lags behind a change of
  // cfg do not matter.
  logic [31:0] idle_ms_q;
  logic [31:0] interval_ms_q;
  logic [41:0] idle_low_q;
  logic [41:0] interval_low_q;
  logic [41:0] idle_high_q;
  logic [41:0] interval_high_q;
  logic [41:0] idle_wide_q;
  logic [41:0] interval_wide_q;
  logic [31:0] idle_us_q;
  logic [31:0] interval_us_q;

  // Multiply by 1000 as 1024 less 24
  always_ff @(posedge free_clk) begin
    idle_ms_q <= cfg.keepalive_idle_ms;
    interval_ms_q <= cfg.keepalive_interval_ms;
    idle_high_q <= 42'(idle_ms_q) << 10;
    interval_high_q <= 42'(interval_ms_q) << 10;
    idle_low_q <= (42'(idle_ms_q) << 4) + (42'(idle_ms_q) << 3);
    interval_low_q <= (42'(interval_ms_q) << 4) + (42'(interval_ms_q) << 3);
    idle_wide_q <= idle_high_q - idle_low_q;
    interval_wide_q <= interval_high_q - interval_low_q;
    idle_us_q <= saturate_us(idle_wide_q);
    interval_us_q <= saturate_us(interval_wide_q);
  end

  // Hand the keepalive times to the later stages directly instead of down the work
  assign keepalive_idle_us = idle_us_q;
  assign keepalive_interval_us = interval_us_q;

  // Compare the ACK against the send state
  always_comb begin
    work_t   w;
    // Only some extension fields are read in this stage
    // verilator lint_off UNUSEDSIGNAL
    tx_ext_t ext;
    // verilator lint_on UNUSEDSIGNAL
    logic    open_valid;
    logic    window_take;
    w = in_work;
    ext = w.ctx.ext;
    w.live = w.ctx.state != TCP_CLOSED && w.ctx.state != TCP_DOWN;
    w.ack_above_una = seq_lt(w.ctx.snd_una, w.op.ack.ack);
    w.ack_above_nxt = seq_lt(w.ctx.snd_nxt, w.op.ack.ack);
    w.ack_le_max = seq_le(w.op.ack.ack, w.ctx.snd_max);
    w.ack_ge_una = seq_le(w.ctx.snd_una, w.op.ack.ack);
    w.wl1_lt_seq = seq_lt(w.ctx.snd_wl1, w.op.ack.seq);
    w.wl1_eq_seq = w.ctx.snd_wl1 == w.op.ack.seq;
    w.wl2_le_ack = seq_le(w.ctx.snd_wl2, w.op.ack.ack);
    w.acked = w.op.ack.ack - w.ctx.snd_una;
    w.rtt_hit = w.ctx.rtt_active && seq_le(w.ctx.rtt_seq, w.op.ack.ack);
    w.rtt_sample = w.now - w.ctx.rtt_stamp;
    w.cwnd_below = w.ctx.cwnd < w.ctx.ssthresh;
    w.boundary = w.ctx.snd_nxt - seq_t'(w.ctx.nxt_slot_offset);
    w.mark_hit = ext.mark_valid && seq_le(ext.mark_seq, w.op.ack.ack);
    w.past_mark = w.op.ack.ack - ext.mark_seq;
    w.fin_seq = w.ctx.stream_end + 1'b1;
    w.outstanding = w.ctx.snd_max - w.ctx.snd_una;
    w.max_after_ack = w.ctx.snd_max - w.op.ack.ack;
    w.covers_recover = seq_le(w.ctx.recover, w.op.ack.ack);
    w.above_recover = seq_lt(w.ctx.recover, w.op.ack.ack);
    w.below_rescue = seq_lt(w.op.ack.ack, w.ctx.bytes_acked);
    w.dup_base = w.op.kind == OP_ACK && w.live && w.op.ack.ack == w.ctx.snd_una &&
        w.ctx.snd_una != w.ctx.snd_max;
    w.same_window = w.op.ack.window_scaled == w.ctx.snd_wnd;

    // Keep the SACK blocks that lie above the ACK and inside what was sent. A first block that
    // lies inside the second is a D-SACK (RFC 2883, section 4) and adds nothing.
    for (int unsigned b = 0; b < SackBlocks; b++) begin
      sack_block_t block;
      block = w.op.ack.sack[b];
      w.sack_in_valid[b] = w.cfg.hdr.sack_enabled && 3'(b) < w.op.ack.sack_count &&
          seq_lt(w.op.ack.ack, block.left) && seq_lt(block.left, block.right) &&
          seq_le(block.right, w.ctx.snd_max);
      w.sack_in[b]   = block;
      w.sack_key[b]  = block.left - w.op.ack.ack;
      w.sack_size[b] = block.right - block.left;
    end
    if (w.op.ack.sack_count >= 3'd2 &&
        seq_le(w.op.ack.sack[1].left, w.op.ack.sack[0].left) &&
        seq_le(w.op.ack.sack[0].right, w.op.ack.sack[1].right)) begin
      w.sack_in_valid[0] = 1'b0;
    end

    // keep a stored block that stays above the ACK and that no new block overlaps or touches
    for (int unsigned s = 0; s < SackBlocks; s++) begin
      sack_block_t stored;
      logic        replaced;
      stored = w.ctx.sack_board[s];
      replaced = 1'b0;
      for (int unsigned b = 0; b < SackBlocks; b++) begin
        if (seq_le(w.op.ack.sack[b].left, stored.right) &&
            seq_le(stored.left, w.op.ack.sack[b].right) && w.sack_in_valid[b]) begin
          replaced = 1'b1;
        end
      end
      w.board_kept[s] = 3'(s) < w.ctx.sack_count && seq_lt(w.op.ack.ack, stored.left) &&
          !replaced;
      w.board_key[s] = stored.left - w.op.ack.ack;
      w.board_size[s] = stored.right - stored.left;
    end
    w.stream_grows = seq_lt(w.ctx.stream_end, w.op.stream_end);
    w.idle_us = w.now - ext.last_rx_us;

    // initial window from RFC 5681, section 3.1
    if (w.cfg.mss > 16'd2190) begin
      w.initial_window = 32'(w.cfg.mss) << 1;
    end else if (w.cfg.mss > 16'd1095) begin
      w.initial_window = (32'(w.cfg.mss) << 1) + 32'(w.cfg.mss);
    end else begin
      w.initial_window = 32'(w.cfg.mss) << 2;
    end
    compare_next = w;

    // Apply the ACK to the early fields here, as the apply stage would
    open_valid = w.op.kind == OP_OPEN && w.cfg.valid;
    window_take = w.op.kind == OP_ACK && w.live && w.ack_ge_una && w.ack_le_max &&
        (w.wl1_lt_seq || (w.wl1_eq_seq && w.wl2_le_ack));
    early.snd_wl1 = w.ctx.snd_wl1;
    early.snd_wl2 = w.ctx.snd_wl2;
    early.rtt_seq = w.ctx.rtt_seq;
    early.rtt_stamp = w.ctx.rtt_stamp;
    early.last_ack_sent = w.ctx.last_ack_sent;
    early.last_window_sent = w.ctx.last_window_sent;
    early.ip_id = w.ctx.ip_id;
    early.mark_seq = ext.mark_seq;
    early.last_rx_us = ext.last_rx_us;
    if (w.op.kind == OP_SENT) begin
      early.last_ack_sent = w.op.stream_end;
      early.last_window_sent = w.op.ack.window_scaled[15:0];
    end
    if (open_valid) begin
      early = '0;
      early.snd_wl1 = w.cfg.irs + 1'b1;
      early.snd_wl2 = w.cfg.iss + 1'b1;
      early.last_ack_sent = w.cfg.irs + 1'b1;
      early.last_rx_us = w.now;
    end else if (w.op.kind != OP_OPEN && w.live) begin
      if (w.op.kind == OP_ACK) begin
        early.last_rx_us = w.now;
      end
      if (window_take) begin
        early.snd_wl1 = w.op.ack.seq;
        early.snd_wl2 = w.op.ack.ack;
      end
    end
  end

  // Decide what the ACK changes
  always_comb begin
    work_t     w;
    // Only some extension fields are read in this stage
    // verilator lint_off UNUSEDSIGNAL
    tx_ext_t   ext;
    // verilator lint_on UNUSEDSIGNAL
    logic      is_ack;
    seq_t      flight;
    sack_set_t sorted;
    logic [2*SackBlocks-1:0][31:0] sizes;
    w = compare_q;
    ext = w.ctx.ext;
    is_ack = w.op.kind == OP_ACK && w.live;
    w.ack_new = is_ack && w.ack_above_una && w.ack_le_max;
    w.window_take = is_ack && w.ack_ge_una && w.ack_le_max &&
        (w.wl1_lt_seq || (w.wl1_eq_seq && w.wl2_le_ack));
    w.boundary_hit = w.ack_new && seq_le(w.boundary, w.op.ack.ack) &&
        w.ctx.nxt_slot != w.ctx.una_slot;
    w.fin_ack = w.ack_new && w.ctx.fin_sent && w.op.ack.ack == w.fin_seq;

    // count the duplicates after the final snd_una, folded ones included
    if (w.ack_new) begin
      w.dup_run = w.op.ack.ack != w.ctx.snd_max ? {1'b0, w.op.dup_more} : '0;
      w.dup_sum = w.dup_run;
    end else if (w.dup_base && (w.same_window || w.window_take)) begin
      // folded repeats carry the window that this entry installs
      w.dup_run = {1'b0, w.op.dup_more} + {3'b0, w.op.first_pure && w.same_window};
      w.dup_sum = {1'b0, w.ctx.dupacks} + w.dup_run;
    end else begin
      w.dup_run = '0;
      w.dup_sum = {1'b0, w.ctx.dupacks};
    end
    w.dup_total = w.dup_sum[DupCountWidth] ? '1 : w.dup_sum[DupCountWidth-1:0];
    w.inflation = 32'(w.cfg.mss) * 32'(w.dup_run);

    // sort the new blocks in two layers and add up the SACKed bytes
    for (int unsigned b = 0; b < SackBlocks; b++) begin
      if (!w.sack_in_valid[b]) begin
        w.sack_key[b] = '1;
      end
    end
    sorted = order_pair({w.sack_in, w.sack_key}, 0, 1);
    sorted = order_pair(sorted, 2, 3);
    sorted = order_pair(sorted, 0, 2);
    sorted = order_pair(sorted, 1, 3);
    w.sack_in = sorted.block;
    w.sack_key = sorted.key;
    for (int unsigned b = 0; b < SackBlocks; b++) begin
      sizes[b] = w.sack_in_valid[b] ? w.sack_size[b] : '0;
      sizes[SackBlocks+b] = w.board_kept[b] ? w.board_size[b] : '0;
    end
    // one multi-operand sum, so synthesis builds a carry-save tree with a single carry chain
    w.sacked_bytes = sizes[0] + sizes[1] + sizes[2] + sizes[3] + sizes[4] + sizes[5] + sizes[6] +
        sizes[7];
    w.sack_in_count = 3'(w.sack_in_valid[0]) + 3'(w.sack_in_valid[1]) + 3'(w.sack_in_valid[2]) +
        3'(w.sack_in_valid[3]);
    w.board_kept_count = 3'(w.board_kept[0]) + 3'(w.board_kept[1]) + 3'(w.board_kept[2]) +
        3'(w.board_kept[3]);

    // move the kept blocks to the front, still in order
    for (int unsigned slot = 0; slot < SackBlocks; slot++) begin
      w.board_low[slot] = '0;
      w.board_low_key[slot] = '1;
    end
    for (int unsigned s = 0; s < SackBlocks; s++) begin
      logic [2:0] place;
      place = '0;
      for (int unsigned lower = 0; lower < s; lower++) begin
        place = place + 3'(w.board_kept[lower]);
      end
      if (w.board_kept[s]) begin
        w.board_low[place[1:0]] = w.ctx.sack_board[s];
        w.board_low_key[place[1:0]] = w.board_key[s];
      end
    end
    w.sack_take = is_ack && w.cfg.hdr.sack_enabled && w.ack_ge_una && w.ack_le_max;
    w.dup_window = 32'(w.cfg.mss) * 32'(w.dup_sum);

    // work out the recovery windows (RFC 5681, section 3.2, and RFC 6582, section 3.2)
    flight = w.ack_new ? w.max_after_ack : w.outstanding;
    w.enter_ssthresh = (flight >> 1) > (32'(w.cfg.mss) << 1) ? flight >> 1 : 32'(w.cfg.mss) << 1;
    w.full_cwnd = (w.max_after_ack > 32'(w.cfg.mss) ? w.max_after_ack : 32'(w.cfg.mss)) +
        32'(w.cfg.mss);
    if (w.full_cwnd > w.ctx.ssthresh) begin
      w.full_cwnd = w.ctx.ssthresh;
    end
    w.deflated_cwnd = (w.ctx.cwnd > w.acked ? w.ctx.cwnd - w.acked : '0) +
        (w.acked >= 32'(w.cfg.mss) ? 32'(w.cfg.mss) : '0);
    if (w.deflated_cwnd < 32'(w.cfg.mss)) begin
      w.deflated_cwnd = 32'(w.cfg.mss);
    end
    w.ss_increment = w.acked < (32'(w.cfg.mss) << 1) ? w.acked : 32'(w.cfg.mss) << 1;
    w.ca_sum = w.ctx.bytes_acked + w.acked;
    w.rtt_error = (w.rtt_sample > time_us_t'(w.ctx.srtt_us)) ?
        w.rtt_sample - time_us_t'(w.ctx.srtt_us) : time_us_t'(w.ctx.srtt_us) - w.rtt_sample;
    w.first_sample = w.ctx.srtt_us == '0;
    w.past_boundary = w.op.ack.ack - w.boundary;
    result_next = w;
  end

  // Apply the ACK, the command or the event to the context
  always_comb begin
    work_t              w;
    // Only some extension fields are read in this stage
    // verilator lint_off UNUSEDSIGNAL
    tx_ext_t            ext;
    // verilator lint_on UNUSEDSIGNAL
    tcp_tx_ctx_t        c;
    logic        [23:0] sample;
    logic        [15:0] ring_mask;
    sack_set_t          sorted;
    logic        [ 3:0] union_count;
    w = result_q;
    c = w.ctx;
    ext = c.ext;
    sorted = order_pair({w.sack_in, w.sack_key}, 1, 2);
    union_count = 4'(w.sack_in_count) + 4'(w.board_kept_count);
    w.sack_lost = w.sack_take &&
        (union_count >= 4'd3 || w.sacked_bytes > (32'(w.cfg.mss) << 1));

    // The lowest four of the new and the kept blocks, both sorted, are the smaller of each
    // pair taken from opposite ends. They come out bitonic and are sorted in the next stage.
    for (int unsigned b = 0; b < SackBlocks; b++) begin
      if (w.board_low_key[SackBlocks-1-b] < sorted.key[b]) begin
        w.sack_in[b]  = w.board_low[SackBlocks-1-b];
        w.sack_key[b] = w.board_low_key[SackBlocks-1-b];
      end else begin
        w.sack_in[b]  = sorted.block[b];
        w.sack_key[b] = sorted.key[b];
      end
    end
    sample = w.rtt_sample[31:24] != '0 ? RttLimit : w.rtt_sample[23:0];
    ring_mask = w.cfg.ring_shift >= 8'd16 ? 16'hFFFF : (16'h1 << w.cfg.ring_shift[3:0]) - 1'b1;
    w.slots_moved = 1'b0;
    w.rewound = 1'b0;
    w.rtt_update = 1'b0;
    w.rto_restart = 1'b0;
    w.closed_event = 1'b0;

    // The first stage has formed the early fields, so they are left alone here
    if (w.op.kind == OP_OPEN) begin
      if (w.cfg.valid) begin
        c = '0;
        ext = '0;
        c.state = TCP_ESTABLISHED;
        c.snd_una = w.cfg.iss + 1'b1;
        c.snd_nxt = w.cfg.iss + 1'b1;
        c.snd_max = w.cfg.iss + 1'b1;
        c.stream_end = w.cfg.iss + 1'b1;
        c.snd_wnd = 32'(w.cfg.peer_window) << w.cfg.snd_wscale;
        c.cwnd = w.initial_window;
        c.ssthresh = CwndLimit;
        c.rto_us = cfg.rto_initial_us[31:24] != '0 ? RttLimit : cfg.rto_initial_us[23:0];
        c.recover = w.cfg.iss;
      end
    end else if (w.live) begin
      case (w.op.kind)
        OP_FIN: c.fin_requested = 1'b1;
        OP_CLOSE: c.state = TCP_CLOSED;
        OP_STOP: c.state = TCP_DOWN;
        OP_SERVICE, OP_HINT, OP_ACK, OP_OPEN, OP_DROP, OP_SENT: ;
        default: ;
      endcase

      // Extend the stream by a hint, alone or taken with an ACK
      if ((w.op.kind == OP_HINT || (w.op.kind == OP_ACK && w.op.hint_folded)) &&
          w.stream_grows && !c.fin_requested) begin
        c.stream_end = w.op.stream_end;
      end

      // ACK from the peer
      if (w.op.kind == OP_ACK) begin
        c.keepalive_count = '0;
      end
      if (w.window_take) begin
        c.snd_wnd = w.op.ack.window_scaled;
        if (w.op.ack.window_scaled != '0) begin
          c.persist_armed   = 1'b0;
          ext.persist_shift = '0;
        end
      end
      if (w.op.kind == OP_ACK) begin
        c.dupacks = w.dup_total;
      end
      if (w.ack_new) begin
        c.snd_una = w.op.ack.ack;
        c.retx_count = '0;
        w.rto_restart = 1'b1;

        // keep HighRxt where it was
        ext.rxt_len = 32'(ext.rxt_len) > w.acked ? ext.rxt_len - rxt_len_t'(w.acked) : '0;

        // Leave recovery on a full ACK, else resend the next hole and deflate (RFC 6582).
        // With SACK, cwnd stays at ssthresh and pipe limits the data (RFC 6675, section 5),
        // and snd_una is resent only once the ACK has passed HighRxt and RescueRxt. During
        // SACK recovery bytes_acked holds RescueRxt, which the rescue moves to RecoveryPoint,
        // so after the rescue only NextSeg resends.
        if (c.in_recovery) begin
          if (!w.cfg.hdr.sack_enabled || w.covers_recover) begin
            c.bytes_acked = '0;
          end
          if (w.covers_recover) begin
            c.in_recovery = 1'b0;
            if (!w.cfg.hdr.sack_enabled) begin
              c.cwnd = w.full_cwnd;
            end
            ext.retx_pending = 1'b0;
            ext.rxt_len = '0;
          end else begin
            if (!w.cfg.hdr.sack_enabled) begin
              c.cwnd = w.deflated_cwnd;
            end
            c.rtt_active = 1'b0;
            if (!w.cfg.hdr.sack_enabled || (ext.rxt_len == '0 && !w.below_rescue)) begin
              ext.retx_pending = 1'b1;
              w.rewound = 1'b1;
            end
          end
        end else if (w.cwnd_below) begin
          // slow start and congestion avoidance with byte counting (RFC 3465)
          c.cwnd = c.cwnd + w.ss_increment;
        end else if (w.ca_sum >= c.cwnd) begin
          c.bytes_acked = w.ca_sum - c.cwnd;
          c.cwnd = c.cwnd + 32'(w.cfg.mss);
        end else begin
          c.bytes_acked = w.ca_sum;
        end

        // RTT sample with Karn's rule (RFC 6298, section 2)
        if (w.rtt_hit) begin
          c.rtt_active = 1'b0;
          c.backoff = '0;
          w.rtt_update = 1'b1;
          if (w.first_sample) begin
            c.srtt_us   = sample == '0 ? 24'd1 : sample;
            c.rttvar_us = sample >> 1;
          end else begin
            c.rttvar_us = c.rttvar_us - (c.rttvar_us >> 2) +
                (w.rtt_error[31:24] != '0 ? RttLimit >> 2 : w.rtt_error[23:0] >> 2);
            c.srtt_us = c.srtt_us - (c.srtt_us >> 3) + (sample >> 3);
          end
        end

        // move the acknowledged slot position
        if (w.boundary_hit) begin
          c.una_slot = c.nxt_slot;
          c.una_slot_offset = pdu_len_t'(w.past_boundary);
          w.slots_moved = 1'b1;
        end else if (w.mark_hit) begin
          c.una_slot = (ext.mark_slot + 1'b1) & ring_mask;
          c.una_slot_offset = pdu_len_t'(w.past_mark);
          w.slots_moved = 1'b1;
        end else begin
          c.una_slot_offset = c.una_slot_offset + pdu_len_t'(w.acked);
        end
        if (w.mark_hit) begin
          ext.mark_valid = 1'b0;
        end

        // Move snd_nxt up to an ACK above it, which can follow a timeout rewind
        if (w.ack_above_nxt) begin
          c.snd_nxt = c.snd_una;
          c.nxt_slot = c.una_slot;
          c.nxt_slot_offset = c.una_slot_offset;
        end

        // our FIN acknowledged
        if (w.fin_ack) begin
          ext.fin_acked = 1'b1;
          case (c.state)
            TCP_FIN_WAIT_1: c.state = TCP_FIN_WAIT_2;
            TCP_CLOSING, TCP_LAST_ACK: begin
              c.state = TCP_CLOSED;
              w.closed_event = 1'b1;
            end
            TCP_CLOSED, TCP_ESTABLISHED, TCP_CLOSE_WAIT, TCP_FIN_WAIT_2, TCP_DOWN: ;
            default: ;
          endcase
        end
      end

      // the merged blocks are written in the next stage
      if (w.sack_take) begin
        c.sack_count = union_count > 4'(SackBlocks) ? 3'(SackBlocks) : 3'(union_count);
      end

      // inflate during recovery, or enter it on the third duplicate (RFC 5681, section 3.2),
      // or when the scoreboard shows snd_una lost (RFC 6675, section 5)
      if (c.in_recovery) begin
        if (!w.cfg.hdr.sack_enabled) begin
          c.cwnd = c.cwnd + w.inflation;
        end
      end else if (w.above_recover && (w.dup_total >= dup_count_t'(3) || w.sack_lost) &&
                   (w.dup_run != '0 || w.sack_lost)) begin
        c.ssthresh = w.enter_ssthresh;
        c.cwnd = w.cfg.hdr.sack_enabled ? w.enter_ssthresh : w.enter_ssthresh + w.dup_window;
        ext.rxt_len = '0;
        c.bytes_acked = w.cfg.hdr.sack_enabled ? c.snd_una : '0;
        c.recover = c.snd_max;
        c.in_recovery = 1'b1;
        c.rtt_active = 1'b0;
        ext.retx_pending = 1'b1;
        w.rewound = 1'b1;
      end
      if (c.cwnd > CwndLimit) begin
        c.cwnd = CwndLimit;
      end

      // events from the receive side
      if (w.op.flags.fin_received && !ext.peer_fin) begin
        ext.peer_fin = 1'b1;
        case (c.state)
          TCP_ESTABLISHED: c.state = TCP_CLOSE_WAIT;
          TCP_FIN_WAIT_1: c.state = TCP_CLOSING;
          TCP_FIN_WAIT_2: begin
            c.state = TCP_CLOSED;
            w.closed_event = 1'b1;
          end
          TCP_CLOSED, TCP_CLOSE_WAIT, TCP_CLOSING, TCP_LAST_ACK, TCP_DOWN: ;
          default: ;
        endcase
      end
      if (w.op.flags.conn_down) begin
        c.state = TCP_DOWN;
      end
    end
    c.ext = ext;
    w.ctx = c;
    apply_next = w;
  end

  // Finish sorting the merged scoreboard
  always_comb begin
    work_t     w;
    // The keys are not needed after the last layer
    // verilator lint_off UNUSEDSIGNAL
    sack_set_t sorted;
    // verilator lint_on UNUSEDSIGNAL
    w = apply_q;
    sorted = order_pair({w.sack_in, w.sack_key}, 0, 2);
    sorted = order_pair(sorted, 1, 3);
    sorted = order_pair(sorted, 0, 1);
    sorted = order_pair(sorted, 2, 3);
    if (w.sack_take) begin
      for (int unsigned b = 0; b < SackBlocks; b++) begin
        w.ctx.sack_board[b] = 3'(b) < w.ctx.sack_count ? sorted.block[b] : '0;
      end
    end
    board_next = w;
  end

  // Compute the RTO from SRTT and RTTVAR, and what NextSeg and limited transmit may send
  always_comb begin
    work_t              w;
    // Only some extension fields are read in this stage
    // verilator lint_off UNUSEDSIGNAL
    tx_ext_t            ext;
    // verilator lint_on UNUSEDSIGNAL
    logic        [31:0] variance;
    seq_t               top_right;
    seq_t               outstanding;
    logic               sack_recovery;
    w = board_q;
    ext = w.ctx.ext;
    variance = 32'(w.ctx.rttvar_us) << 2;
    if (variance == '0) begin
      variance = 32'd1;
    end
    w.rto_raw = w.rtt_update ? 32'(w.ctx.srtt_us) + variance : 32'(w.ctx.rto_us);

    // rules 1 and 3 of NextSeg look below the highest SACKed byte, rule 4 above it
    top_right = w.ctx.sack_board[w.ctx.sack_count == '0 ? 2'd0 : 2'(w.ctx.sack_count - 1'b1)].right;
    sack_recovery = w.cfg.hdr.sack_enabled && w.ctx.in_recovery;
    w.rxt_seq = w.ctx.snd_una + seq_t'(ext.rxt_len);
    w.rxt_below_top = w.ctx.sack_count != '0 && seq_lt(w.rxt_seq, top_right);
    w.new_ready = seq_lt(w.ctx.snd_nxt, w.ctx.stream_end) &&
        (w.ctx.snd_nxt - w.ctx.snd_una) < w.ctx.snd_wnd;
    w.rescue_ready = sack_recovery && !w.rxt_below_top && !w.new_ready &&
        seq_lt(w.ctx.bytes_acked, w.ctx.snd_una) && seq_lt(w.rxt_seq, w.ctx.snd_max);

    // The cursor runs only while HighRxt fits its offset field. The peer window is counted
    // from snd_una, so a retransmission at the cursor has what is left above HighRxt.
    outstanding = w.ctx.snd_max - w.ctx.snd_una;
    w.rxt_room = outstanding < (seq_t'(1) << RxtLenWidth);
    w.rxt_window = w.ctx.snd_wnd > 32'(ext.rxt_len) ? w.ctx.snd_wnd - 32'(ext.rxt_len) : '0;

    // limited transmit on the first two duplicates (RFC 3042)
    if (!w.ctx.in_recovery && (w.ctx.dupacks == 3'd1 || w.ctx.dupacks == 3'd2)) begin
      w.cwnd_limit = w.ctx.cwnd + (32'(w.cfg.mss) << 1);
    end else begin
      w.cwnd_limit = w.ctx.cwnd;
    end
    rto_next = w;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[Stages-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      compare_q <= compare_next;
      result_q  <= result_next;
      apply_q   <= apply_next;
      board_q   <= board_next;
      rto_q     <= rto_next;
    end
  end

  assign out_valid = valid_q[Stages-1];
  assign out_work = rto_q;

  // Hand the context after the ACK to the pipe estimate
  assign pipe_valid = valid_q[3];
  assign pipe_in.snd_una = board_q.ctx.snd_una;
  assign pipe_in.snd_max = board_q.ctx.snd_max;
  assign pipe_in.rxt_len = board_q.ctx.ext.rxt_len;
  assign pipe_in.board = board_q.ctx.sack_board;
  assign pipe_in.count = board_q.ctx.sack_count;
  assign pipe_in.mss = board_q.cfg.mss;

  // Hand the fields that later stages leave alone to the settled store
  assign settled_valid = valid_q[3];
  assign settled = settled_of(board_q.ctx);

endmodule
