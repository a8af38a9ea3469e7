// Send context pipeline retransmission testbench

module tb_tcptx_retransmit;
  import cw_pkg::*;
  import cw_tcptx_pkg::*;

  localparam int unsigned ContextLatency = 2;
  localparam longint unsigned LoadLatency = 30;
  localparam int unsigned Window = 65535;
  localparam int unsigned SlotData = 1800;
  localparam int unsigned SlotLimit = 1024;
  localparam conn_t Conn = conn_t'(5);
  // In the tail runs the last slots lose nothing but the tail pattern, so the window has grown
  // again when the tail episode starts
  localparam int unsigned TailQuiet = 100;
  localparam int unsigned TailFirst = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  cw_cfg_t           cfg;
  time_us_t          now_us;
  logic              op_valid;
  logic              op_ready;
  op_t               op;
  logic              cache_read;
  conn_t             cache_conn;
  slot_entry_t       cache_entry           [2];
  logic        [1:0] cache_valid;
  logic              cache_invalidate;
  conn_t             cache_invalidate_conn;
  logic              desc_push;
  seg_desc_t         desc;
  logic              load_push;
  slot_load_t        load;
  logic              timer_push;
  logic              timer_full;
  timer_cmd_t        timer;
  logic              event_push;
  conn_event_t       conn_event;
  logic              acked_push;
  tx_acked_t         acked;
  logic              result_valid;
  conn_t             result_conn;
  logic              result_more;
  logic        [1:0] result_pinned;
  logic              result_load;
  logic              result_ack_clear;
  logic              result_halt;
  logic              retire_valid;
  conn_t             retire_conn;
  logic              service_allowed;
  logic              busy;
  logic              staging_idle;

  cw_ctx_if #(
      .T(tcp_tx_ctx_t)
  ) tcp_tx (
      .clk  (clk),
      .rst_n(rst_n)
  );

  cw_ctx_if #(
      .T(conn_cfg_t)
  ) conn_cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  cw_tcptx_ctxpipe dut (
      .clk                  (clk),
      .free_clk             (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .now_us               (now_us),
      .op_valid             (op_valid),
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
      .desc                 (desc),
      .desc_pop             (desc_push),
      .load_push            (load_push),
      .load                 (load),
      .load_pop             (load_push),
      .timer_push           (timer_push),
      .timer                (timer),
      .timer_full           (timer_full),
      .event_push           (event_push),
      .conn_event           (conn_event),
      .event_waiting        ('0),
      .acked_push           (acked_push),
      .acked                (acked),
      .acked_full           (1'b0),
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
      .busy                 (busy)
  );

  // Run settings
  int unsigned seed = 1;
  int unsigned slots = 120;
  int unsigned mss = 1000;
  int unsigned sack = 0;
  int unsigned loss_period = 13;
  int unsigned pair_percent = 30;
  longint unsigned delay = 60;
  longint unsigned rto_cycles = 20000;
  longint unsigned cycle = 0;
  int unsigned verbose = 0;
  int unsigned lead_percent = 0;
  int unsigned tail_loss = 0;
  int unsigned digest = 0;
  int unsigned slot_wire = BhsBytes + SlotData;
  longint unsigned zero_at = 0;
  longint unsigned zero_cycles = 0;
  int unsigned probes = 0;
  int unsigned stall_percent = 0;

  // Context stores, answering in request order
  tcp_tx_ctx_t tx_mem[ConnCount];
  conn_cfg_t cfg_mem[ConnCount];
  tcp_tx_ctx_t tx_rsp_q[ContextLatency];
  logic [ContextLatency-1:0] tx_rsp_valid_q;
  conn_cfg_t cfg_rsp_q[ContextLatency];
  logic [ContextLatency-1:0] cfg_rsp_valid_q;

  assign tcp_tx.req_ready = 1'b1;
  assign tcp_tx.rsp_valid = tx_rsp_valid_q[ContextLatency-1];
  assign tcp_tx.rsp_data = tx_rsp_q[ContextLatency-1];
  assign conn_cfg.req_ready = 1'b1;
  assign conn_cfg.rsp_valid = cfg_rsp_valid_q[ContextLatency-1];
  assign conn_cfg.rsp_data = cfg_rsp_q[ContextLatency-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_rsp_valid_q  <= '0;
      cfg_rsp_valid_q <= '0;
    end else begin
      tx_rsp_valid_q <= {tx_rsp_valid_q[ContextLatency-2:0], tcp_tx.req_valid && !tcp_tx.req_write};
      cfg_rsp_valid_q <= {cfg_rsp_valid_q[ContextLatency-2:0], conn_cfg.req_valid};
    end
    for (int unsigned i = ContextLatency - 1; i > 0; i--) begin
      tx_rsp_q[i]  <= tx_rsp_q[i-1];
      cfg_rsp_q[i] <= cfg_rsp_q[i-1];
    end
    tx_rsp_q[0]  <= tx_mem[tcp_tx.req_index];
    cfg_rsp_q[0] <= cfg_mem[conn_cfg.req_index];
    if (tcp_tx.req_valid && tcp_tx.req_write) begin
      tx_mem[tcp_tx.req_index] <= tcp_tx.req_data;
    end
  end

  // Slot cache of the connection under test, filled only by slot loads
  slot_entry_t cache_mem[2];
  logic [1:0] cache_ok;
  longint unsigned load_due = 0;
  logic [15:0] load_slot;
  bit load_busy = 0;
  bit load_done = 0;

  // The data digest of a slot is in the ring once the first transmission has passed its end
  bit digest_written[SlotLimit];
  int unsigned digest_reloads = 0;
  int unsigned digest_retransmits = 0;

  function automatic logic [31:0] slot_digest(logic [15:0] slot);
    return 32'hD1600000 | 32'(slot);
  endfunction

  function automatic tx_slot_t slot_contents(logic [15:0] slot);
    tx_slot_t contents;
    contents = '0;
    contents.data_len = pdu_len_t'(SlotData);
    contents.data_addr = addr_t'(slot) << 12;
    contents.data_digest_on = digest != 0;
    if (digest != 0 && digest_written[slot[9:0]]) begin
      contents.data_digest_valid = 1'b1;
      contents.data_digest = slot_digest(slot);
    end
    return contents;
  endfunction

  // Slot i starts i whole slots into the stream
  function automatic seq_t slot_start(logic [15:0] slot);
    return iss + 1 + seq_t'(slot) * seq_t'(slot_wire);
  endfunction

  always_ff @(posedge clk) begin
    load_done <= 1'b0;
    if (cache_read) begin
      cache_entry[0] <= cache_mem[0];
      cache_entry[1] <= cache_mem[1];
      cache_valid <= cache_conn == Conn && !(cache_invalidate && cache_invalidate_conn == Conn) ?
          cache_ok : 2'b00;
    end
    if (cache_invalidate && cache_invalidate_conn == Conn) begin
      cache_ok <= '0;
    end
    if (load_push) begin
      if (cache_ok[load.slot[0]] && cache_mem[load.slot[0]].slot == load.slot &&
          !cache_mem[load.slot[0]].contents.data_digest_valid && digest_written[load.slot[9:0]]) begin
        digest_reloads++;
      end
      if (load_busy) begin
        $fatal(1, "tb_tcptx_retransmit: second slot load while one is outstanding");
      end
      // the load names where its slot starts, or for the slot before snd_nxt where it ends
      if (load.seq != slot_start(load.slot) + (load.seq_is_end ? seq_t'(slot_wire) : '0)) begin
        $fatal(1, "tb_tcptx_retransmit: load of slot %0d names sequence %0d, end %0d", load.slot,
               load.seq - iss - 1, load.seq_is_end);
      end
      load_busy <= 1'b1;
      load_slot <= load.slot;
      load_due  <= cycle + LoadLatency;
    end else if (load_busy && cycle >= load_due) begin
      cache_mem[load_slot[0]] <= '{slot: load_slot, start: slot_start(load_slot),
                                   contents: slot_contents(load_slot)};
      cache_ok[load_slot[0]] <= 1'b1;
      load_busy <= 1'b0;
      load_done <= 1'b1;
    end
    if (!rst_n) begin
      cache_ok  <= '0;
      load_busy <= 1'b0;
    end
  end

  // Peer: in-order edge, out-of-order ranges, ACKs back after the path delay
  typedef struct {
    longint unsigned due;
    seq_t seq;
    int unsigned len;
    bit first_tx;
  } flight_t;

  typedef struct {
    longint unsigned due;
    ack_fields_t fields;
  } ack_t;

  seq_t iss;
  seq_t stream_end;
  seq_t rcv_nxt;
  seq_t ooo_left[$];
  seq_t ooo_right[$];
  seq_t recent_left[$];
  flight_t to_peer[$];
  ack_t to_sender[$];

  // Sender-side expectations and counters
  seq_t sent_end;
  seq_t recover_ref;
  seq_t last_ack_in;
  int unsigned dup_run = 0;
  bit expect_retx = 0;
  seq_t expect_seq;
  int unsigned new_segments = 0;
  int unsigned dropped = 0;
  int unsigned fast_retransmits = 0;
  int unsigned partial_retransmits = 0;
  int unsigned timeouts = 0;
  int unsigned retransmits = 0;
  ack_fields_t last_ack_fields;
  bit in_recovery_ref = 0;
  seq_t high_rxt_ref;
  seq_t rescue_rxt_ref;
  bit rescue_sent = 0;
  int unsigned sack_entries = 0;
  int unsigned nextseg_retransmits = 0;
  int unsigned rescues = 0;
  int unsigned skipped_after_timeout = 0;
  bit after_timeout = 0;

  // Every range the peer has reported above the ACK, merged
  seq_t reported_left[$];
  seq_t reported_right[$];

  function automatic void fail(string message);
    $display("[%0d] ERROR %s", cycle, message);
    $fatal(1, "tb_tcptx_retransmit: %s", message);
  endfunction

  // Merge a received range above rcv_nxt into the out-of-order list
  function automatic void peer_store(seq_t left, seq_t right);
    seq_t new_left;
    seq_t new_right;
    seq_t keep_left [$];
    seq_t keep_right[$];
    new_left  = left;
    new_right = right;
    foreach (ooo_left[i]) begin
      if (seq_lt(new_right, ooo_left[i]) || seq_lt(ooo_right[i], new_left)) begin
        keep_left.push_back(ooo_left[i]);
        keep_right.push_back(ooo_right[i]);
      end else begin
        if (seq_lt(ooo_left[i], new_left)) new_left = ooo_left[i];
        if (seq_lt(new_right, ooo_right[i])) new_right = ooo_right[i];
      end
    end
    keep_left.push_back(new_left);
    keep_right.push_back(new_right);
    ooo_left  = keep_left;
    ooo_right = keep_right;
    recent_left.push_front(new_left);
  endfunction

  // The peer closes its window for zero_cycles from zero_at
  function automatic logic [31:0] window_now();
    return zero_at != 0 && cycle >= zero_at && cycle < zero_at + zero_cycles ? '0 : Window;
  endfunction

  function automatic void peer_receive(seq_t seq, int unsigned len);
    seq_t right;
    ack_t reply;
    bit   moved;
    right = seq + seq_t'(len);
    if (seq_lt(rcv_nxt, right)) begin
      peer_store(seq_lt(seq, rcv_nxt) ? rcv_nxt : seq, right);
    end

    // pull the in-order edge through the stored ranges
    moved = 1'b1;
    while (moved) begin
      moved = 1'b0;
      foreach (ooo_left[i]) begin
        if (seq_le(ooo_left[i], rcv_nxt)) begin
          if (seq_lt(rcv_nxt, ooo_right[i])) rcv_nxt = ooo_right[i];
          ooo_left.delete(i);
          ooo_right.delete(i);
          moved = 1'b1;
          break;
        end
      end
    end

    // ACK every segment, SACK blocks most recent first (RFC 2018, section 4)
    reply.due = cycle + delay;
    reply.fields = '0;
    reply.fields.conn = Conn;
    reply.fields.seq = 32'd7000;
    reply.fields.ack = rcv_nxt;
    reply.fields.window_scaled = window_now();
    reply.fields.flags.ack = 1'b1;
    if (sack != 0) begin
      int unsigned count;
      count = 0;
      foreach (recent_left[r]) begin
        foreach (ooo_left[i]) begin
          if (ooo_left[i] == recent_left[r] && count < SackBlocks) begin
            bit seen;
            seen = 1'b0;
            for (int unsigned k = 0; k < count; k++) begin
              if (reply.fields.sack[k].left == ooo_left[i]) seen = 1'b1;
            end
            if (!seen) begin
              reply.fields.sack[count].left  = ooo_left[i];
              reply.fields.sack[count].right = ooo_right[i];
              count++;
            end
          end
        end
      end
      reply.fields.sack_count = 3'(count);
    end
    to_sender.push_back(reply);
  endfunction

  // Add the blocks of an ACK to the reported ranges and drop what the ACK covers
  function automatic void report_blocks(ack_fields_t fields);
    for (int unsigned b = 0; b < fields.sack_count; b++) begin
      seq_t left;
      seq_t right;
      seq_t keep_left [$];
      seq_t keep_right[$];
      left  = fields.sack[b].left;
      right = fields.sack[b].right;
      foreach (reported_left[i]) begin
        if (seq_lt(right, reported_left[i]) || seq_lt(reported_right[i], left)) begin
          keep_left.push_back(reported_left[i]);
          keep_right.push_back(reported_right[i]);
        end else begin
          if (seq_lt(reported_left[i], left)) left = reported_left[i];
          if (seq_lt(right, reported_right[i])) right = reported_right[i];
        end
      end
      keep_left.push_back(left);
      keep_right.push_back(right);
      reported_left  = keep_left;
      reported_right = keep_right;
    end
    for (int i = reported_left.size() - 1; i >= 0; i--) begin
      if (seq_le(reported_left[i], fields.ack)) begin
        reported_left.delete(i);
        reported_right.delete(i);
      end
    end
  endfunction

  // IsLost of RFC 6675, section 4, for the byte at snd_una
  function automatic bit reported_lost();
    logic [31:0] bytes;
    bytes = 0;
    foreach (reported_left[i]) bytes = bytes + (reported_right[i] - reported_left[i]);
    return reported_left.size() >= 3 || bytes > 2 * mss;
  endfunction

  // The lowest four reported ranges fit the sender's scoreboard, so it must never resend them
  function automatic void check_not_sacked(seq_t left, seq_t right);
    foreach (reported_left[i]) begin
      int unsigned rank;
      rank = 0;
      foreach (reported_left[j]) begin
        if (seq_lt(reported_left[j], reported_left[i])) rank++;
      end
      if (rank < SackBlocks && seq_lt(left, reported_right[i]) &&
          seq_lt(reported_left[i], right)) begin
        fail($sformatf(
             "retransmission %0d+%0d resends SACKed bytes %0d to %0d",
             left,
             right - left,
             reported_left[i],
             reported_right[i]
             ));
      end
    end
  endfunction

  // Check that a segment names the slot, offset and slot contents its sequence number lies in
  function automatic void check_slot();
    begin
      int unsigned stream_offset;
      int unsigned slot;
      int unsigned offset;
      int unsigned ring_slot;
      tx_slot_t expected;
      tx_slot_t seen;
      stream_offset = int'(desc.seq - iss - 1);
      slot = stream_offset / slot_wire;
      offset = stream_offset % slot_wire;
      ring_slot = slot % 256;
      if (desc.slot_index != (ring_index_t'(Conn) << 8) + ring_index_t'(ring_slot)) begin
        fail($sformatf("segment at %0d names ring index %0d, expected slot %0d", stream_offset,
                       desc.slot_index, slot));
      end
      if (int'(desc.offset) != offset) begin
        fail($sformatf("segment at %0d has slot offset %0d, expected %0d", stream_offset,
                       desc.offset, offset));
      end
      expected = slot_contents(16'(slot));
      seen = desc.slot;
      expected.data_digest_valid = 1'b0;
      expected.data_digest = '0;
      seen.data_digest_valid = 1'b0;
      seen.data_digest = '0;
      if (seen != expected) begin
        fail($sformatf("segment at %0d of slot %0d carries the contents of data address %0h",
                       stream_offset, slot, desc.slot.data_addr));
      end
      if (desc.slot.data_digest_valid && desc.slot.data_digest != slot_digest(16'(slot))) begin
        fail($sformatf("segment at %0d of slot %0d carries digest %0h", stream_offset, slot,
                       desc.slot.data_digest));
      end

      // a retransmission that reaches the data digest carries the one written back
      if (digest != 0 && offset + int'(desc.len) > slot_wire - DigestBytes) begin
        if (desc.first_tx) begin
          digest_written[slot] = 1'b1;
        end else if (!desc.slot.data_digest_valid) begin
          fail($sformatf("retransmission %0d+%0d reaches the digest of slot %0d without it",
                         stream_offset, desc.len, slot));
        end else begin
          digest_retransmits++;
        end
      end
      if (offset + int'(desc.len) > slot_wire) begin
        fail($sformatf("segment %0d+%0d crosses the end of slot %0d", stream_offset, desc.len,
                       slot));
      end
      if (desc.flags.psh != (offset + int'(desc.len) == slot_wire)) begin
        fail($sformatf("segment %0d+%0d has PSH %0d", stream_offset, desc.len, desc.flags.psh));
      end
    end
  endfunction

  // Check every data segment the pipeline cuts
  function automatic void check_segment();
    begin
      flight_t segment;
      seq_t right;
      right = desc.seq + seq_t'(desc.len);
      if (verbose != 0) begin
        $display("[%0d] segment %0d+%0d first %0d", cycle, desc.seq - iss - 1, desc.len,
                 desc.first_tx);
      end
      if (desc.len == '0) fail("empty data segment");
      check_slot();
      if (seq_lt(last_ack_fields.ack + last_ack_fields.window_scaled, right)) begin
        fail($sformatf(
             "segment %0d+%0d beyond the window edge %0d",
             desc.seq,
             desc.len,
             last_ack_fields.ack + last_ack_fields.window_scaled
             ));
      end
      if (desc.first_tx) begin
        if (desc.seq != sent_end) begin
          fail($sformatf("new data at %0d, expected %0d", desc.seq, sent_end));
        end
        if (expect_retx) begin
          fail($sformatf("new data at %0d before the retransmission of %0d", desc.seq, expect_seq));
        end
        sent_end = right;
        new_segments++;
      end else begin
        retransmits++;
        if (seq_lt(sent_end, right)) begin
          fail($sformatf("retransmission %0d+%0d above the highest byte sent", desc.seq, desc.len));
        end

        // NextSeg resends no byte twice in one episode and skips the SACKed ranges
        if (sack != 0) begin
          check_not_sacked(desc.seq, right);
          if (in_recovery_ref) begin
            bit above_all;
            if (seq_lt(desc.seq, high_rxt_ref)) begin
              fail($sformatf(
                   "retransmission at %0d below HighRxt %0d", desc.seq, high_rxt_ref));
            end
            // A retransmission above every reported range is the rescue (rule 4). It must end
            // at the highest byte sent, follow an ACK above RescueRxt, come once per episode
            // and leave HighRxt where it was. The retransmission from snd_una moves RescueRxt
            // to its end, at most to RecoveryPoint (RFC 6675, section 5, step 4.3).
            above_all = 1'b1;
            foreach (reported_right[i]) begin
              if (seq_lt(desc.seq, reported_right[i])) above_all = 0;
            end
            if (above_all && !expect_retx) begin
              rescues++;
              if (right != sent_end) begin
                fail($sformatf("rescue %0d+%0d does not end at the highest byte sent %0d",
                               desc.seq, desc.len, sent_end));
              end
              if (!seq_lt(rescue_rxt_ref, last_ack_in)) begin
                fail($sformatf("rescue %0d+%0d before the ACK passed RescueRxt %0d", desc.seq,
                               desc.len, rescue_rxt_ref));
              end
              if (rescue_sent) fail($sformatf("second rescue %0d+%0d in one episode", desc.seq,
                                              desc.len));
              rescue_sent = 1'b1;
              rescue_rxt_ref = recover_ref;
            end else begin
              if (!expect_retx) nextseg_retransmits++;
              if (expect_retx && seq_lt(rescue_rxt_ref, right)) begin
                rescue_rxt_ref = seq_lt(recover_ref, right) ? recover_ref : right;
              end
              high_rxt_ref = right;
            end
          end else if (after_timeout) begin
            // after a timeout the sender walks from snd_una and steps over SACKed ranges
            foreach (reported_left[i]) begin
              if (seq_le(reported_right[i], desc.seq) && seq_lt(last_ack_in, reported_left[i])) begin
                skipped_after_timeout++;
                break;
              end
            end
          end
        end
        if (expect_retx) begin
          if (desc.seq != expect_seq) begin
            fail($sformatf("retransmission at %0d, expected %0d", desc.seq, expect_seq));
          end
          expect_retx = 1'b0;

          // a recovery retransmission stops below the lowest SACKed block
          for (int unsigned b = 0; b < last_ack_fields.sack_count; b++) begin
            if (seq_lt(
                    desc.seq, last_ack_fields.sack[b].right
                ) && seq_lt(
                    last_ack_fields.sack[b].left, right
                )) begin
              fail($sformatf(
                   "retransmission %0d+%0d resends SACKed bytes %0d to %0d",
                   desc.seq,
                   desc.len,
                   last_ack_fields.sack[b].left,
                   last_ack_fields.sack[b].right
                   ));
            end
          end
        end
      end

      // lose first transmissions on a fixed pattern, the second of a pair now and then
      segment.due = cycle + delay;
      segment.seq = desc.seq;
      segment.len = int'(desc.len);
      segment.first_tx = desc.first_tx;
      if (desc.first_tx && tail_loss != 0 &&
          (right == stream_end || desc.seq == stream_end - seq_t'(TailFirst * slot_wire) ||
           desc.seq == stream_end - seq_t'((TailFirst - 1) * slot_wire))) begin
        dropped++;
        if (verbose != 0) $display("[%0d] lost at the tail", cycle);
      end else if (desc.first_tx && tail_loss != 0 &&
                   seq_lt(stream_end - seq_t'(TailQuiet * slot_wire), right)) begin
        to_peer.push_back(segment);
      end else if (desc.first_tx && new_segments % loss_period == 0) begin
        dropped++;
        if (verbose != 0) $display("[%0d] lost", cycle);
      end else if (desc.first_tx && new_segments % loss_period == 1 && new_segments > 1 &&
                   $urandom_range(
              99
          ) < pair_percent) begin
        dropped++;
        if (verbose != 0) $display("[%0d] lost as a pair", cycle);
      end else begin
        to_peer.push_back(segment);
      end
    end
  endfunction

  // Reference recovery state, to know when a retransmission is owed (RFC 5681 and 6582)
  function automatic void expect_on_ack(ack_fields_t fields);
    if (verbose != 0) begin
      $display("[%0d] ack %0d sack %0d", cycle, fields.ack - iss - 1, fields.sack_count);
    end
    if (sack != 0 && seq_le(last_ack_in, fields.ack)) begin
      report_blocks(fields);
    end
    if (seq_lt(last_ack_in, fields.ack)) begin
      dup_run = 0;
      if (seq_le(recover_ref, fields.ack)) after_timeout = 1'b0;
      if (in_recovery_ref) begin
        if (seq_le(recover_ref, fields.ack)) begin
          in_recovery_ref = 1'b0;
        end else if (sack == 0 ||
                     (seq_le(high_rxt_ref, fields.ack) && !seq_lt(fields.ack, rescue_rxt_ref))) begin
          // with SACK only an ACK at or above HighRxt and RescueRxt leaves snd_una to be sent
          // again
          expect_retx = 1'b1;
          expect_seq  = fields.ack;
          high_rxt_ref = fields.ack;
          partial_retransmits++;
        end
      end
      last_ack_in = fields.ack;
    end else if (fields.ack == last_ack_in && fields.ack != sent_end &&
                 fields.window_scaled == last_ack_fields.window_scaled) begin
      dup_run++;
      if (dup_run == 3 && !in_recovery_ref && seq_lt(recover_ref, fields.ack)) begin
        in_recovery_ref = 1'b1;
        recover_ref = sent_end;
        high_rxt_ref = fields.ack;
        rescue_rxt_ref = fields.ack;
        rescue_sent = 1'b0;
        expect_retx = 1'b1;
        expect_seq = fields.ack;
        fast_retransmits++;
      end
    end

    // a scoreboard that shows snd_una lost starts recovery too (RFC 6675, section 5)
    if (sack != 0 && seq_le(last_ack_in, fields.ack) && fields.ack != sent_end &&
        !in_recovery_ref && seq_lt(recover_ref, fields.ack) && reported_lost()) begin
      in_recovery_ref = 1'b1;
      recover_ref = sent_end;
      high_rxt_ref = fields.ack;
      rescue_rxt_ref = fields.ack;
      rescue_sent = 1'b0;
      expect_retx = 1'b1;
      expect_seq = fields.ack;
      fast_retransmits++;
      sack_entries++;
    end
    last_ack_fields = fields;
  endfunction

  // Scheduler of the one connection: ACKs first, then hints, then service
  bit op_busy = 0;
  bit data_ready = 0;
  bit load_pending = 0;
  bit rto_due = 0;
  bit persist_due = 0;
  longint unsigned rto_deadline = 0;
  longint unsigned persist_deadline = 0;
  bit hint_owed = 0;
  op_kind_e next_kind;

  task automatic issue(op_t next);
    next.conn = Conn;
    next.flags.rto_due = rto_due;
    next.flags.persist_due = persist_due;
    next.flags.frames_idle = 1'b1;
    next.flags.load_pending = load_pending;
    op = next;
    op_valid = 1'b1;
    do @(posedge clk); while (!op_ready);
    #1;
    op_valid = 1'b0;
    op_busy = 1'b1;
    rto_due = 1'b0;
    persist_due = 1'b0;
    data_ready = 1'b0;
  endtask

  // Short lead segments now and then, so holes can be shorter than a segment
  always @(posedge clk) begin
    staging_idle <= $urandom_range(99) < lead_percent;
  end

  // Stall the last stage now and then through a full timer queue
  always @(posedge clk) begin
    timer_full <= $urandom_range(99) < stall_percent;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && desc_push && desc.kind == SEG_DATA) begin
      check_segment();
    end

    // a window probe carries snd_una - 1 and no data, and the peer answers it
    if (rst_n && desc_push && desc.kind == SEG_CTRL && !desc.flags.fin && !desc.flags.rst) begin
      flight_t probe;
      if (desc.seq != last_ack_fields.ack - 1) begin
        fail($sformatf("probe at %0d, expected %0d", desc.seq, last_ack_fields.ack - 1));
      end
      if (last_ack_fields.window_scaled != '0) fail("probe sent into an open window");
      probes++;
      probe.due = cycle + delay;
      probe.seq = desc.seq;
      probe.len = 0;
      probe.first_tx = 1'b0;
      to_peer.push_back(probe);
    end

    // the reopened window is announced by a window update
    if (rst_n && zero_at != 0 && cycle == zero_at + zero_cycles) begin
      peer_receive(rcv_nxt, 0);
    end
    if (rst_n) begin
      if (retire_valid && retire_conn == Conn) op_busy <= 1'b0;
      if (result_valid && result_conn == Conn) begin
        if (result_more) data_ready <= 1'b1;
        if (result_load) load_pending <= 1'b1;
      end
      if (load_done) begin
        load_pending <= 1'b0;
        data_ready   <= 1'b1;
      end
      if (timer_push && timer.conn == Conn) begin
        if (timer.kind == TIMER_RTO) rto_deadline <= timer.arm ? cycle + rto_cycles : 0;
        if (timer.kind == TIMER_PERSIST) persist_deadline <= timer.arm ? cycle + rto_cycles : 0;
      end
      if (rto_deadline != 0 && cycle >= rto_deadline) begin
        rto_due <= 1'b1;
        rto_deadline <= 0;
        timeouts++;
        if (verbose != 0) $display("[%0d] timeout", cycle);
        recover_ref = sent_end;
        in_recovery_ref = 1'b0;
        expect_retx = 1'b0;
        after_timeout = 1'b1;
        dup_run = 0;
      end
      if (persist_deadline != 0 && cycle >= persist_deadline) begin
        persist_due <= 1'b1;
        persist_deadline <= 0;
      end
      if (event_push) fail($sformatf("unexpected event %0d", conn_event.kind));
      while (to_peer.size() != 0 && to_peer[0].due <= cycle) begin
        peer_receive(to_peer[0].seq, to_peer[0].len);
        void'(to_peer.pop_front());
      end
    end
  end

  initial begin
    op_t next;
    longint unsigned limit;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("slots=%d", slots));
    void'($value$plusargs("mss=%d", mss));
    void'($value$plusargs("sack=%d", sack));
    void'($value$plusargs("loss_period=%d", loss_period));
    void'($value$plusargs("pair_percent=%d", pair_percent));
    void'($value$plusargs("delay=%d", delay));
    void'($value$plusargs("verbose=%d", verbose));
    void'($value$plusargs("lead_percent=%d", lead_percent));
    void'($value$plusargs("tail_loss=%d", tail_loss));
    void'($value$plusargs("digest=%d", digest));
    if (digest != 0) slot_wire = BhsBytes + SlotData + DigestBytes;
    if (slots > SlotLimit) slots = SlotLimit;
    void'($value$plusargs("zero_at=%d", zero_at));
    void'($value$plusargs("zero_cycles=%d", zero_cycles));
    void'($value$plusargs("stall_percent=%d", stall_percent));
    void'($urandom(seed));
    $display("tb_tcptx_retransmit: seed %0d, %0d slots, MSS %0d, SACK %0d, loss every %0d", seed,
             slots, mss, sack, loss_period);

    cfg = '0;
    cfg.tx_lead_bytes = 16'd64;
    cfg.rto_min_us = 32'd200000;
    cfg.rto_max_us = 32'd60000000;
    cfg.rto_initial_us = 32'd1000000;
    cfg.persist_min_us = 32'd200000;
    cfg.persist_max_us = 32'd60000000;
    cfg.retx_limit = 8'd12;
    cfg.tx_ring_base = addr_t'(64'h1_0000_0000);
    now_us = '0;
    op_valid = 1'b0;
    op = '0;
    for (int unsigned c = 0; c < ConnCount; c++) begin
      tx_mem[c] = '0;
      tx_mem[c].state = TCP_CLOSED;
      cfg_mem[c] = '0;
    end
    iss = seq_t'($urandom());
    cfg_mem[Conn].valid = 1'b1;
    cfg_mem[Conn].iss = iss;
    cfg_mem[Conn].irs = 32'd6999;
    cfg_mem[Conn].mss = 16'(mss);
    cfg_mem[Conn].peer_window = 16'(Window);
    cfg_mem[Conn].tx_ring_shift = 8'd8;
    cfg_mem[Conn].sack_enabled = sack != 0;
    sent_end = iss + 1;
    rcv_nxt = iss + 1;
    last_ack_in = iss + 1;
    recover_ref = iss;
    last_ack_fields = '0;
    last_ack_fields.ack = iss + 1;
    last_ack_fields.window_scaled = Window;
    stream_end = iss + 1 + seq_t'(slots * slot_wire);

    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1;

    // Open, post the whole stream, then run until the peer holds every byte
    next = '0;
    next.kind = OP_OPEN;
    issue(next);
    next = '0;
    next.kind = OP_HINT;
    next.stream_end = stream_end;
    while (op_busy) @(posedge clk);
    #1;
    issue(next);

    limit = 40_000_000;
    while (rcv_nxt != stream_end && cycle < limit) begin
      @(posedge clk);
      #1;
      now_us = time_us_t'(cycle / 400);
      if (op_busy) continue;
      if (to_sender.size() != 0 && to_sender[0].due <= cycle) begin
        ack_t reply;
        reply = to_sender.pop_front();
        expect_on_ack(reply.fields);
        next = '0;
        next.kind = OP_ACK;
        next.ack = reply.fields;
        next.first_pure = 1'b1;
        issue(next);
      end else if (data_ready || rto_due || persist_due) begin
        next = '0;
        next.kind = OP_SERVICE;
        issue(next);
      end
    end
    if (rcv_nxt != stream_end) begin
      fail($sformatf(
           "stream incomplete: peer at %0d of %0d", rcv_nxt - iss - 1, stream_end - iss - 1));
    end

    $display(
        "tb_tcptx_retransmit: %0d new segments, %0d lost, %0d retransmissions (%0d fast, %0d of them from the scoreboard, %0d after partial ACKs, %0d by NextSeg, %0d rescues, %0d after a timeout past a SACKed range), %0d timeouts, %0d probes, %0d cycles",
        new_segments, dropped, retransmits, fast_retransmits, sack_entries, partial_retransmits,
        nextseg_retransmits, rescues, skipped_after_timeout, timeouts, probes, cycle);
    if (digest != 0) begin
      $display(
          "tb_tcptx_retransmit: %0d retransmissions with the data digest, %0d loads of a cached slot without it",
          digest_retransmits, digest_reloads);
    end
    // With SACK the second loss of a pair is resent by NextSeg before the partial ACK comes
    if (fast_retransmits < 3 || (pair_percent != 0 && sack == 0 && partial_retransmits == 0) ||
        (pair_percent != 0 && sack != 0 && nextseg_retransmits == 0) ||
        (zero_cycles != 0 && probes == 0) || (tail_loss != 0 && rescues == 0) ||
        (digest != 0 && digest_retransmits == 0)) begin
      fail("too few recoveries exercised");
    end
    $display("TEST PASSED");
    $finish;
  end

  // Stop a run that hangs
  int unsigned watchdog_cycles = 20_000_000;
  initial begin
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", watchdog_cycles);
  end

endmodule
