// Initiator TCP

typedef enum int {
  TCP_CLOSED,
  TCP_SYN_SENT,
  TCP_ESTABLISHED,
  TCP_FIN_WAIT_1,
  TCP_FIN_WAIT_2,
  TCP_CLOSING,
  TCP_TIME_WAIT,
  TCP_CLOSE_WAIT,
  TCP_LAST_ACK
} cw_tb_tcp_state_e;

// Settings of one connection, times in clock cycles
class cw_tb_tcp_config;
  int unsigned mtu = 1500;
  int unsigned mss = 8960;
  bit window_scale = 1;
  int unsigned wscale = 7;
  bit sack = 1;
  bit timestamps = 1;
  int unsigned receive_buffer = 256 * 1024;
  int unsigned delack_cycles = 4000;
  int unsigned delack_segments = 2;
  int unsigned rto_initial = 200000;
  int unsigned rto_min = 20000;
  int unsigned rto_max = 2000000;
  int unsigned max_retries = 15;
  int unsigned persist_min = 20000;
  int unsigned persist_max = 400000;
  int unsigned initial_window = 10;
  int unsigned ts_shift = 8;
  int unsigned dupthresh = 3;

  // Fail the test on peer behaviour that no impairment explains
  bit strict = 1;
  bit allow_reset = 0;
endclass

// Out-of-order receive block
class cw_tb_tcp_block;
  bit [31:0] start;
  bytes_t data;
  longint unsigned stamp;
endclass

class cw_tb_tcp_conn;
  string name;
  cw_tb_tcp_config cfg;
  cw_tb_frame_sink tx;
  longint unsigned now;

  // addressing
  bit [47:0] local_mac;
  bit [47:0] remote_mac;
  bit has_vlan;
  bit [15:0] vlan_tci;
  bit ipv6;
  bit [127:0] local_ip;
  bit [127:0] remote_ip;
  bit [15:0] local_port;
  bit [15:0] remote_port;

  cw_tb_tcp_state_e state = TCP_CLOSED;

  // negotiated
  int unsigned peer_mss = 536;
  bit ws_enabled;
  int unsigned snd_shift;
  int unsigned rcv_shift;
  bit sack_enabled;
  bit ts_enabled;

  // send side
  bit [31:0] iss;
  bit [31:0] snd_una;
  bit [31:0] snd_nxt;
  bit [31:0] snd_max;
  bit [31:0] snd_wl1;
  bit [31:0] snd_wl2;
  int unsigned snd_wnd;
  int unsigned max_snd_wnd;
  bytes_t snd_buf;
  bit fin_queued;
  bit fin_sent;
  bit fin_acked;
  bit [31:0] fin_seq;

  // congestion control and loss recovery
  int unsigned cwnd;
  int unsigned ssthresh = 32'h7fff_ffff;
  int unsigned ca_bytes;
  int unsigned dupacks;
  bit in_recovery;
  bit [31:0] recover;
  bit [31:0] high_rxt;
  bit rexmit_una;
  bit [31:0] sacked_left[$];
  bit [31:0] sacked_right[$];

  // sequence numbers at which every segment must end, set by tests to split PDUs
  bit [31:0] cuts[$];

  // retransmission timer
  longint unsigned srtt;
  longint unsigned rttvar;
  longint unsigned rto;
  bit rtt_valid;
  bit rtt_timing;
  bit [31:0] rtt_seq;
  longint unsigned rtt_sent_at;
  longint unsigned rto_deadline;
  int unsigned retries;
  longint unsigned persist_deadline;
  int unsigned persist_backoff;
  bit sws_override;
  bit sws_blocked;

  // receive side
  bit [31:0] irs;
  bit [31:0] rcv_nxt;
  bit [31:0] rcv_adv;
  bytes_t rcvq;
  cw_tb_tcp_block ooo[$];
  int unsigned ooo_bytes;
  longint unsigned ooo_stamp;
  bit [31:0] last_ack_sent;
  bit ack_now;
  int unsigned unacked_segments;
  longint unsigned delack_deadline;
  bit [31:0] ts_recent;
  longint unsigned ts_offset;
  bit peer_fin_seen;
  bit [31:0] peer_fin_seq;
  bit fin_received;
  bit reset_received;
  longint unsigned time_wait_deadline;

  // statistics
  int unsigned segments_sent;
  int unsigned segments_received;
  int unsigned retransmitted_segments;
  int unsigned fast_retransmits;
  int unsigned timeouts;
  int unsigned dupacks_received;
  int unsigned window_probes;
  int unsigned paws_drops;
  int unsigned out_of_window;
  int unsigned challenge_acks;
  int unsigned segments_after_close;
  longint unsigned bytes_sent;
  longint unsigned bytes_received;

  function new(string label, cw_tb_tcp_config settings);
    this.name = label;
    this.cfg  = settings;
  endfunction

  local function void fail(string text);
    cw_tb_report::fail(name, text);
  endfunction

  local function void info(string text, int unsigned level = 2);
    cw_tb_report::info(name, text, level);
  endfunction

  // Peer behaviour check, enforced in strict mode only
  local function void violation(string text);
    if (cfg.strict) fail({"peer violation: ", text});
    else info({"peer violation: ", text}, 1);
  endfunction

  //--------------------------------------------------------------------------------------------
  // Application side

  function bit established();
    return state == TCP_ESTABLISHED || state == TCP_CLOSE_WAIT;
  endfunction

  function void send(const ref bytes_t data);
    if (fin_queued) fail("send after close");
    foreach (data[i]) snd_buf.push_back(data[i]);
  endfunction

  // Sequence number that follows the last byte queued
  function bit [31:0] send_end();
    return snd_una + snd_buf.size();
  endfunction

  // Bytes written but not yet acknowledged
  function int unsigned unacknowledged();
    return snd_buf.size();
  endfunction

  function int unsigned readable();
    return rcvq.size();
  endfunction

  function void read(ref bytes_t data, input int unsigned count);
    for (int unsigned i = 0; i < count && rcvq.size() > 0; i++) data.push_back(rcvq.pop_front());

    // Announce a window that opened by a useful step
    if (established() && (window_gain() >= window_step() || rcv_adv == rcv_nxt && window_gain() > 0))
      ack_now = 1;
  endfunction

  function void close();
    fin_queued = 1;
  endfunction

  // Send a RST at snd_nxt and forget the connection (ABORT, RFC 9293 section 3.10.5)
  function void abort();
    send_reset(snd_nxt);
    state = TCP_CLOSED;
    rto_deadline = 0;
    persist_deadline = 0;
    delack_deadline = 0;
    time_wait_deadline = 0;
  endfunction

  function void open(bit [31:0] initial_seq);
    iss = initial_seq;
    snd_una = iss;
    snd_nxt = iss;
    snd_max = iss;
    recover = iss;
    high_rxt = iss;
    rto = cfg.rto_initial;
    ts_offset = longint'(initial_seq) << 3;
    state = TCP_SYN_SENT;
    send_syn();
  endfunction

  //--------------------------------------------------------------------------------------------
  // Segment output

  function bit [31:0] ts_now();
    return 32'((now >> cfg.ts_shift) + ts_offset);
  endfunction

  local function int unsigned receive_window_space();
    longint space = longint'(cfg.receive_buffer) - rcvq.size() - ooo_bytes;
    return space < 0 ? 0 : int'(space);
  endfunction

  local function int unsigned window_step();
    int unsigned half = cfg.receive_buffer / 2;
    return half < own_mss() ? half : own_mss();
  endfunction

  // How far the right edge could move beyond the one advertised
  local function int unsigned window_gain();
    bit [31:0] candidate = rcv_nxt + receive_window_space();
    return cw_tb_util::seq_lt(rcv_adv, candidate) ? candidate - rcv_adv : 0;
  endfunction

  // Window field, moving the right edge in steps to avoid silly windows
  local function bit [15:0] window_field(bit syn);
    int unsigned field;
    if (syn) begin
      field   = receive_window_space() > 65535 ? 65535 : receive_window_space();
      rcv_adv = rcv_nxt + field;
      return 16'(field);
    end
    if (window_gain() >= window_step() || rcv_adv == rcv_nxt && window_gain() > 0)
      rcv_adv = rcv_nxt + receive_window_space();
    field = ((rcv_adv - rcv_nxt) + (1 << rcv_shift) - 1) >> rcv_shift;
    if (field > 65535) field = 65535;
    rcv_adv = cw_tb_util::seq_max(rcv_adv, rcv_nxt + (field << rcv_shift));
    return 16'(field);
  endfunction

  local function cw_tb_segment new_segment(bit [31:0] seq, bit [7:0] flags);
    cw_tb_segment segment = new();
    segment.dst_mac = remote_mac;
    segment.src_mac = local_mac;
    segment.has_vlan = has_vlan;
    segment.vlan_tci = vlan_tci;
    segment.ipv6 = ipv6;
    segment.src_ip = local_ip;
    segment.dst_ip = remote_ip;
    segment.src_port = local_port;
    segment.dst_port = remote_port;
    segment.seq = seq;
    segment.flags = flags;
    return segment;
  endfunction

  local function void transmit(cw_tb_segment segment);
    cw_tb_frame frame = new();
    frame.data = segment.build();
    segments_sent++;
    bytes_sent += segment.payload.size();
    info({"send ", segment.summary()}, 3);
    tx.put(frame);
  endfunction

  local function void send_syn();
    cw_tb_segment segment = new_segment(iss, TCP_SYN);
    segment.window = window_field(1);
    segment.has_mss = 1;
    segment.mss = 16'(own_mss());
    segment.sack_permitted = cfg.sack;
    segment.has_timestamp = cfg.timestamps;
    segment.ts_val = ts_now();
    segment.has_wscale = cfg.window_scale;
    segment.wscale = 8'(cfg.wscale);
    if (snd_max == iss) snd_max = iss + 1;
    snd_nxt = iss + 1;
    if (rto_deadline == 0) rto_deadline = now + rto;
    transmit(segment);
  endfunction

  // Fill ACK, window, timestamp and SACK fields of a synchronized segment
  local function void finish_segment(cw_tb_segment segment);
    segment.flags |= TCP_ACK;
    segment.ack = rcv_nxt;
    segment.window = window_field(0);
    if (ts_enabled) begin
      segment.has_timestamp = 1;
      segment.ts_val = ts_now();
      segment.ts_ecr = ts_recent;
    end
    if (sack_enabled && ooo.size() > 0) begin
      cw_tb_tcp_block order[$] = ooo;
      order.rsort(block) with (block.stamp);
      segment.sack_count = 0;
      foreach (order[i]) begin
        if (segment.sack_count == (ts_enabled ? 3 : 4)) break;
        segment.sack_left[segment.sack_count]  = order[i].start;
        segment.sack_right[segment.sack_count] = order[i].start + order[i].data.size();
        segment.sack_count++;
      end
    end
    last_ack_sent = rcv_nxt;
    ack_now = 0;
    unacked_segments = 0;
    delack_deadline = 0;
  endfunction

  local function int unsigned option_length();
    int unsigned length = ts_enabled ? 12 : 0;
    int unsigned blocks = ooo.size();
    if (sack_enabled && blocks > 0) begin
      if (blocks > (ts_enabled ? 3 : 4)) blocks = ts_enabled ? 3 : 4;
      length += 4 + 8 * blocks;
    end
    return length;
  endfunction

  // Largest payload without options that fits the MTU and the configured MSS
  function int unsigned own_mss();
    int unsigned limit = cfg.mtu - (ipv6 ? 60 : 40);
    return cfg.mss < limit ? cfg.mss : limit;
  endfunction

  function int unsigned send_mss();
    int unsigned limit = peer_mss < own_mss() ? peer_mss : own_mss();
    return limit - option_length();
  endfunction

  // Shorten a segment so that it ends at the first cut inside it
  local function int unsigned cut_length(bit [31:0] seq, int unsigned length);
    foreach (cuts[i])
    if (cw_tb_util::seq_lt(seq, cuts[i]) && cw_tb_util::seq_lt(cuts[i], seq + length))
      length = cuts[i] - seq;
    return length;
  endfunction

  // Send bytes of the stream starting at seq
  local function void send_data(bit [31:0] seq, int unsigned length, bit retransmission);
    cw_tb_segment segment = new_segment(seq, TCP_PSH);
    int unsigned  offset;
    length = cut_length(seq, length);
    offset = seq - snd_una;
    for (int unsigned i = 0; i < length; i++) segment.payload.push_back(snd_buf[offset+i]);
    finish_segment(segment);
    if (retransmission) retransmitted_segments++;
    if (rto_deadline == 0) rto_deadline = now + rto;
    transmit(segment);
  endfunction

  local function void send_flags(bit [31:0] seq, bit [7:0] flags);
    cw_tb_segment segment = new_segment(seq, flags);
    finish_segment(segment);
    transmit(segment);
  endfunction

  local function void send_reset(bit [31:0] seq);
    cw_tb_segment segment = new_segment(seq, TCP_RST);
    transmit(segment);
  endfunction

  //--------------------------------------------------------------------------------------------
  // SACK scoreboard

  local function void sack_add(bit [31:0] left, bit [31:0] right);
    bit [31:0] new_left[$];
    bit [31:0] new_right[$];
    bit placed = 0;
    for (int i = 0; i < sacked_left.size(); i++) begin
      if (cw_tb_util::seq_lt(sacked_right[i], left)) begin
        new_left.push_back(sacked_left[i]);
        new_right.push_back(sacked_right[i]);
      end else if (cw_tb_util::seq_lt(right, sacked_left[i])) begin
        if (!placed) begin
          new_left.push_back(left);
          new_right.push_back(right);
          placed = 1;
        end
        new_left.push_back(sacked_left[i]);
        new_right.push_back(sacked_right[i]);
      end else begin
        if (cw_tb_util::seq_lt(sacked_left[i], left)) left = sacked_left[i];
        if (cw_tb_util::seq_lt(right, sacked_right[i])) right = sacked_right[i];
      end
    end
    if (!placed) begin
      new_left.push_back(left);
      new_right.push_back(right);
    end
    sacked_left  = new_left;
    sacked_right = new_right;
  endfunction

  local function void sack_trim();
    while (sacked_left.size() > 0 && cw_tb_util::seq_le(
        sacked_right[0], snd_una
    )) begin
      void'(sacked_left.pop_front());
      void'(sacked_right.pop_front());
    end
    if (sacked_left.size() > 0 && cw_tb_util::seq_lt(sacked_left[0], snd_una))
      sacked_left[0] = snd_una;
  endfunction

  local function int unsigned sacked_between(bit [31:0] from, bit [31:0] to);
    int unsigned total = 0;
    foreach (sacked_left[i]) begin
      bit [31:0] left = cw_tb_util::seq_max(sacked_left[i], from);
      bit [31:0] right = cw_tb_util::seq_lt(sacked_right[i], to) ? sacked_right[i] : to;
      if (cw_tb_util::seq_lt(left, right)) total += right - left;
    end
    return total;
  endfunction

  local function bit [31:0] highest_sacked();
    return sacked_left.size() > 0 ? sacked_right[$] : snd_una;
  endfunction

  // Bytes believed in the network during SACK recovery
  local function int unsigned pipe();
    bit [31:0] highest = highest_sacked();
    bit [31:0] rexmit_end = cw_tb_util::seq_lt(high_rxt, highest) ? high_rxt : highest;
    int unsigned total = 0;
    if (cw_tb_util::seq_lt(highest, snd_nxt)) total += snd_nxt - highest;
    if (cw_tb_util::seq_lt(snd_una, rexmit_end))
      total += (rexmit_end - snd_una) - sacked_between(snd_una, rexmit_end);
    return total;
  endfunction

  // First byte of a hole below the highest SACK, at or past high_rxt
  local function bit next_hole(output bit [31:0] start, output int unsigned length);
    bit [31:0] position = cw_tb_util::seq_max(snd_una, high_rxt);
    foreach (sacked_left[i]) begin
      if (cw_tb_util::seq_lt(position, sacked_left[i])) begin
        start  = position;
        length = sacked_left[i] - position;
        return 1;
      end
      position = cw_tb_util::seq_max(position, sacked_right[i]);
    end
    return 0;
  endfunction

  //--------------------------------------------------------------------------------------------
  // Timers

  function longint unsigned next_deadline();
    longint unsigned deadline = 0;
    longint unsigned candidates[4] = '{
        rto_deadline,
        persist_deadline,
        delack_deadline,
        time_wait_deadline
    };
    foreach (candidates[i])
    if (candidates[i] != 0 && (deadline == 0 || candidates[i] < deadline)) deadline = candidates[i];
    return deadline;
  endfunction

  local function void rtt_sample(longint unsigned sample);
    longint unsigned delta;
    if (!rtt_valid) begin
      srtt = sample;
      rttvar = sample / 2;
      rtt_valid = 1;
    end else begin
      delta  = srtt > sample ? srtt - sample : sample - srtt;
      rttvar = (3 * rttvar + delta) / 4;
      srtt   = (7 * srtt + sample) / 8;
    end
    rto = srtt + (4 * rttvar > 1 ? 4 * rttvar : 1);
    if (rto < cfg.rto_min) rto = cfg.rto_min;
    if (rto > cfg.rto_max) rto = cfg.rto_max;
  endfunction

  local function void on_rto();
    int unsigned flight = snd_max - snd_una;
    timeouts++;
    retries++;
    if (retries > cfg.max_retries)
      fail($sformatf("gave up after %0d retransmissions", retries - 1));
    rto = rto * 2 > cfg.rto_max ? cfg.rto_max : rto * 2;
    rto_deadline = now + rto;
    rtt_timing = 0;
    info($sformatf("retransmission timeout %0d, snd_una=%0d snd_max=%0d", retries, snd_una, snd_max
         ), 1);
    if (state == TCP_SYN_SENT) begin
      send_syn();
      return;
    end
    ssthresh = flight / 2 > 2 * send_mss() ? flight / 2 : 2 * send_mss();
    cwnd = send_mss();
    in_recovery = 0;
    recover = snd_max;
    dupacks = 0;
    sacked_left.delete();
    sacked_right.delete();
    high_rxt = snd_una;
    snd_nxt  = snd_una;
    if (fin_sent && !fin_acked) fin_sent = 0;
  endfunction

  local function void on_persist();
    persist_deadline = 0;

    // A small open window that silly window avoidance held back goes out now
    if (snd_wnd != 0) begin
      sws_override = 1;
      return;
    end
    if (snd_buf.size() == 0) return;
    window_probes++;
    if (snd_nxt == snd_una) begin
      snd_nxt = snd_una + 1;
      if (cw_tb_util::seq_lt(snd_max, snd_nxt)) snd_max = snd_nxt;
    end
    send_data(snd_una, 1, 0);
    rto_deadline = 0;
    if (persist_backoff < 16) persist_backoff++;
    persist_deadline = now + persist_timeout();
  endfunction

  local function longint unsigned persist_timeout();
    longint unsigned timeout = longint'(cfg.persist_min) << persist_backoff;
    return timeout > cfg.persist_max ? cfg.persist_max : timeout;
  endfunction

  function void timers();
    if (rto_deadline != 0 && now >= rto_deadline) on_rto();
    if (persist_deadline != 0 && now >= persist_deadline) on_persist();
    if (delack_deadline != 0 && now >= delack_deadline) begin
      delack_deadline = 0;
      ack_now = 1;
    end
    if (time_wait_deadline != 0 && now >= time_wait_deadline) begin
      time_wait_deadline = 0;
      state = TCP_CLOSED;
    end
  endfunction

  //--------------------------------------------------------------------------------------------
  // Transmission

  function void send_pending();
    int unsigned sent_before = segments_sent;
    int unsigned limit;
    int unsigned flight;
    int unsigned available;
    int unsigned length;
    bit [31:0] hole;
    bit [31:0] data_end;

    if (state == TCP_CLOSED || state == TCP_SYN_SENT || state == TCP_TIME_WAIT) begin
      if (state == TCP_TIME_WAIT && ack_now) send_flags(snd_nxt, 8'h00);
      return;
    end
    sws_blocked = 0;
    data_end = snd_una + snd_buf.size();

    // Retransmit the first unacknowledged segment when loss is first seen
    if (rexmit_una && snd_buf.size() > 0) begin
      length = send_mss();
      if (length > snd_buf.size()) length = snd_buf.size();
      if (length > snd_max - snd_una) length = snd_max - snd_una;
      if (sack_enabled && sacked_left.size() > 0 && sacked_left[0] - snd_una < length)
        length = sacked_left[0] - snd_una;
      length = cut_length(snd_una, length);
      send_data(snd_una, length, 1);
      if (cw_tb_util::seq_lt(high_rxt, snd_una + length)) high_rxt = snd_una + length;
    end
    rexmit_una = 0;

    for (int guard = 0; guard < 256; guard++) begin
      limit = cwnd < snd_wnd ? cwnd : snd_wnd;

      // Fill SACK holes first during recovery
      if (in_recovery && sack_enabled) begin
        if (pipe() >= cwnd) break;
        if (next_hole(hole, length)) begin
          if (length > send_mss()) length = send_mss();
          length = cut_length(hole, length);
          send_data(hole, length, 1);
          high_rxt = hole + length;
          continue;
        end
        flight = pipe();
        limit  = snd_una + snd_wnd - snd_nxt;
        if (cw_tb_util::seq_lt(snd_una + snd_wnd, snd_nxt)) limit = 0;
        if (cwnd - flight < limit) limit = cwnd - flight;
      end else begin
        flight = snd_nxt - snd_una;
        if (flight >= limit) break;
        limit = limit - flight;
      end

      // Send new or resent bytes at snd_nxt
      available = data_end - snd_nxt;
      if (cw_tb_util::seq_lt(data_end, snd_nxt)) available = 0;
      length = send_mss();
      if (length > available) length = available;
      if (length > limit) length = limit;
      length = cut_length(snd_nxt, length);
      if (length == 0) break;
      if (length < send_mss() && length < available && length < max_snd_wnd / 2 && !sws_override &&
          cuts.size() == 0) begin
        sws_blocked = 1;
        break;
      end
      sws_override = 0;
      send_data(snd_nxt, length, cw_tb_util::seq_lt(snd_nxt, snd_max));
      snd_nxt += length;
      if (cw_tb_util::seq_lt(snd_max, snd_nxt)) begin
        snd_max = snd_nxt;
        if (!rtt_timing) begin
          rtt_timing  = 1;
          rtt_seq     = snd_nxt;
          rtt_sent_at = now;
        end
      end
    end

    // FIN after the last byte
    if (fin_queued && !fin_sent && snd_nxt == data_end) begin
      fin_sent = 1;
      fin_seq  = data_end;
      send_flags(data_end, TCP_FIN);
      snd_nxt = data_end + 1;
      if (cw_tb_util::seq_lt(snd_max, snd_nxt)) snd_max = snd_nxt;
      if (rto_deadline == 0) rto_deadline = now + rto;
      if (state == TCP_ESTABLISHED) state = TCP_FIN_WAIT_1;
      else if (state == TCP_CLOSE_WAIT) state = TCP_LAST_ACK;
    end

    // Persist while the peer's window is closed or too small to use
    if ((snd_wnd == 0 || sws_blocked) && snd_buf.size() > 0 && snd_nxt == snd_una &&
        persist_deadline == 0) begin
      rto_deadline = 0;
      persist_deadline = now + persist_timeout();
    end

    // Pure ACK when owed and no segment carried it
    if (segments_sent == sent_before && (ack_now || unacked_segments >= cfg.delack_segments))
      send_flags(snd_nxt, 8'h00);
  endfunction

  //--------------------------------------------------------------------------------------------
  // Reception

  function void receive(cw_tb_segment segment);
    segments_received++;
    info({"recv ", segment.summary()}, 3);
    case (state)
      TCP_CLOSED: begin
        if (!segment.has(TCP_RST)) begin
          segments_after_close++;
          info("segment for a closed connection");
        end
      end
      TCP_SYN_SENT: input_syn_sent(segment);
      default: input_synchronized(segment);
    endcase
  endfunction

  local function void input_syn_sent(cw_tb_segment segment);
    if (segment.has(TCP_ACK) && segment.ack != iss + 1) begin
      violation($sformatf("SYN-ACK acknowledges %0d, expected %0d", segment.ack, iss + 1));
      if (!segment.has(TCP_RST)) send_reset(segment.ack);
      return;
    end
    if (segment.has(TCP_RST)) begin
      if (segment.has(TCP_ACK)) connection_reset("refused");
      return;
    end
    if (!segment.has(TCP_SYN)) return;
    if (!segment.has(TCP_ACK)) fail("simultaneous open is not supported");

    // Options of the SYN-ACK
    if (segment.has_wscale && !cfg.window_scale) violation("window scale without offer");
    if (segment.sack_permitted && !cfg.sack) violation("SACK-permitted without offer");
    if (segment.has_timestamp && !cfg.timestamps) violation("timestamps without offer");
    peer_mss = segment.has_mss ? segment.mss : 536;
    ws_enabled = cfg.window_scale && segment.has_wscale;
    snd_shift = ws_enabled ? (segment.wscale > 14 ? 14 : segment.wscale) : 0;
    rcv_shift = ws_enabled ? cfg.wscale : 0;
    sack_enabled = cfg.sack && segment.sack_permitted;
    ts_enabled = cfg.timestamps && segment.has_timestamp;
    if (ts_enabled) ts_recent = segment.ts_val;

    irs = segment.seq;
    rcv_nxt = irs + 1;
    rcv_adv = rcv_nxt;
    snd_una = segment.ack;
    snd_wnd = segment.window;
    max_snd_wnd = snd_wnd;
    snd_wl1 = segment.seq;
    snd_wl2 = segment.ack;
    recover = iss;
    high_rxt = snd_una;
    if (retries == 0) rtt_sample(now - (rto_deadline - rto));
    retries = 0;
    rto_deadline = 0;
    cwnd = cfg.initial_window * send_mss();
    state = TCP_ESTABLISHED;
    ack_now = 1;
    info($sformatf(
         "established: mss %0d, wscale %0d/%0d, sack %0d, timestamps %0d",
         peer_mss,
         snd_shift,
         rcv_shift,
         sack_enabled,
         ts_enabled
         ), 1);
  endfunction

  local function void connection_reset(string reason);
    reset_received = 1;
    state = TCP_CLOSED;
    rto_deadline = 0;
    persist_deadline = 0;
    delack_deadline = 0;
    if (!cfg.allow_reset) fail({"connection reset by peer: ", reason});
    info({"connection reset by peer: ", reason}, 1);
  endfunction

  local function bit acceptable(cw_tb_segment segment, int unsigned length);
    int unsigned window = rcv_adv - rcv_nxt;
    bit [31:0] last = segment.seq + length - 1;
    if (length == 0) begin
      if (window == 0) return segment.seq == rcv_nxt;
      return cw_tb_util::seq_le(rcv_nxt, segment.seq) && cw_tb_util::seq_lt(segment.seq, rcv_adv);
    end
    if (window == 0) return 0;
    return (cw_tb_util::seq_le(
        rcv_nxt, segment.seq
    ) && cw_tb_util::seq_lt(
        segment.seq, rcv_adv
    )) || (cw_tb_util::seq_le(
        rcv_nxt, last
    ) && cw_tb_util::seq_lt(
        last, rcv_adv
    ));
  endfunction

  local function void input_synchronized(cw_tb_segment segment);
    int unsigned length = segment.payload.size() + (segment.has(TCP_FIN) ? 1 : 0);
    bit [31:0] data_end = segment.seq + segment.payload.size();

    // Data and options together must fit the MSS announced (RFC 9293, section 3.7.1)
    if (segment.payload.size() > 0 &&
        segment.payload.size() + segment.tcp_header_length - 20 > own_mss())
      violation($sformatf("%0d data and %0d option bytes exceed the MSS of %0d: %s",
                          segment.payload.size(), segment.tcp_header_length - 20, own_mss(),
                          segment.summary()));

    // Window checks against what was advertised
    if (ts_enabled && !segment.has_timestamp && !segment.has(TCP_RST))
      violation({"segment without timestamp: ", segment.summary()});
    if (segment.payload.size() > 0 && cw_tb_util::seq_lt(
            rcv_adv, data_end
        ) && !(segment.payload.size() == 1 && segment.seq == rcv_adv))
      violation($sformatf(
                "data beyond the advertised window edge %0d: %s", rcv_adv, segment.summary()));

    // PAWS
    if (ts_enabled && segment.has_timestamp && !segment.has(
            TCP_RST
        ) && cw_tb_util::seq_lt(
            segment.ts_val, ts_recent
        )) begin
      paws_drops++;
      ack_now = 1;
      return;
    end

    // Sequence acceptance
    if (!acceptable(segment, length)) begin
      if (segment.has(TCP_RST)) return;
      out_of_window++;
      ack_now = 1;
      if (!(segment.has(TCP_ACK) && rcv_adv == rcv_nxt)) return;
    end

    // RST and SYN, with challenge ACKs for inexact ones
    if (segment.has(TCP_RST)) begin
      if (segment.seq == rcv_nxt) connection_reset("RST");
      else begin
        challenge_acks++;
        ack_now = 1;
      end
      return;
    end
    if (segment.has(TCP_SYN)) begin
      challenge_acks++;
      ack_now = 1;
      return;
    end
    if (!segment.has(TCP_ACK)) return;

    // Timestamp echo
    if (ts_enabled && segment.has_timestamp && cw_tb_util::seq_le(
            segment.seq, last_ack_sent
        ) && cw_tb_util::seq_le(
            ts_recent, segment.ts_val
        ))
      ts_recent = segment.ts_val;

    process_ack(segment);
    if (state == TCP_CLOSED) return;
    if (!acceptable(segment, length)) return;
    process_data(segment);
  endfunction

  local function void process_ack(cw_tb_segment segment);
    int unsigned acked;
    int unsigned data_acked;
    int unsigned window = int'(segment.window) << snd_shift;
    bit duplicate;

    if (cw_tb_util::seq_lt(snd_max, segment.ack)) begin
      violation($sformatf("ACK %0d beyond snd_max %0d", segment.ack, snd_max));
      ack_now = 1;
      return;
    end
    if (cw_tb_util::seq_lt(segment.ack, snd_una - max_snd_wnd)) begin
      ack_now = 1;
      return;
    end

    // Record SACK blocks
    if (!sack_enabled && segment.sack_count > 0)
      violation({"SACK blocks without SACK-permitted: ", segment.summary()});
    if (sack_enabled)
      for (int i = 0; i < segment.sack_count; i++) begin
        bit [31:0] left = segment.sack_left[i];
        bit [31:0] right = segment.sack_right[i];
        if (cw_tb_util::seq_lt(snd_max, right))
          violation($sformatf("SACK block %0d-%0d beyond snd_max %0d", left, right, snd_max));
        else if (cw_tb_util::seq_lt(segment.ack, right) && cw_tb_util::seq_lt(left, right))
          sack_add(cw_tb_util::seq_max(left, segment.ack), right);
      end

    // Answers to window probes repeat the ACK too, but are no sign of loss
    duplicate = segment.ack == snd_una && segment.payload.size() == 0 && !segment.has(TCP_SYN) &&
        !segment.has(TCP_FIN) && snd_una != snd_max && window == snd_wnd && window != 0;

    if (cw_tb_util::seq_lt(snd_una, segment.ack)) begin
      // New data acknowledged
      acked = segment.ack - snd_una;
      data_acked = acked;
      if (fin_sent && cw_tb_util::seq_lt(fin_seq, segment.ack)) begin
        fin_acked = 1;
        data_acked--;
      end
      for (int unsigned i = 0; i < data_acked && snd_buf.size() > 0; i++)
      void'(snd_buf.pop_front());
      snd_una = segment.ack;
      if (cw_tb_util::seq_lt(snd_nxt, snd_una)) snd_nxt = snd_una;
      if (cw_tb_util::seq_lt(high_rxt, snd_una)) high_rxt = snd_una;
      sack_trim();
      if (rtt_timing && cw_tb_util::seq_le(rtt_seq, snd_una)) begin
        rtt_timing = 0;
        rtt_sample(now - rtt_sent_at);
      end
      retries = 0;

      // Congestion window
      if (in_recovery) begin
        if (cw_tb_util::seq_le(recover, snd_una)) begin
          in_recovery = 0;
          cwnd = sack_enabled ? ssthresh : (ssthresh < snd_max - snd_una + send_mss() ?
                                            ssthresh : snd_max - snd_una + send_mss());
        end else if (sack_enabled) begin
          if (cw_tb_util::seq_lt(high_rxt, snd_una)) high_rxt = snd_una;
        end else begin
          rexmit_una = 1;
          cwnd = cwnd > acked ? cwnd - acked : 0;
          if (acked >= send_mss()) cwnd += send_mss();
        end
      end else if (cwnd < ssthresh) cwnd += acked < 2 * send_mss() ? acked : 2 * send_mss();
      else begin
        ca_bytes += acked;
        if (ca_bytes >= cwnd) begin
          ca_bytes -= cwnd;
          cwnd += send_mss();
        end
      end
      dupacks = 0;
      rto_deadline = snd_una == snd_max ? 0 : now + rto;
      persist_backoff = 0;

      // FIN acknowledged
      if (fin_acked) begin
        if (state == TCP_FIN_WAIT_1) state = TCP_FIN_WAIT_2;
        else if (state == TCP_CLOSING) begin
          state = TCP_TIME_WAIT;
          time_wait_deadline = now + 2 * cfg.rto_min;
        end else if (state == TCP_LAST_ACK) state = TCP_CLOSED;
      end
    end else if (duplicate) begin
      dupacks++;
      dupacks_received++;
      if (!in_recovery) begin
        bit lost = dupacks >= cfg.dupthresh || sack_enabled && sacked_between(
            snd_una, snd_max
        ) > (cfg.dupthresh - 1) * send_mss();
        if (lost && cw_tb_util::seq_lt(recover, snd_una)) enter_recovery();
      end else if (!sack_enabled) cwnd += send_mss();
    end

    // Send window update
    if (cw_tb_util::seq_lt(
            snd_wl1, segment.seq
        ) || snd_wl1 == segment.seq && cw_tb_util::seq_le(
            snd_wl2, segment.ack
        )) begin
      if (snd_wnd == 0 && window != 0) begin
        persist_deadline = 0;
        persist_backoff  = 0;
        if (snd_nxt != snd_una && rto_deadline == 0) rto_deadline = now + rto;
      end
      snd_wnd = window;
      if (window > max_snd_wnd) max_snd_wnd = window;
      snd_wl1 = segment.seq;
      snd_wl2 = segment.ack;
    end
  endfunction

  local function void enter_recovery();
    int unsigned flight = snd_max - snd_una;
    fast_retransmits++;
    ssthresh = flight / 2 > 2 * send_mss() ? flight / 2 : 2 * send_mss();
    recover = snd_max;
    in_recovery = 1;
    high_rxt = snd_una;
    cwnd = sack_enabled ? ssthresh : ssthresh + cfg.dupthresh * send_mss();
    rexmit_una = 1;
    rtt_timing = 0;
    info($sformatf("fast retransmit at %0d, recover %0d", snd_una, recover), 1);
  endfunction

  // Merge bytes above rcv_nxt into the out-of-order blocks
  local function void ooo_insert(bit [31:0] start, const ref bytes_t data);
    cw_tb_tcp_block block = new();
    cw_tb_tcp_block kept[$];
    int unsigned first = start - rcv_nxt;
    int unsigned last = first + data.size();
    bytes_t merged;
    block.start = start;
    block.data  = data;
    block.stamp = ++ooo_stamp;
    foreach (ooo[i]) begin
      int unsigned other_first = ooo[i].start - rcv_nxt;
      int unsigned other_last = other_first + ooo[i].data.size();
      if (other_last < first || other_first > last) begin
        kept.push_back(ooo[i]);
        continue;
      end

      // Overlapping bytes must match what arrived before
      begin
        int unsigned low = other_first < first ? other_first : first;
        int unsigned high = other_last > last ? other_last : last;
        merged.delete();
        for (int unsigned k = low; k < high; k++) begin
          if (k >= first && k < last) begin
            if (k >= other_first && k < other_last &&
                ooo[i].data[k-other_first] != block.data[k-first])
              violation($sformatf("retransmitted byte at %0d differs", rcv_nxt + k));
            merged.push_back(block.data[k-first]);
          end else merged.push_back(ooo[i].data[k-other_first]);
        end
        block.data = merged;
        block.start = rcv_nxt + low;
        first = low;
        last = high;
      end
    end
    kept.push_back(block);
    kept.sort(item) with (item.start - rcv_nxt);
    ooo = kept;
    ooo_bytes = 0;
    foreach (ooo[i]) ooo_bytes += ooo[i].data.size();
  endfunction

  // Move blocks that now continue the stream into the receive queue
  local function bit ooo_pull();
    bit moved = 0;
    while (ooo.size() > 0) begin
      int unsigned offset = rcv_nxt - ooo[0].start;
      if (cw_tb_util::seq_lt(rcv_nxt, ooo[0].start)) break;
      for (int unsigned k = offset; k < ooo[0].data.size(); k++) rcvq.push_back(ooo[0].data[k]);
      if (offset < ooo[0].data.size()) rcv_nxt = ooo[0].start + ooo[0].data.size();
      ooo_bytes -= ooo[0].data.size();
      void'(ooo.pop_front());
      moved = 1;
    end
    return moved;
  endfunction

  local function void process_data(cw_tb_segment segment);
    bytes_t data = segment.payload;
    bit [31:0] seq = segment.seq;
    int unsigned cut;

    if (segment.has(TCP_FIN)) begin
      peer_fin_seen = 1;
      peer_fin_seq  = segment.seq + segment.payload.size();
    end
    if (state != TCP_ESTABLISHED && state != TCP_FIN_WAIT_1 && state != TCP_FIN_WAIT_2)
      data.delete();

    // Trim to the window
    if (cw_tb_util::seq_lt(seq, rcv_nxt)) begin
      cut = rcv_nxt - seq;
      if (cut >= data.size()) data.delete();
      else data = data[cut:$];
      seq = rcv_nxt;
      if (segment.payload.size() > 0) ack_now = 1;
    end
    if (data.size() > 0 && cw_tb_util::seq_lt(rcv_adv, seq + data.size())) begin
      cut = rcv_adv - seq;
      if (cw_tb_util::seq_lt(rcv_adv, seq)) cut = 0;
      if (cut == 0) data.delete();
      else data = data[0:cut-1];
      ack_now = 1;
    end

    if (data.size() > 0) begin
      bytes_received += data.size();
      if (seq == rcv_nxt) begin
        foreach (data[i]) rcvq.push_back(data[i]);
        rcv_nxt += data.size();
        if (ooo_pull()) ack_now = 1;
        else begin
          unacked_segments++;
          if (unacked_segments >= cfg.delack_segments) ack_now = 1;
          else if (delack_deadline == 0) delack_deadline = now + cfg.delack_cycles;
        end
      end else begin
        ooo_insert(seq, data);
        ack_now = 1;
      end
    end

    // FIN once every byte before it has arrived
    if (peer_fin_seen && !fin_received && rcv_nxt == peer_fin_seq) begin
      fin_received = 1;
      rcv_nxt += 1;
      ack_now = 1;
      info("FIN received", 1);
      case (state)
        TCP_ESTABLISHED: state = TCP_CLOSE_WAIT;
        TCP_FIN_WAIT_1: state = fin_acked ? TCP_TIME_WAIT : TCP_CLOSING;
        TCP_FIN_WAIT_2: state = TCP_TIME_WAIT;
        default: ;
      endcase
      if (state == TCP_TIME_WAIT) time_wait_deadline = now + 2 * cfg.rto_min;
    end
  endfunction
endclass

//----------------------------------------------------------------------------------------------
// ACK check at the block's MAC ports

typedef class cw_tb_ack_watch;

// One connection as the block sees it
class cw_tb_ack_flow;
  bit known;
  bit block_seen;
  bit peer_wscale;
  int unsigned shift;
  bit [31:0] ack;
  bit [15:0] window;
  bit [31:0] sent_end;
  bit [31:0] frontier;
  bit [31:0] ts_high;
  bit peer_ack_valid;
  bit [31:0] peer_ack;
  int unsigned prompts;

  // ACKs on the wire long enough for the block to have recorded them
  longint unsigned ack_cycle[$];
  bit [31:0] ack_sent[$];
  bit settled_valid;
  bit [31:0] settled_ack;

  // first arrivals of new in-order data, and the TSval that an ACK covering them must echo
  bit highest_valid;
  bit [31:0] highest_end;
  bit [31:0] echo_end[$];
  bit [31:0] echo_ts[$];
  bit floor_valid;
  bit [31:0] ts_floor;
endclass

// Passes frames on and shows each to the watch
class cw_tb_ack_tap extends cw_tb_frame_sink;
  cw_tb_frame_sink sink;
  cw_tb_ack_watch watch;
  bit from_block;

  function new(cw_tb_ack_watch owner, bit direction);
    watch = owner;
    from_block = direction;
  endfunction

  virtual function void put(cw_tb_frame frame);
    watch.see(frame, from_block);
    if (sink != null) sink.put(frame);
  endfunction
endclass

// The TSecr the block sends is its TS.Recent, which takes the TSval of every in-order segment at or
// below the last ACK sent (RFC 7323, sections 4.3 and 5.3). An ACK that covers the first copy of new
// data whose start the block had acknowledged must echo at least that segment's TSval. The ACK
// counts as known to the block only AckSettle cycles after it left.
//
// A pure ACK that repeats the block's last ACK number and window is a duplicate ACK to the peer
// (RFC 5681, section 2). The block may send one only in answer to a segment that reached it and did
// not extend its in-order data: an out-of-order, old or duplicate segment, one outside the window, a
// keepalive or window probe, a segment failing PAWS, one that acknowledges data not yet sent or
// older than an ACK before it, or a SYN or RST that earns a challenge ACK (RFC 5681 section 4.2,
// RFC 9293 section 3.10.7.4, RFC 7323, RFC 5961). Every such arrival allows one repeat, and an
// allowance not used stays. The block's ACK number must also never move back.
class cw_tb_ack_watch;
  string name = "ack_watch";
  cw_tb_ack_tap inbound;
  cw_tb_ack_tap outbound;
  cw_tb_ack_flow flows[string];
  int unsigned prompts;
  int unsigned repeats;
  int unsigned acks_checked;
  int unsigned echoes_checked;
  localparam int unsigned AckSettle = 200;

  // Keep failures for the test to report next to its own findings instead of stopping the run
  bit defer_failures;
  string failures[$];

  function new();
    inbound  = new(this, 0);
    outbound = new(this, 1);
  endfunction

  local function string key(cw_tb_segment segment, bit from_block);
    return from_block ? $sformatf(
        "%s:%0d-%s:%0d",
        cw_tb_segment::ip_text(segment.ipv6, segment.src_ip),
        segment.src_port,
        cw_tb_segment::ip_text(segment.ipv6, segment.dst_ip),
        segment.dst_port
    ) : $sformatf(
        "%s:%0d-%s:%0d",
        cw_tb_segment::ip_text(segment.ipv6, segment.dst_ip),
        segment.dst_port,
        cw_tb_segment::ip_text(segment.ipv6, segment.src_ip),
        segment.src_port
    );
  endfunction

  function void forget();
    flows.delete();
  endfunction

  local function void report(string text);
    if (!defer_failures) cw_tb_report::fail(name, text);
    if (failures.size() < 20) $display("[%0d ns] %s: ERROR %s", cw_tb_time::ns(), name, text);
    failures.push_back(text);
  endfunction

  function void see(cw_tb_frame frame, bit from_block);
    cw_tb_segment segment = new();
    string name_of;
    if (frame.error || segment.parse(frame.data) != PARSE_OK) return;
    name_of = key(segment, from_block);
    if (!flows.exists(name_of)) flows[name_of] = new();
    if (from_block) departed(flows[name_of], segment);
    else arrived(flows[name_of], segment);
  endfunction

  local function void settle(cw_tb_ack_flow flow);
    while (flow.ack_cycle.size() > 0 && cw_tb_time::cycle >= flow.ack_cycle[0] + AckSettle) begin
      void'(flow.ack_cycle.pop_front());
      flow.settled_ack = flow.ack_sent.pop_front();
      flow.settled_valid = 1;
    end
  endfunction

  // Note new in-order data whose TSval the block must take
  local function void note_echo(cw_tb_ack_flow flow, cw_tb_segment segment, bit fresh);
    bit [31:0] data_end = segment.seq + segment.payload.size();
    if (!fresh || !segment.has_timestamp || segment.has(TCP_SYN) || segment.has(TCP_RST)) return;
    settle(flow);
    if (flow.settled_valid && cw_tb_util::seq_le(segment.seq, flow.settled_ack) &&
        cw_tb_util::seq_lt(flow.settled_ack, data_end)) begin
      flow.echo_end.push_back(data_end);
      flow.echo_ts.push_back(segment.ts_val);
    end
  endfunction

  local function void check_echo(cw_tb_ack_flow flow, cw_tb_segment segment);
    if (!segment.has_timestamp) return;
    while (flow.echo_end.size() > 0 && cw_tb_util::seq_le(flow.echo_end[0], segment.ack)) begin
      bit [31:0] value = flow.echo_ts[0];
      if (!flow.floor_valid || cw_tb_util::seq_lt(flow.ts_floor, value)) flow.ts_floor = value;
      flow.floor_valid = 1;
      void'(flow.echo_end.pop_front());
      void'(flow.echo_ts.pop_front());
    end
    if (!flow.floor_valid) return;
    echoes_checked++;
    // A TSval clock moved by half its range has no order, so only a lag below 2^30 fails
    if (flow.ts_floor - segment.ts_ecr != 0 && flow.ts_floor - segment.ts_ecr < 32'h4000_0000)
      report($sformatf(
                         "TSecr %0d is older than TSval %0d of data this ACK covers: %s",
                         segment.ts_ecr, flow.ts_floor, segment.summary()));
  endfunction

  // Segment into the block
  local function void arrived(cw_tb_ack_flow flow, cw_tb_segment segment);
    int unsigned length = segment.payload.size() + (segment.has(TCP_FIN) ? 1 : 0);
    bit [31:0] data_end = segment.seq + length;
    bit in_order;
    bit fits;
    bit stale_ts;
    bit odd_ack;
    bit fresh;
    bit [31:0] payload_end = segment.seq + segment.payload.size();

    // A new connection starts the record again
    if (segment.has(TCP_SYN) && !segment.has(TCP_ACK)) begin
      flows[key(segment, 0)] = new();
      flow = flows[key(segment, 0)];
      flow.known = 1;
      flow.frontier = segment.seq + 1;
      flow.peer_wscale = segment.has_wscale;
      flow.ts_high = segment.ts_val;
      return;
    end

    // Data that ends at or below the highest byte seen before repeats earlier data
    fresh = segment.payload.size() > 0 && (!flow.highest_valid ||
                                           cw_tb_util::seq_lt(flow.highest_end, payload_end));
    note_echo(flow, segment, fresh);
    if (fresh) begin
      flow.highest_valid = 1;
      flow.highest_end = payload_end;
    end

    // Anything that does not extend the in-order data may be answered by a repeat
    stale_ts = segment.has_timestamp && cw_tb_util::seq_lt(segment.ts_val, flow.ts_high);
    if (segment.has_timestamp && cw_tb_util::seq_lt(flow.ts_high, segment.ts_val))
      flow.ts_high = segment.ts_val;
    in_order = flow.known && length > 0 && cw_tb_util::seq_le(segment.seq, flow.frontier) &&
        cw_tb_util::seq_lt(flow.frontier, data_end);
    fits = !flow.block_seen || cw_tb_util::seq_le(data_end, flow.ack + (32'(flow.window) << flow.shift));
    odd_ack = segment.has(TCP_ACK) && (flow.block_seen && cw_tb_util::seq_lt(flow.sent_end, segment.ack) ||
                                       flow.peer_ack_valid && cw_tb_util::seq_lt(segment.ack, flow.peer_ack));
    if (segment.has(TCP_ACK) && (!flow.peer_ack_valid || cw_tb_util::seq_lt(flow.peer_ack, segment.ack)))
    begin
      flow.peer_ack_valid = 1;
      flow.peer_ack = segment.ack;
    end
    if (segment.has(TCP_SYN) || segment.has(TCP_RST) || stale_ts || odd_ack || !flow.known ||
        segment.payload.size() > 0 && !fresh ||
        length == 0 && segment.seq != flow.frontier || length > 0 && !(in_order && fits)) begin
      flow.prompts++;
      prompts++;
    end else if (in_order) flow.frontier = data_end;
  endfunction

  // Segment out of the block
  local function void departed(cw_tb_ack_flow flow, cw_tb_segment segment);
    int unsigned length = segment.payload.size() + (segment.has(TCP_SYN) ? 1 : 0) +
        (segment.has(TCP_FIN) ? 1 : 0);
    bit pure_ack;
    if (segment.has(TCP_RST) || !segment.has(TCP_ACK)) return;

    // The SYN-ACK sets the scale, and its window is never scaled
    if (segment.has(TCP_SYN)) begin
      flow.shift = flow.peer_wscale && segment.has_wscale ? segment.wscale : 0;
      flow.block_seen = 1;
      flow.ack = segment.ack;
      flow.window = segment.window;
      flow.sent_end = segment.seq + 1;
      flow.ack_cycle.push_back(cw_tb_time::cycle);
      flow.ack_sent.push_back(segment.ack);
      return;
    end
    if (!flow.block_seen) begin
      flow.block_seen = 1;
      flow.ack = segment.ack;
      flow.window = segment.window;
      flow.sent_end = segment.seq + length;
      return;
    end
    acks_checked++;
    check_echo(flow, segment);
    if (segment.ack != flow.ack) begin
      flow.ack_cycle.push_back(cw_tb_time::cycle);
      flow.ack_sent.push_back(segment.ack);
    end

    if (cw_tb_util::seq_lt(segment.ack, flow.ack))
      report($sformatf(
                         "ACK moved back from %0d: %s", flow.ack, segment.summary()));

    // A keepalive sits one below the data sent and may repeat the ACK
    pure_ack = length == 0 && segment.seq + 1 != flow.sent_end;
    if (pure_ack && segment.ack == flow.ack && segment.window == flow.window) begin
      repeats++;
      if (flow.prompts == 0)
        report({
                           "duplicate ACK without a segment that asks for one: ", segment.summary()});
      else flow.prompts--;
    end

    if (cw_tb_util::seq_lt(flow.ack, segment.ack)) flow.ack = segment.ack;
    flow.window = segment.window;
    if (cw_tb_util::seq_lt(flow.sent_end, segment.seq + length)) flow.sent_end = segment.seq + length;
    if (!flow.known || cw_tb_util::seq_lt(flow.frontier, flow.ack)) flow.frontier = flow.ack;
    flow.known = 1;
  endfunction
endclass
