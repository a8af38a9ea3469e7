// Invariant checkers

// Every Data-Out byte is placed exactly once, at its offset
class cw_top_place_check extends cw_tb_dram_observer;
  cw_top_layout layout;

  // bytes that may be placed again, after a digest error, per task buffer
  bit relaxed[256];
  int unsigned bytes_placed;
  int unsigned buffers_checked;

  local byte unsigned counts[256][int unsigned];

  function new(cw_top_layout dram_layout);
    layout = dram_layout;
  endfunction

  local function void fail(string text);
    cw_tb_report::fail("placement", text);
  endfunction

  virtual function void wrote(bit [39:0] address, bit [127:0] data, bit [15:0] strobe,
                              bit [1:0] resp);
    int unsigned task_index;
    int unsigned offset;
    if (resp != AXI_OKAY || !layout.in_task_buffers(address)) return;
    task_index = layout.task_of(address);
    offset = int'(address - layout.task_buffer(task_index));

    // Skip the header record of a request, which sits past the data limit at the end of its buffer
    if (offset >= (1 << layout.task_buffer_shift) - cw_top_regs::HeaderRecordBytes) return;

    for (int lane = 0; lane < 16; lane++) begin
      if (!strobe[lane]) continue;
      if (counts[task_index].exists(offset + lane)) begin
        if (!relaxed[task_index])
          fail($sformatf(
               "task buffer %0d offset %0d placed a second time", task_index, offset + lane));
        if (counts[task_index][offset+lane] < 255) counts[task_index][offset+lane]++;
      end else counts[task_index][offset+lane] = 1;
      bytes_placed++;
    end
  endfunction

  // Every byte of a range placed at least once
  function bit complete(int unsigned task_index, int unsigned offset, int unsigned length);
    for (int unsigned i = offset; i < offset + length; i++)
    if (!counts[task_index].exists(i)) return 0;
    return 1;
  endfunction

  // Any byte of a range placed
  function bit placed_any(int unsigned task_index, int unsigned offset, int unsigned length);
    for (int unsigned i = offset; i < offset + length; i++)
    if (counts[task_index].exists(i)) return 1;
    return 0;
  endfunction

  // At submission a WRITE has each byte once and nothing past its end; a READ has none
  function void submitted(cw_top_backend_command command);
    int unsigned task_index = command.entry.tag.task_index;
    int unsigned length = command.entry.opcode == BE_OP_WRITE ? command.entry.byte_count : 0;
    if (command.stale) return;
    for (int unsigned i = 0; i < length; i++)
    if (!counts[task_index].exists(i))
      fail($sformatf("task %0d submitted with byte %0d of %0d never placed", task_index, i, length
           ));
    foreach (counts[task_index][offset])
    if (offset >= length)
      fail($sformatf(
           "task %0d (%s of %0d bytes) has a byte placed at offset %0d",
           task_index,
           command.entry.opcode.name(),
           length,
           offset
           ));
    counts[task_index].delete();
    relaxed[task_index] = 0;
    buffers_checked++;
  endfunction

  // An entry that firmware frees holds no bytes for its next task
  function void forget(int unsigned task_index);
    counts[task_index].delete();
    relaxed[task_index] = 0;
  endfunction

  function void reset();
    foreach (counts[i]) counts[i].delete();
  endfunction

  // A ping that borrowed an entry owned its buffer until its echo, so the buffer that holds exactly
  // the echoed data starts afresh for its next owner. Returns the buffer, or -1 when none holds it.
  function int release_echo(cw_tb_dram dram, const ref bytes_t data);
    int unsigned length = data.size();
    foreach (counts[t]) begin
      if (length == 0 || counts[t].size() != length || !complete(t, 0, length)) continue;
      if (dram.read_bytes(layout.task_buffer(t), length) != data) continue;
      counts[t].delete();
      relaxed[t] = 0;
      return t;
    end
    return -1;
  endfunction
endclass

// Nothing is sent beyond the peer's window
class cw_top_window_check;
  cw_tb_host host;
  int unsigned target_port = 3260;
  bit [31:0] right_edge[string];
  bit [31:0] sent_end[string];
  int unsigned segments_checked;
  int unsigned probes;
  int unsigned retransmissions;

  function new(cw_tb_host initiator);
    host = initiator;
  endfunction

  local function string key(cw_tb_segment segment, bit from_target);
    return from_target ? $sformatf(
        "%0d:%s:%0d",
        segment.dst_port,
        cw_tb_segment::ip_text(
            segment.ipv6, segment.dst_ip
        ),
        segment.src_port
    ) : $sformatf(
        "%0d:%s:%0d",
        segment.src_port,
        cw_tb_segment::ip_text(
            segment.ipv6, segment.src_ip
        ),
        segment.dst_port
    );
  endfunction

  local function int unsigned shift_of(cw_tb_segment segment);
    foreach (host.conns[i])
    if (host.conns[i].local_port == segment.src_port && host.conns[i].ipv6 == segment.ipv6)
      return host.conns[i].rcv_shift;
    return 0;
  endfunction

  function void forget();
    right_edge.delete();
    sent_end.delete();
  endfunction

  function void see(cw_tb_frame frame, bit from_target);
    cw_tb_segment segment = new();
    string name;
    if (segment.parse(frame.data) != PARSE_OK) return;
    name = key(segment, from_target);
    if (!from_target) begin
      bit [31:0] edge_seq;
      if (!segment.has(TCP_ACK) || segment.has(TCP_SYN) || segment.has(TCP_RST)) return;
      edge_seq = segment.ack + (32'(segment.window) << shift_of(segment));
      if (!right_edge.exists(name) || cw_tb_util::seq_lt(right_edge[name], edge_seq))
        right_edge[name] = edge_seq;
      return;
    end
    if (segment.payload.size() == 0 || segment.has(TCP_SYN)) return;

    // Count data sent again below the highest sequence number already sent
    if (sent_end.exists(name) && cw_tb_util::seq_lt(segment.seq, sent_end[name])) retransmissions++;
    if (!sent_end.exists(name) || cw_tb_util::seq_lt(sent_end[name],
                                                     segment.seq + segment.payload.size()))
      sent_end[name] = segment.seq + segment.payload.size();
    if (!right_edge.exists(name)) return;
    segments_checked++;
    if (cw_tb_util::seq_lt(right_edge[name], segment.seq + segment.payload.size())) begin
      if (segment.payload.size() == 1 && segment.seq == right_edge[name]) probes++;
      else
        cw_tb_report::fail("window", $sformatf(
                           "segment %0d..%0d beyond the right edge %0d the peer advertised: %s",
                           segment.seq,
                           segment.seq + segment.payload.size(),
                           right_edge[name],
                           segment.summary()
                           ));
    end
  endfunction
endclass

// Passes frames on and shows them to the window checker
class cw_top_frame_tap extends cw_tb_frame_sink;
  cw_tb_frame_sink sink;
  cw_top_window_check window;
  bit from_target;
  int unsigned frames;

  // kept for a test while record is set
  bit record;
  cw_tb_frame recorded[$];

  function new(cw_top_window_check window_checker, bit direction);
    window = window_checker;
    from_target = direction;
  endfunction

  virtual function void put(cw_tb_frame frame);
    frames++;
    if (record) recorded.push_back(frame);
    if (window != null) window.see(frame, from_target);
    if (sink != null) sink.put(frame);
  endfunction
endclass

// Flips the data digest of chosen solicited Data-Out PDUs, so their data must never be used
class cw_top_digest_check extends cw_tb_iscsi_observer;
  cw_tb_tcp_conn tcps[string];
  cw_top_place_check placement;
  cw_tb_rng rng;
  int unsigned corrupt_ppm;
  int unsigned injected;
  int unsigned network_poisoned;
  bit poisoned[bit [31:0]];

  function new(cw_top_place_check place_checker, longint unsigned seed);
    placement = place_checker;
    rng = new(seed);
  endfunction

  // The PDU is the tail of the connection's send buffer when this is called
  virtual function void sent(string connection, cw_tb_iscsi_pdu pdu);
    cw_tb_tcp_conn tcp;
    ttt_t tag;
    if (corrupt_ppm == 0 || pdu.opcode() != ISCSI_DATA_OUT || pdu.data.size() == 0 ||
        pdu.ttt() == ISCSI_RESERVED_TAG || !tcps.exists(
            connection
        ) || poisoned.exists(
            pdu.itt()
        ))
      return;
    if (!rng.chance(corrupt_ppm)) return;
    tcp = tcps[connection];
    begin
      int unsigned last = tcp.snd_buf.size() - 1;
      tcp.snd_buf[last] = tcp.snd_buf[last] ^ 8'h01;
    end
    tag = ttt_t'(pdu.ttt());
    placement.relaxed[tag.task_index] = 1;
    injected++;
    poisoned[pdu.itt()] = 1;
    cw_tb_report::info(
        "digest", $sformatf(
        "data digest of Data-Out ITT 0x%08x offset %0d flipped", pdu.itt(), pdu.buffer_offset()));
  endfunction

  // A Data-Out whose data the network changed under a good checksum
  function void poison(bit [31:0] itt, bit [31:0] ttt, bit [31:0] offset);
    ttt_t tag = ttt_t'(ttt);
    placement.relaxed[tag.task_index] = 1;
    poisoned[itt] = 1;
    network_poisoned++;
    cw_tb_report::info("digest", $sformatf(
                       "network changed data of Data-Out ITT 0x%08x offset %0d", itt, offset));
  endfunction

  function bit is_poisoned(bit [31:0] itt);
    return poisoned.exists(itt);
  endfunction
endclass

// Holds each initiator connection's frames for its own delay, so requests sent on several
// connections of one session reach the block out of CmdSN order. Frames of one connection keep
// their order.
class cw_top_conn_delay extends cw_tb_frame_sink;
  cw_tb_frame_sink sink;
  int unsigned delay_of_port[int unsigned];
  int unsigned delayed;

  local longint unsigned cycle;
  local cw_tb_frame pending[int unsigned][$];
  local longint unsigned due[int unsigned][$];

  function bit idle();
    foreach (pending[port]) if (pending[port].size() > 0) return 0;
    return 1;
  endfunction

  virtual function void put(cw_tb_frame frame);
    cw_tb_segment segment = new();
    int unsigned port;
    if (segment.parse(frame.data) != PARSE_OK || !delay_of_port.exists(segment.src_port)) begin
      sink.put(frame);
      return;
    end
    port = segment.src_port;
    pending[port].push_back(frame);
    due[port].push_back(cycle + delay_of_port[port]);
    delayed++;
  endfunction

  task run(virtual cw_tb_axis_if vif);
    forever begin
      @(posedge vif.clk);
      cycle++;
      foreach (pending[port])
      while (pending[port].size() > 0 && due[port][0] <= cycle) begin
        sink.put(pending[port].pop_front());
        void'(due[port].pop_front());
      end
    end
  endtask
endclass

// Command window of one session as both models use it. Every PDU from the block raises the
// advertised MaxCmdSN, and the initiator may send a non-immediate request only up to it, with
// CmdSN numbers in sequence. A Login Response before the final one opens no window, and the final
// one opens at most min(quota, 64) slots (RFC 7143, section 3.2.2.1).
class cw_top_cmd_window_check extends cw_tb_iscsi_observer;
  string name;
  int unsigned quota;
  bit stop_on_error = 1;
  string problems[$];

  bit window_known;
  bit [31:0] advertised;
  bit sent_known;
  bit [31:0] highest_sent;
  int unsigned logins_checked;
  int unsigned requests_checked;

  function new(string label, int unsigned session_quota);
    name  = label;
    quota = session_quota;
  endfunction

  local function void problem(string text);
    problems.push_back(text);
    if (stop_on_error) cw_tb_report::fail(name, text);
  endfunction

  virtual function void arrived(string connection, cw_tb_iscsi_pdu pdu);
    bit [31:0] exp = pdu.exp_cmd_sn();
    bit [31:0] max = pdu.max_cmd_sn();
    if (!pdu.header_digest_ok) return;

    // Login Responses
    if (pdu.opcode() == ISCSI_LOGIN_RSP) begin
      bit final_response = pdu.bhs[1][7] && pdu.bhs[1][1:0] == 2'd3;
      int unsigned limit = quota < 64 ? quota : 64;
      logins_checked++;
      if (!final_response && max != exp - 1)
        problem($sformatf("%s: Login Response before the final one carries ExpCmdSN %0d and MaxCmdSN %0d, a window the block did not open",
                          connection, exp, max));
      if (final_response && cw_tb_util::seq_lt(exp + 32'(limit) - 1, max))
        problem($sformatf("%s: final Login Response opens %0d..%0d, wider than min(quota %0d, 64)",
                          connection, exp, max, quota));
    end

    // Advertised window
    if (cw_tb_util::seq_lt(max, exp - 1)) return;
    if (!window_known || cw_tb_util::seq_lt(advertised, max)) advertised = max;
    window_known = 1;
  endfunction

  virtual function void sent(string connection, cw_tb_iscsi_pdu pdu);
    bit [31:0] cmd_sn = pdu.word(24);
    case (pdu.opcode())
      ISCSI_SCSI_CMD, ISCSI_TMF_REQ, ISCSI_TEXT_REQ, ISCSI_LOGOUT_REQ: ;
      ISCSI_NOP_OUT: if (pdu.itt() == ISCSI_RESERVED_TAG) return;
      default: return;
    endcase
    if (pdu.immediate()) return;
    requests_checked++;

    // Window bound
    if (!window_known || !cw_tb_util::seq_le(cmd_sn, advertised))
      problem($sformatf("%s: CmdSN %0d sent beyond MaxCmdSN %0d: %s", connection, cmd_sn,
                        advertised, pdu.summary()));

    // Sequence, where a retry repeats an older number
    if (sent_known && cw_tb_util::seq_lt(highest_sent, cmd_sn) && cmd_sn != highest_sent + 1)
      problem($sformatf("%s: CmdSN %0d follows %0d", connection, cmd_sn, highest_sent));
    if (!sent_known || cw_tb_util::seq_lt(highest_sent, cmd_sn)) highest_sent = cmd_sn;
    sent_known = 1;
  endfunction
endclass
