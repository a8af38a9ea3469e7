// TCP receive decision pipeline

module cw_tcprx_decide
  import cw_pkg::*;
  import cw_tcprx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic advance,

    input logic      in_valid,
    input item_t     in_item,
    // The reserved bits are written as zero and never read
    // verilator lint_off UNUSEDSIGNAL
    input rx_ctx_t   in_context,
    // verilator lint_on UNUSEDSIGNAL
    input tx_view_t  in_tx,
    input cfg_view_t in_cfg,
    input ack_side_t in_side,

    input time_us_t    now_us,
    input logic [31:0] delack_us,
    input logic [ 4:0] reassembly_shift,

    input logic [ConnCount-1:0] hold,

    output logic    [2:0] stage_valid,
    output conn_t   [2:0] stage_conn,
    output logic          out_valid,
    output result_t       out_result
);

  localparam logic [15:0] SegmentLenZero = 16'd0;
  localparam int SlotCount = 4;
  localparam int SlotWidth = $clog2(SlotCount);

  typedef logic [SlotWidth-1:0] slot_t;


  // --------------------------------------------------------------------------
  // Context slots: the whole context waits in a register file from the join
  // to the commit, and the stages carry only the fields they read
  // --------------------------------------------------------------------------
  slot_t                       join_slot_q;
  slot_t                       d1_slot_q;
  slot_t                       d2_slot_q;
  slot_t                       d3_slot_q;
  logic                        slot_read;
  slot_t                       slot_read_address;
  logic  [RxCtxFieldBits-1:0] slot_data;
  ctx_flags_t                  in_flags;

  assign in_flags = '{
          state: in_context.state,
          rcv_nxt: in_context.rcv_nxt,
          ooo_count: in_context.ooo_count,
          unacked_segments: in_context.unacked_segments,
          delack_armed: in_context.delack_armed,
          drain_active: in_context.drain_active
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      join_slot_q <= '0;
    end else if (advance && in_valid) begin
      join_slot_q <= join_slot_q + 1'b1;
    end
  end


  // --------------------------------------------------------------------------
  // Stage 1: differences against the receive context
  // --------------------------------------------------------------------------
  logic            d1_valid_q;
  item_t           d1_item_q;
  ctx_flags_t      d1_context_q;
  logic     [31:0] d1_peer_ts_recent_q;
  logic     [15:0] d1_mss_q;
  logic     [ 3:0] d1_snd_wscale_q;
  logic            d1_ts_enabled_q;
  logic            d1_sack_enabled_q;
  seq_t            d1_offset_q;
  seq_t            d1_window_q;
  logic            d1_ts_older_q;
  logic            d1_ack_above_q;
  logic            d1_seq_after_ack_q;
  time_us_t        d1_delack_left_q;
  seq_t            d1_pending_edge_q;
  logic            d1_caught_up_q;
  seq_t            d1_irs_next_q;
  time_us_t        d1_deadline_q;
  logic     [15:0] d1_segment_len_q;
  seq_t            d1_area_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
    end else if (advance) begin
      d1_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      d1_item_q <= in_item;
      d1_slot_q <= join_slot_q;
      d1_context_q <= in_flags;
      d1_peer_ts_recent_q <= in_cfg.peer_ts_recent;
      d1_mss_q <= in_cfg.mss;
      d1_snd_wscale_q <= in_cfg.snd_wscale;
      d1_ts_enabled_q <= in_cfg.ts_enabled;
      d1_sack_enabled_q <= in_cfg.sack_enabled;
      d1_offset_q <= in_item.segment.seq - in_context.rcv_nxt;
      d1_window_q <= in_context.rcv_adv - in_context.rcv_nxt;
      d1_ts_older_q <= seq_lt(in_item.segment.ts_val, in_context.ts_recent);
      d1_ack_above_q <= seq_lt(in_tx.snd_max, in_item.segment.ack);
      d1_seq_after_ack_q <= seq_lt(in_tx.last_ack_sent, in_item.segment.seq);
      d1_delack_left_q <= in_context.delack_deadline - now_us;
      d1_pending_edge_q <= (in_item.report ? in_item.segment.seq : in_context.deliver_ptr) -
          in_context.rcv_adv;
      d1_caught_up_q <= in_tx.last_ack_sent == in_context.rcv_nxt;
      d1_irs_next_q <= in_cfg.irs + 1'b1;
      d1_deadline_q <= now_us + delack_us;
      d1_segment_len_q <= 16'(in_item.segment.payload_len) + 16'(in_item.segment.flags.syn) +
          16'(in_item.segment.flags.fin);
      d1_area_q <= seq_t'(1) << reassembly_shift;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: window, timestamp and ACK compares
  // --------------------------------------------------------------------------
  logic            d2_valid_q;
  item_t           d2_item_q;
  ctx_flags_t      d2_context_q;
  logic     [31:0] d2_peer_ts_recent_q;
  logic     [15:0] d2_mss_q;
  logic     [ 3:0] d2_snd_wscale_q;
  logic            d2_ts_enabled_q;
  logic            d2_sack_enabled_q;
  logic            d2_offset_negative_q;
  seq_t            d2_window_q;
  logic     [15:0] d2_segment_len_q;
  seq_t            d2_last_offset_q;
  logic            d2_offset_inside_q;
  logic            d2_offset_zero_q;
  logic            d2_window_zero_q;
  logic            d2_paws_fail_q;
  logic            d2_ts_missing_q;
  logic            d2_ts_update_q;
  logic            d2_ack_above_q;
  logic            d2_delack_running_q;
  logic            d2_in_order_q;
  logic     [15:0] d2_skip_q;
  logic            d2_full_q;
  logic            d2_caught_up_q;
  seq_t            d2_pending_gain_q;
  seq_t            d2_irs_next_q;
  time_us_t        d2_deadline_q;
  seq_t            d2_area_q;
  logic            d2_hold_q;
  logic            d1_ts_on;
  logic     [15:0] d1_skip;

  assign d1_ts_on = d1_ts_enabled_q;
  assign d1_skip  = 16'd0 - d1_offset_q[15:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d2_valid_q <= 1'b0;
    end else if (advance) begin
      d2_valid_q <= d1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      d2_item_q <= d1_item_q;
      d2_slot_q <= d1_slot_q;
      d2_context_q <= d1_context_q;
      d2_peer_ts_recent_q <= d1_peer_ts_recent_q;
      d2_mss_q <= d1_mss_q;
      d2_snd_wscale_q <= d1_snd_wscale_q;
      d2_ts_enabled_q <= d1_ts_enabled_q;
      d2_sack_enabled_q <= d1_sack_enabled_q;
      d2_offset_negative_q <= d1_offset_q[31];
      d2_window_q <= d1_window_q;
      d2_segment_len_q <= d1_segment_len_q;
      d2_last_offset_q <= d1_offset_q + seq_t'(d1_segment_len_q) - 1'b1;
      d2_offset_inside_q <= d1_offset_q < d1_window_q;
      d2_offset_zero_q <= d1_offset_q == '0;
      d2_window_zero_q <= d1_window_q == '0;
      d2_paws_fail_q <= d1_ts_on && d1_item_q.segment.ts_present && d1_ts_older_q;
      d2_ts_missing_q <= d1_ts_on && !d1_item_q.segment.ts_present;
      d2_ts_update_q <= d1_ts_on && d1_item_q.segment.ts_present && !d1_ts_older_q &&
          !d1_seq_after_ack_q;
      d2_ack_above_q <= d1_ack_above_q;
      d2_delack_running_q <= d1_context_q.delack_armed && !d1_delack_left_q[31] &&
          d1_delack_left_q != '0;
      d2_in_order_q <= d1_offset_q[31] || d1_offset_q == '0;
      d2_skip_q <= d1_skip;
      d2_full_q <= 16'(d1_item_q.segment.payload_len) >= d1_mss_q;
      d2_caught_up_q <= d1_caught_up_q;
      d2_pending_gain_q <= d1_pending_edge_q + d1_area_q;
      d2_irs_next_q <= d1_irs_next_q;
      d2_deadline_q <= d1_deadline_q;
      d2_area_q <= d1_area_q;
      d2_hold_q <= hold[d1_item_q.segment.conn] && d1_item_q.segment.payload_len != '0;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: classify the segment and size the delivery
  // --------------------------------------------------------------------------
  typedef enum logic [3:0] {
    CLASS_COMMAND,
    CLASS_CLOSED,
    CLASS_TS_MISSING,
    CLASS_PAWS,
    CLASS_OUTSIDE,
    CLASS_RST_OUTSIDE,
    CLASS_RST_EXACT,
    CLASS_CHALLENGE,
    CLASS_NO_ACK,
    CLASS_ACK_ABOVE,
    CLASS_ACCEPT,
    CLASS_REPORT
  } class_e;

  logic            d2_acceptable;
  logic            d2_state_open;
  class_e          d2_class;
  logic     [15:0] d2_available;
  logic            d2_window_large;
  logic     [15:0] d2_deliver_len;
  logic            d2_fin_ok;
  logic            d2_has_text;
  logic            d2_deliver_path;
  logic     [15:0] d2_increment;
  logic     [ 2:0] d2_count;

  logic            d3_valid_q;
  item_t           d3_item_q;
  ctx_flags_t      d3_context_q;
  logic     [31:0] d3_peer_ts_recent_q;
  logic     [ 3:0] d3_snd_wscale_q;
  logic            d3_ts_enabled_q;
  logic            d3_sack_enabled_q;
  class_e          d3_class_q;
  logic            d3_out_of_order_q;
  logic            d3_deliver_path_q;
  logic     [15:0] d3_deliver_len_q;
  fs_addr_t        d3_skip_q;
  logic            d3_fin_ok_q;
  logic     [15:0] d3_increment_q;
  logic     [ 2:0] d3_count_q;
  seq_t            d3_gain_q;
  seq_t            d3_window_after_q;
  seq_t            d3_threshold_q;
  seq_t            d3_increment_area_q;
  seq_t            d3_irs_next_q;
  time_us_t        d3_deadline_q;
  logic            d3_ts_update_q;
  logic            d3_delack_running_q;
  logic            d3_offset_zero_q;
  logic            d3_hold_q;

  assign d2_state_open = d2_context_q.state == TCP_ESTABLISHED ||
      d2_context_q.state == TCP_CLOSE_WAIT;

  // Sequence acceptability, RFC 9293 section 3.10.7.4
  always_comb begin
    if (d2_segment_len_q == SegmentLenZero) begin
      d2_acceptable = d2_window_zero_q ? d2_offset_zero_q : d2_offset_inside_q;
    end else begin
      d2_acceptable = !d2_window_zero_q && (d2_offset_inside_q || d2_last_offset_q < d2_window_q);
    end
  end

  always_comb begin
    if (d2_item_q.command) begin
      d2_class = CLASS_COMMAND;
    end else if (d2_item_q.report) begin
      d2_class = CLASS_REPORT;
    end else if (!d2_state_open) begin
      d2_class = CLASS_CLOSED;
    end else if (d2_ts_missing_q && !d2_item_q.segment.flags.rst) begin
      d2_class = CLASS_TS_MISSING;
    end else if (d2_paws_fail_q && !d2_item_q.segment.flags.rst) begin
      d2_class = CLASS_PAWS;
    end else if (!d2_acceptable && d2_item_q.segment.flags.rst) begin
      d2_class = CLASS_RST_OUTSIDE;
    end else if (!d2_acceptable && !d2_item_q.segment.flags.syn) begin
      d2_class = CLASS_OUTSIDE;
    end else if (d2_item_q.segment.flags.rst) begin
      d2_class = d2_offset_zero_q ? CLASS_RST_EXACT : CLASS_CHALLENGE;
    end else if (d2_item_q.segment.flags.syn) begin
      d2_class = CLASS_CHALLENGE;
    end else if (!d2_item_q.segment.flags.ack) begin
      d2_class = CLASS_NO_ACK;
    end else if (d2_ack_above_q) begin
      d2_class = CLASS_ACK_ABOVE;
    end else begin
      d2_class = CLASS_ACCEPT;
    end
  end

  // Trim the front to rcv_nxt and the tail to the window. Payload of a held connection takes the
  // stored path, as behind a drain.
  assign d2_has_text = d2_item_q.segment.payload_len != '0 || d2_item_q.segment.flags.fin;
  assign d2_deliver_path = d2_in_order_q && d2_context_q.state == TCP_ESTABLISHED &&
      !d2_context_q.drain_active && !d2_hold_q && !d2_item_q.command && !d2_item_q.report;
  assign d2_available = 16'(d2_item_q.segment.payload_len) - d2_skip_q;
  assign d2_window_large = d2_window_q[31:16] != '0;

  always_comb begin
    if (!d2_window_large && d2_available > d2_window_q[15:0]) begin
      d2_deliver_len = d2_window_q[15:0];
      d2_fin_ok = 1'b0;
    end else begin
      d2_deliver_len = d2_available;
      d2_fin_ok = d2_item_q.segment.flags.fin && d2_context_q.ooo_count == '0 &&
          (d2_window_large || d2_available < d2_window_q[15:0]);
    end
    if (!d2_deliver_path) begin
      d2_deliver_len = '0;
      d2_fin_ok = 1'b0;
    end
  end

  assign d2_increment = d2_deliver_len + 16'(d2_fin_ok);
  assign d2_count = (d2_caught_up_q ? 3'd0 : 3'(d2_context_q.unacked_segments)) + 3'(d2_full_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d3_valid_q <= 1'b0;
    end else if (advance) begin
      d3_valid_q <= d2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      d3_item_q <= d2_item_q;
      d3_slot_q <= d2_slot_q;
      d3_context_q <= d2_context_q;
      d3_peer_ts_recent_q <= d2_peer_ts_recent_q;
      d3_snd_wscale_q <= d2_snd_wscale_q;
      d3_ts_enabled_q <= d2_ts_enabled_q;
      d3_sack_enabled_q <= d2_sack_enabled_q;
      d3_class_q <= d2_class;
      d3_out_of_order_q <= !d2_in_order_q && d2_has_text && !d2_item_q.report;
      d3_deliver_path_q <= d2_deliver_path;
      d3_deliver_len_q <= d2_deliver_len;
      d3_skip_q <= d2_offset_negative_q ? fs_addr_t'(d2_skip_q) : '0;
      d3_fin_ok_q <= d2_fin_ok;
      d3_increment_q <= d2_increment;
      d3_count_q <= d2_count;
      d3_gain_q <= d2_pending_gain_q + seq_t'(d2_increment);
      d3_window_after_q <= d2_window_q - seq_t'(d2_increment);
      d3_threshold_q <= ((d2_area_q >> 1) < seq_t'(d2_mss_q)) ? (d2_area_q >> 1) : seq_t'(d2_mss_q);
      d3_increment_area_q <= d2_item_q.command ? d2_area_q : d2_area_q + seq_t'(d2_increment);
      d3_irs_next_q <= d2_irs_next_q;
      d3_deadline_q <= d2_deadline_q;
      d3_ts_update_q <= d2_ts_update_q;
      d3_delack_running_q <= d2_delack_running_q;
      d3_offset_zero_q <= d2_offset_zero_q;
      d3_hold_q <= d2_hold_q;
    end
  end

  // Read the slot of the item that holds the commit stage next cycle. The read
  // repeats while that stage waits, because the RAM does not hold its output.
  assign slot_read = advance ? d2_valid_q : d3_valid_q;
  assign slot_read_address = advance ? d2_slot_q : d3_slot_q;

  cw_sram_1r1w #(
      .Depth(SlotCount),
      .Width(RxCtxFieldBits),
      .Macro(1'b1),
      .Hold (1'b0)
  ) u_slots (
      .clk          (clk),
      .write_enable (advance && in_valid),
      .write_address(join_slot_q),
      .write_data   (in_context[RxCtxFieldBits-1:0]),
      .read_enable  (slot_read),
      .read_address (slot_read_address),
      .read_data    (slot_data)
  );

  // --------------------------------------------------------------------------
  // Commit stage: new context and the messages to send
  // --------------------------------------------------------------------------
  block_update_t d3_blocks;
  // The commit reads the ACK fields' length from the side queue
  // verilator lint_off UNUSEDSIGNAL
  segment_view_t d3_segment;
  // verilator lint_on UNUSEDSIGNAL
  rx_ctx_t       d3_old;
  rx_ctx_t       next_context;
  result_t       result;
  logic          accepted;
  logic          established;
  logic          direct_path;
  logic          data_seen;
  logic          stored_in_order;
  logic          stored_ahead;
  logic          store;
  logic          report_applies;
  logic          edge_advance;
  logic          window_update;
  logic          ack_now;
  logic          force_ack;
  logic          conn_down;
  logic          arm_delack;
  logic          cancel_delack;
  logic          stop_command;
  seq_t          edge_base;
  seq_t          stored_rcv_nxt;

  cw_tcprx_blocks u_blocks (
      .clk       (clk),
      .advance   (advance),
      .in_segment(!in_item.command && !in_item.report),
      .in_seq    (in_item.segment.seq),
      .in_len    (in_item.segment.payload_len),
      .in_rcv_nxt(in_context.rcv_nxt),
      .in_rcv_adv(in_context.rcv_adv),
      .in_count  (in_context.ooo_count),
      .in_blocks (in_context.ooo_blocks),
      .out_update(d3_blocks)
  );

  assign d3_segment = d3_item_q.segment;
  // Take the fields that steer the commit from flops and the rest from the slot
  always_comb begin
    d3_old = rx_ctx_t'(slot_data);
    d3_old.state = d3_context_q.state;
    d3_old.rcv_nxt = d3_context_q.rcv_nxt;
    d3_old.ooo_count = d3_context_q.ooo_count;
    d3_old.unacked_segments = d3_context_q.unacked_segments;
    d3_old.delack_armed = d3_context_q.delack_armed;
    d3_old.drain_active = d3_context_q.drain_active;
  end
  assign accepted = d3_class_q == CLASS_ACCEPT;
  assign established = d3_old.state == TCP_ESTABLISHED;

  // In-order bytes go straight to pdurx unless they close a hole, a drain runs or the connection
  // is held
  assign direct_path = d3_deliver_path_q && !d3_blocks.any_touch;
  assign data_seen = accepted && direct_path && d3_deliver_len_q != '0;
  assign stored_in_order = accepted && established && d3_blocks.in_order &&
      d3_blocks.has_bytes && (d3_blocks.any_touch || d3_old.drain_active || d3_hold_q);
  assign stored_ahead = accepted && established && !d3_blocks.in_order &&
      d3_blocks.has_bytes && !d3_blocks.overflow;
  assign store = stored_in_order || stored_ahead;
  assign stored_rcv_nxt = d3_blocks.any_touch ? d3_blocks.merged_right : d3_blocks.end_seq;
  assign report_applies = d3_class_q == CLASS_REPORT && d3_old.drain_active &&
      (d3_old.state == TCP_ESTABLISHED || d3_old.state == TCP_CLOSE_WAIT);

  // Receiver silly window avoidance, RFC 9293 section 3.8.6.2.2
  assign edge_advance = ((accepted && direct_path) || report_applies) &&
      d3_gain_q >= d3_threshold_q;
  assign window_update = edge_advance && d3_window_after_q < d3_threshold_q;

  // An out-of-order segment and a segment that fills a gap are acknowledged at
  // once, RFC 5681 section 4.2
  assign conn_down = d3_class_q == CLASS_RST_EXACT;
  assign force_ack = d3_class_q == CLASS_PAWS || d3_class_q == CLASS_OUTSIDE ||
      d3_class_q == CLASS_CHALLENGE || d3_class_q == CLASS_ACK_ABOVE ||
      (accepted && d3_out_of_order_q);
  assign ack_now = (accepted && (d3_fin_ok_q || window_update ||
      ((data_seen || stored_in_order) && (d3_count_q >= 3'd2 || d3_old.ooo_count != '0)))) ||
      (report_applies && window_update);
  assign arm_delack = (data_seen || stored_in_order) && !ack_now && !d3_delack_running_q;
  assign stop_command = d3_item_q.command && d3_item_q.op inside {CONN_DROP, CONN_STOP, CONN_CLOSE};
  assign cancel_delack = d3_old.delack_armed && (conn_down || stop_command);
  always_comb begin
    if (d3_item_q.command) begin
      edge_base = d3_irs_next_q;
    end else if (d3_item_q.report) begin
      edge_base = d3_segment.seq;
    end else begin
      edge_base = d3_old.deliver_ptr;
    end
  end

  always_comb begin
    next_context = d3_old;
    next_context.reserved = '0;
    if (d3_item_q.command) begin
      case (d3_item_q.op)
        CONN_OPEN: begin
          next_context = '0;
          next_context.state = TCP_ESTABLISHED;
          next_context.rcv_nxt = d3_irs_next_q;
          next_context.deliver_ptr = d3_irs_next_q;
          next_context.rcv_adv = edge_base + d3_increment_area_q;
          next_context.ts_recent = d3_peer_ts_recent_q;
        end
        CONN_DROP, CONN_STOP: begin
          next_context.state = TCP_DOWN;
          next_context.delack_armed = 1'b0;
          next_context.ooo_count = '0;
          next_context.ooo_blocks = '0;
          next_context.drain_active = 1'b0;
        end
        CONN_CLOSE: begin
          next_context.state = TCP_CLOSED;
          next_context.delack_armed = 1'b0;
          next_context.ooo_count = '0;
          next_context.ooo_blocks = '0;
          next_context.drain_active = 1'b0;
        end
        default: begin
        end
      endcase
    end else if (d3_item_q.report) begin
      if (report_applies) begin
        next_context.deliver_ptr  = d3_segment.seq;
        next_context.drain_active = !d3_offset_zero_q;
        if (edge_advance) next_context.rcv_adv = edge_base + d3_increment_area_q;
        if (window_update) begin
          next_context.unacked_segments = '0;
          next_context.delack_armed = 1'b0;
        end
      end
    end else if (conn_down) begin
      next_context.state = TCP_DOWN;
      next_context.delack_armed = 1'b0;
      next_context.ooo_count = '0;
      next_context.ooo_blocks = '0;
      next_context.drain_active = 1'b0;
    end else if (accepted) begin
      next_context.frames_accepted = d3_old.frames_accepted + 1'b1;
      next_context.last_ack_seq = d3_segment.ack;
      if (d3_ts_update_q) begin
        next_context.ts_recent = d3_segment.ts_val;
      end
      if (store) begin
        next_context.ooo_count  = d3_blocks.count;
        next_context.ooo_blocks = d3_blocks.blocks;
      end
      if (stored_in_order) begin
        next_context.rcv_nxt = stored_rcv_nxt;
        next_context.drain_active = 1'b1;
      end else if (direct_path) begin
        next_context.rcv_nxt = d3_old.rcv_nxt + seq_t'(d3_increment_q);
        next_context.deliver_ptr = d3_old.deliver_ptr + seq_t'(d3_increment_q);
        if (edge_advance) begin
          next_context.rcv_adv = edge_base + d3_increment_area_q;
        end
      end
      if (d3_fin_ok_q && direct_path) begin
        next_context.state = TCP_CLOSE_WAIT;
        next_context.fin_received = 1'b1;
      end
      if (ack_now) begin
        next_context.unacked_segments = '0;
        next_context.delack_armed = 1'b0;
      end else if (data_seen || stored_in_order) begin
        next_context.unacked_segments = (d3_count_q > 3'd3) ? 2'd3 : d3_count_q[1:0];
        if (arm_delack) begin
          next_context.delack_armed = 1'b1;
          next_context.delack_deadline = d3_deadline_q;
        end
      end
    end
  end

  always_comb begin
    result = '0;
    result.conn = d3_segment.conn;
    result.rx_context = next_context;
    result.write_context = 1'b1;
    result.command = d3_item_q.command;
    result.report = d3_item_q.report;
    result.frame_id = d3_segment.frame_id;

    // ACK fields of every accepted segment
    result.send_ack_fields = accepted;
    result.ack.conn = d3_segment.conn;
    result.ack.seq = d3_segment.seq;
    result.ack.ack = d3_segment.ack;
    result.ack.window_scaled = 32'(in_side.window) << d3_snd_wscale_q;
    result.ack.flags = d3_segment.flags;
    result.ack.ts_present = d3_segment.ts_present && d3_ts_enabled_q;
    result.ack.ts_ecr = in_side.ts_ecr;
    if (d3_sack_enabled_q) begin
      result.ack.sack_count = in_side.sack_count;
      result.ack.sack = in_side.sack;
    end
    // Give the length as sent, so tcptx never counts a cut data segment as a duplicate ACK
    result.ack.payload_len = in_side.sent_len;

    // Event bits for tcptx
    result.rx_event.conn = d3_segment.conn;
    result.rx_event.ack_now = ack_now;
    result.rx_event.force_ack = force_ack;
    result.rx_event.window_update = window_update;
    result.rx_event.fin_received = accepted && d3_fin_ok_q && direct_path;
    result.rx_event.conn_down = conn_down;
    result.send_event = ack_now || force_ack || window_update || conn_down;

    // Drop counters
    result.send_drop = 1'b1;
    case (d3_class_q)
      CLASS_CLOSED, CLASS_OUTSIDE, CLASS_RST_OUTSIDE, CLASS_ACK_ABOVE:
      result.drop = DROP_OUT_OF_WINDOW;
      CLASS_TS_MISSING, CLASS_PAWS: result.drop = DROP_PAWS;
      CLASS_NO_ACK: result.drop = DROP_BAD_HEADER;
      CLASS_ACCEPT: begin
        result.drop = DROP_OOO_LIMIT;
        result.send_drop = established && d3_blocks.overflow;
      end
      default: begin
        result.drop = DROP_OUT_OF_WINDOW;
        result.send_drop = 1'b0;
      end
    endcase

    // Delayed-ACK timer
    result.timer.conn = d3_segment.conn;
    result.timer.kind = TIMER_DELACK;
    result.timer.arm = arm_delack;
    result.timer.delay_us = arm_delack ? delack_us : '0;
    result.send_timer = arm_delack || cancel_delack;

    // Events for firmware
    result.send_conn_event = conn_down || (accepted && d3_fin_ok_q && direct_path);
    result.conn_event = conn_down ? EVT_PEER_RST : EVT_PEER_FIN;

    // Frame store reads: in-order payload to pdurx, or the new bytes to DRAM
    result.job.conn = d3_segment.conn;
    result.job.frame = d3_segment.frame_id;
    if (data_seen) begin
      result.send_job = 1'b1;
      result.job.ranges[0].valid = 1'b1;
      result.job.ranges[0].seq = d3_old.rcv_nxt;
      result.job.ranges[0].addr = d3_segment.payload_addr + d3_skip_q;
      result.job.ranges[0].len = frame_len_t'(d3_deliver_len_q);
    end else if (store) begin
      result.send_job  = d3_blocks.gap_valid != '0;
      result.job.write = 1'b1;
      for (int unsigned gap = 0; gap < RangeCount; gap++) begin
        result.job.ranges[gap].valid = d3_blocks.gap_valid[gap];
        result.job.ranges[gap].seq = d3_blocks.gap_start[gap];
        result.job.ranges[gap].addr = d3_segment.payload_addr +
            fs_addr_t'(d3_blocks.gap_start[gap] - d3_segment.seq);
        result.job.ranges[gap].len = frame_len_t'(d3_blocks.gap_stop[gap] -
            d3_blocks.gap_start[gap]);
      end
    end
    result.release_frame = !d3_item_q.command && !d3_item_q.report && !result.send_job &&
        d3_segment.in_store;

    // Stream bytes that now wait in DRAM for the drain
    result.send_extent = stored_in_order;
    result.extent = '{conn: d3_segment.conn, start: d3_old.rcv_nxt, stop: stored_rcv_nxt};

    // Stopping a connection waits for its reassembly writes and drain. An open waits only when the
    // connection is still open, because every way to another state waited for them already and a
    // connection in another state starts neither a write nor an extent.
    result.needs_quiet = conn_down || stop_command || (d3_item_q.command &&
        d3_item_q.op == CONN_OPEN && d3_old.state inside {TCP_ESTABLISHED, TCP_CLOSE_WAIT});
  end

  // Commit from this stage, so the result is not registered again
  assign out_valid = d3_valid_q;
  assign out_result = result;

  assign stage_valid = {d3_valid_q, d2_valid_q, d1_valid_q};
  assign stage_conn = {d3_item_q.segment.conn, d2_item_q.segment.conn, d1_item_q.segment.conn};

endmodule
