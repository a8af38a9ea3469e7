// Request floods paced by TCP flow control

// Ping ITTs of one connection in the order they were sent
class flood_order;
  bit [31:0] itts[$];
endclass

// Every ping must be settled exactly once, by a NOP-In or a Reject, in the order it was sent, and
// a Reject must carry the header of the ping it refuses (RFC 7143, section 11.17.4)
class flood_ping_watch extends cw_tb_iscsi_observer;
  flood_order pending[string];
  bytes_t headers[string];
  int unsigned sent_pings;
  int unsigned echoes;
  int unsigned rejects;
  int unsigned headers_checked;
  string problems[$];

  static function string key(string connection, bit [31:0] itt);
    return $sformatf("%s/%08x", connection, itt);
  endfunction

  function void problem(string text);
    if (problems.size() < 20) $display("multi_flood: %s", text);
    problems.push_back(text);
  endfunction

  function int unsigned open_pings();
    int unsigned count = 0;
    foreach (pending[name]) count += pending[name].itts.size();
    return count;
  endfunction

  function int unsigned open_on(string connection);
    return pending.exists(connection) ? pending[connection].itts.size() : 0;
  endfunction

  virtual function void sent(string connection, cw_tb_iscsi_pdu pdu);
    if (pdu.opcode() != ISCSI_NOP_OUT || pdu.itt() == ISCSI_RESERVED_TAG) return;
    if (!pending.exists(connection)) pending[connection] = new();
    pending[connection].itts.push_back(pdu.itt());
    headers[key(connection, pdu.itt())] = pdu.bhs;
    sent_pings++;
  endfunction

  // Take the ping off its connection's list, which it must head
  local function void settle(string connection, bit [31:0] itt, string how);
    flood_order order;
    if (!pending.exists(connection) || pending[connection].itts.size() == 0) begin
      problem($sformatf("%s for ITT 0x%08x on %s, which has no ping open", how, itt, connection));
      return;
    end
    order = pending[connection];
    if (order.itts[0] == itt) begin
      void'(order.itts.pop_front());
      return;
    end
    foreach (order.itts[k])
    if (order.itts[k] == itt) begin
      problem($sformatf("%s for ITT 0x%08x on %s ahead of %0d older pings, the oldest 0x%08x", how,
                        itt, connection, k, order.itts[0]));
      order.itts.delete(k);
      return;
    end
    problem($sformatf("%s for ITT 0x%08x on %s, which is not open", how, itt, connection));
  endfunction

  virtual function void received(string connection, cw_tb_iscsi_pdu pdu);
    bit [31:0] itt;
    bytes_t header;
    if (pdu.opcode() == ISCSI_NOP_IN && pdu.itt() != ISCSI_RESERVED_TAG) begin
      if (pdu.ttt() != ISCSI_RESERVED_TAG)
        problem($sformatf("NOP-In for ITT 0x%08x on %s with TTT 0x%08x", pdu.itt(), connection,
                          pdu.ttt()));
      echoes++;
      settle(connection, pdu.itt(), "NOP-In");
      return;
    end
    if (pdu.opcode() != ISCSI_REJECT) return;
    rejects++;
    if (pdu.data.size() < ISCSI_BHS_BYTES) begin
      problem($sformatf("Reject with %0d bytes of data on %s, less than a header", pdu.data.size(),
                        connection));
      return;
    end
    itt = cw_tb_util::get32(pdu.data, 16);
    header = pdu.data[0:ISCSI_BHS_BYTES-1];
    if (!headers.exists(key(connection, itt)))
      problem($sformatf("Reject on %s for ITT 0x%08x, which no ping of the run had", connection, itt));
    else if (header != headers[key(connection, itt)])
      problem($sformatf("Reject on %s for ITT 0x%08x carries another header than the ping sent",
                        connection, itt));
    else headers_checked++;
    settle(connection, itt, "Reject");
  endfunction
endclass

// Advertised window of one connection as the initiator is shown it
class flood_window_state;
  cw_tb_tcp_conn tcp;
  bit known;
  bit [31:0] right_edge;
  bit [31:0] ack;
  int unsigned window;
  int unsigned first_window;
  int unsigned least_window;
  int unsigned zero_windows;
  int unsigned closings;
  int unsigned updates;
  int unsigned probe_openings;
  int unsigned shrinks;
  int unsigned probes;
  int unsigned probes_answered;
  bit probe_open;
  longint unsigned probe_at;
  longint unsigned longest_answer;
  longint unsigned closed_at;
  longint unsigned longest_closed;
endclass

// Watches the windows the block advertises and the zero-window probes that meet them. The edge
// may move back by less than one unit of the window scale (RFC 7323, section 2.4), never more
// (RFC 9293, section 3.8.6.2.2).
class flood_window_watch;
  flood_window_state states[bit [15:0]];
  string problems[$];
  bit watching;

  function void problem(string text);
    if (problems.size() < 20) $display("multi_flood: %s", text);
    problems.push_back(text);
  endfunction

  function void watch(cw_tb_tcp_conn tcp);
    flood_window_state state = new();
    state.tcp = tcp;
    state.window = tcp.snd_wnd;
    state.first_window = tcp.snd_wnd;
    state.least_window = tcp.snd_wnd;
    state.right_edge = tcp.snd_una + tcp.snd_wnd;
    state.ack = tcp.snd_una;
    state.known = 1;
    states[tcp.local_port] = state;
  endfunction

  function void see(cw_tb_frame frame, bit from_target);
    cw_tb_segment segment = new();
    flood_window_state state;
    bit [31:0] edge_seq;
    int unsigned window;
    int unsigned unit;
    if (!watching || segment.parse(frame.data) != PARSE_OK) return;
    if (segment.has(TCP_SYN) || segment.has(TCP_RST)) return;

    // Probe of a closed window
    if (!from_target) begin
      if (!states.exists(segment.src_port)) return;
      state = states[segment.src_port];
      if (state.window == 0 && segment.payload.size() == 1 && segment.seq == state.ack) begin
        state.probes++;
        if (!state.probe_open) state.probe_at = cw_tb_time::cycle;
        state.probe_open = 1;
      end
      return;
    end
    if (!states.exists(segment.dst_port) || !segment.has(TCP_ACK)) return;
    state = states[segment.dst_port];
    unit = 1 << state.tcp.snd_shift;
    window = int'(segment.window) << state.tcp.snd_shift;
    edge_seq = segment.ack + window;

    // Answer to a probe
    if (state.probe_open) begin
      state.probes_answered++;
      if (cw_tb_time::cycle - state.probe_at > state.longest_answer)
        state.longest_answer = cw_tb_time::cycle - state.probe_at;
    end

    // Right edge
    if (cw_tb_util::seq_lt(edge_seq, state.right_edge) && state.right_edge - edge_seq >= unit) begin
      state.shrinks++;
      problem($sformatf("port %0d: the right edge moved back from %0d to %0d", segment.dst_port,
                        state.right_edge, edge_seq));
    end
    if (cw_tb_util::seq_lt(state.right_edge, edge_seq)) state.right_edge = edge_seq;

    // Closing and opening
    if (window < state.least_window) state.least_window = window;
    if (window == 0) begin
      state.zero_windows++;
      if (state.window != 0) begin
        state.closings++;
        state.closed_at = cw_tb_time::cycle;
      end
    end else if (state.window == 0) begin
      if (state.probe_open) state.probe_openings++;
      else state.updates++;
      if (cw_tb_time::cycle - state.closed_at > state.longest_closed)
        state.longest_closed = cw_tb_time::cycle - state.closed_at;
    end
    state.window = window;
    state.ack = segment.ack;
    state.probe_open = 0;
  endfunction
endclass

// Shows the frames of one direction to the window watch on their way
class flood_tap extends cw_tb_frame_sink;
  flood_window_watch watch;
  cw_tb_frame_sink sink;
  bit from_target;

  function new(flood_window_watch watcher, bit direction, cw_tb_frame_sink next);
    watch = watcher;
    from_target = direction;
    sink = next;
  endfunction

  virtual function void put(cw_tb_frame frame);
    watch.see(frame, from_target);
    sink.put(frame);
  endfunction
endclass

// Settings and counts shared by the workers
cw_top_env flood_env;
flood_ping_watch flood_pings;
flood_window_watch flood_windows;
rate_watch flood_rates;
string flood_mode;
int unsigned flood_count;
int unsigned flood_backlog;
int unsigned flood_settle_limit;
int unsigned flood_piece;
cw_top_link flood_links[$];
cw_top_link flood_queue[$];
cw_top_link flood_workers[$];
cw_top_link flood_fed[$];
bit flood_running;
bit flood_feeding;
int unsigned flood_fed_frames;
int unsigned flood_floods_done;
int unsigned flood_workers_done;
int unsigned flood_commands_checked[int unsigned];
int unsigned flood_writes_checked;
int unsigned flood_data_after_pings;
string flood_problems[$];

function automatic void flood_problem(string text);
  if (flood_problems.size() < 20) $display("multi_flood: %s", text);
  flood_problems.push_back(text);
endfunction

// Cut every byte queued on a connection into pieces of one size
function automatic void flood_cut(cw_tb_tcp_conn tcp, ref bit [31:0] cut_end);
  while (tcp.cuts.size() > 0 && !cw_tb_util::seq_lt(tcp.snd_una, tcp.cuts[0])) void'(tcp.cuts.pop_front());
  while (cw_tb_util::seq_lt(cut_end + 32'(flood_piece), tcp.send_end())) begin
    cut_end += 32'(flood_piece);
    tcp.cuts.push_back(cut_end);
  end
endfunction

// Wait for a task or the connection's pings, and give up below the initiator's timeout
task automatic flood_wait_task(cw_tb_iscsi_task entry, string what);
  for (int unsigned waited = 0; !entry.done; waited++) begin
    if (waited > flood_settle_limit) begin
      flood_problem($sformatf("%s ITT 0x%08x not done within %0d cycles", what, entry.itt,
                              flood_settle_limit));
      return;
    end
    @(posedge clk);
  end
endtask

task automatic flood_wait_pings(cw_top_link link);
  for (int unsigned waited = 0; flood_pings.open_on(link.conn.name) > 0; waited++) begin
    if (waited > flood_settle_limit) begin
      flood_problem($sformatf("%0d pings on %s neither answered nor refused within %0d cycles",
                              flood_pings.open_on(link.conn.name), link.conn.name,
                              flood_settle_limit));
      return;
    end
    @(posedge clk);
  end
endtask

// Wait until the connection has little stream left to send. A connection that sends nothing for
// the settle limit is reported and its flood ends.
task automatic flood_wait_backlog(cw_top_link link, ref bit [31:0] cut_end, output bit stalled);
  bit [31:0] last = link.tcp.snd_nxt;
  int unsigned idle = 0;
  stalled = 0;
  while (link.tcp.send_end() - link.tcp.snd_nxt > flood_backlog) begin
    if (flood_piece != 0) flood_cut(link.tcp, cut_end);
    idle = link.tcp.snd_nxt == last ? idle + 1 : 0;
    last = link.tcp.snd_nxt;
    if (idle > flood_settle_limit) begin
      flood_problem($sformatf("%s sent nothing for %0d cycles with %0d bytes queued",
                              link.conn.name, flood_settle_limit,
                              link.tcp.send_end() - link.tcp.snd_nxt));
      stalled = 1;
      return;
    end
    @(posedge clk);
  end
endtask

// Check a finished READ or WRITE against the flash model
function automatic void flood_check_task(cw_tb_iscsi_task entry);
  bytes_t flash;
  if (!entry.done) return;
  if (entry.status != 0)
    flood_problem($sformatf("ITT 0x%08x on %s ended with status 0x%02x", entry.itt,
                            entry.conn_name, entry.status));
  flash = flood_env.backend.read_flash(flood_env.layout.lun_namespace, entry.lba, entry.length);
  if (entry.is_read && entry.read_data != flash)
    flood_problem($sformatf("READ ITT 0x%08x on %s returned other data than the flash holds",
                            entry.itt, entry.conn_name));
  if (entry.is_write && entry.write_data != flash)
    flood_problem($sformatf("WRITE ITT 0x%08x on %s left other data in flash", entry.itt,
                            entry.conn_name));
endfunction

// Pings without data in full segments or in pieces
task automatic flood_nops(cw_top_link link);
  bytes_t none;
  bit [31:0] cut_end = link.tcp.send_end();
  bit stalled;
  for (int unsigned k = 0; k < flood_count; k++) begin
    flood_wait_backlog(link, cut_end, stalled);
    if (stalled) return;
    void'(link.session.ping(link.conn, none, 1));
    if (flood_piece != 0) flood_cut(link.tcp, cut_end);
  end

  // Keep cutting what is left until every ping is settled
  for (int unsigned waited = 0; flood_pings.open_on(link.conn.name) > 0; waited++) begin
    if (waited > flood_settle_limit) begin
      flood_problem($sformatf("%0d pings on %s neither answered nor refused within %0d cycles",
                              flood_pings.open_on(link.conn.name), link.conn.name,
                              flood_settle_limit));
      return;
    end
    if (flood_piece != 0) flood_cut(link.tcp, cut_end);
    @(posedge clk);
  end
endtask

// Pings with data while one unacknowledged echo keeps the ping area busy
task automatic flood_refused(cw_top_link link);
  bytes_t holder_data = cw_top_env::pattern_data(256, 1);
  bytes_t small_data = cw_top_env::pattern_data(4, 2);
  bytes_t none;
  cw_tb_iscsi_task holder;
  bit [31:0] cut_end = link.tcp.send_end();
  bit stalled;

  // Take the ping area
  link.conn.hold_exp_stat_sn = 1;
  link.conn.held_exp_stat_sn = link.conn.exp_stat_sn;
  holder = link.session.ping(link.conn, holder_data, 1);
  flood_wait_task(holder, "holding ping");
  if (!holder.done) return;

  // Send the refused pings
  for (int unsigned k = 0; k < flood_count; k++) begin
    flood_wait_backlog(link, cut_end, stalled);
    if (stalled) return;
    void'(link.session.ping(link.conn, small_data, 1));
  end
  flood_wait_pings(link);

  // Free the area with the newest ExpStatSN
  link.conn.hold_exp_stat_sn = 0;
  void'(link.session.ping(link.conn, none, 1));
  flood_wait_pings(link);
endtask

// WRITEs whose first Data-Out follows a burst of pings in the same segments. The connection
// stops reading while the R2T arrives, so the pings are queued first and the Data-Out that the
// R2T starts goes into the stream right behind them.
task automatic flood_write_rounds(cw_top_link link, int unsigned rounds);
  cw_tb_rng rng = new(flood_env.seed * 131 + 64'(link.index));
  cw_tb_iscsi_task entry;
  bytes_t data;
  bytes_t none;
  bit [31:0] pings_end;
  int unsigned r2t_bytes = ISCSI_BHS_BYTES + (link.conn.header_digest ? 4 : 0);
  int unsigned waited;
  for (int unsigned round = 0; round < rounds; round++) begin
    data = cw_top_env::pattern_data(512 * rng.range(1, 64), round * 17 + 3);
    link.conn.paused = 1;
    entry = link.session.write(link.conn, 0, 64'h80000 + 64'(link.index) * 64'h10000 + 64'(round) * 128,
                               data);

    // Wait for the R2T to sit unread in the initiator
    waited = 0;
    while (link.tcp.readable() < r2t_bytes && waited < flood_settle_limit) begin
      waited++;
      @(posedge clk);
    end
    if (link.tcp.readable() < r2t_bytes) begin
      flood_problem($sformatf("no R2T for the WRITE of round %0d within %0d cycles", round,
                              flood_settle_limit));
      link.conn.paused = 0;
      return;
    end

    // Queue the pings, then let the R2T in within the same cycle
    for (int unsigned k = 0; k < flood_count; k++) void'(link.session.ping(link.conn, none, 1));
    pings_end = link.tcp.send_end();
    link.conn.paused = 0;
    link.conn.service();
    if (link.tcp.send_end() != pings_end && !cw_tb_util::seq_lt(link.tcp.snd_nxt, pings_end))
      flood_problem($sformatf("round %0d: the pings left before the Data-Out was queued", round));
    else if (link.tcp.send_end() != pings_end) flood_data_after_pings++;
    else flood_problem($sformatf("round %0d: the R2T started no Data-Out", round));

    flood_wait_task(entry, "WRITE");
    flood_wait_pings(link);
    flood_check_task(entry);
    if (!entry.done || flood_pings.open_on(link.conn.name) > 0) return;
    flood_writes_checked++;
  end
endtask

task automatic flood_sender();
  cw_top_link link = flood_queue.pop_front();
  int unsigned rounds = 8;
  void'($value$plusargs("rounds=%d", rounds));
  case (flood_mode)
    "reject": flood_refused(link);
    "write": flood_write_rounds(link, rounds);
    default: flood_nops(link);
  endcase
  flood_floods_done++;
endtask

// READs and WRITEs with data checks on a connection outside the flood
task automatic flood_worker();
  cw_top_link link = flood_queue.pop_front();
  cw_tb_rng rng = new(flood_env.seed * 7919 + 64'(link.index));
  cw_tb_iscsi_task entry;
  bytes_t data;
  bit [63:0] lba;
  int unsigned step = 0;
  flood_commands_checked[link.index] = 0;
  while (flood_running) begin
    lba = 64'h400000 + 64'(link.index) * 64'h10000 + 64'(step % 64) * 64;
    data = cw_top_env::pattern_data(512 * rng.range(1, 32), step * 13 + link.index);
    entry = link.session.write(link.conn, 0, lba, data);
    flood_wait_task(entry, "WRITE");
    flood_check_task(entry);
    if (!entry.done) break;
    entry = link.session.read(link.conn, 0, lba, rng.range(1, 32));
    flood_wait_task(entry, "READ");
    flood_check_task(entry);
    if (!entry.done) break;
    flood_commands_checked[link.index] += 2;
    step++;
  end
  flood_workers_done++;
endtask

// Keep the MAC busy with 64-byte pure ACKs of the fed connections
task automatic flood_feeder();
  int unsigned next = 0;
  cw_top_link link;
  cw_tb_frame frame;
  while (flood_feeding) begin
    if (flood_env.mac_rx.backlog() < 2) begin
      link = flood_fed[next];
      frame = line_rate_frame(link.tcp, 0);
      flood_env.impairments.note("i2t", "duplicate", frame, cw_tb_impairment_log::describe(frame));
      flood_env.mac_rx.put(frame);
      flood_fed_frames++;
      next = next + 1 == flood_fed.size() ? 0 : next + 1;
    end
    @(posedge clk);
  end
endtask

// Floods of immediate requests on some connections while others run commands. The block must
// hold back each flooding connection through its window, so nothing is dropped or sent again.
task automatic scenario_flood();
  cw_top_env env;
  cw_tb_iscsi_params offer;
  flood_tap to_initiator;
  flood_tap to_target;
  int unsigned sizes[$];
  int unsigned flooders = 1;
  int unsigned flood_sessions = 1;
  int unsigned workers = 2;
  int unsigned fed = 0;
  int unsigned digests = 0;
  int unsigned need_zero = 0;
  int unsigned quiet = 30000;
  int unsigned persist = 0;
  int unsigned reopen_slack;
  flood_window_state state;
  bit [31:0] drops_before[DropReasonCount];
  bit [31:0] drops_after[DropReasonCount];
  bit [31:0] drops_final[DropReasonCount];
  bit [31:0] received_before;
  bit [31:0] received_after;
  bit [31:0] received_final;
  int unsigned timeouts_before[$];
  int unsigned fast_before[$];
  int unsigned retransmitted_before[$];
  int unsigned probes_before[$];
  int unsigned expected_refusals = 0;
  longint unsigned started;
  longint unsigned flood_cycles;
  string problems[$];

  flood_mode = "nops";
  flood_count = 1000;
  flood_backlog = 12000;
  flood_settle_limit = 600000;
  void'($value$plusargs("mode=%s", flood_mode));
  void'($value$plusargs("pings=%d", flood_count));
  void'($value$plusargs("flooders=%d", flooders));
  void'($value$plusargs("flood_sessions=%d", flood_sessions));
  void'($value$plusargs("workers=%d", workers));
  void'($value$plusargs("fed=%d", fed));
  void'($value$plusargs("digests=%d", digests));
  void'($value$plusargs("need_zero=%d", need_zero));
  void'($value$plusargs("settle=%d", flood_settle_limit));
  void'($value$plusargs("persist=%d", persist));
  flood_piece = flood_mode == "small" ? 10 : 0;
  if (flood_mode == "small") flood_backlog = 100;
  env = new("multi_flood", rx_if, tx_if, axi_if, apb_if);
  flood_env = env;

  // Without timestamps a pure ACK and a 10-byte segment fill 64-byte frames
  env.tcp_cfg.timestamps = 0;
  env.tcp_cfg.rto_min = 1000000;
  if (persist != 0) env.tcp_cfg.persist_min = persist;
  env.policy.digests = digests != 0;
  env.policy.max_recv_data_segment_length = 32768;
  env.board.allow_reject = 1;
  env.acks.defer_failures = 1;
  env.pcap_options.push_back("--allow-zero-window");
  env.pcap_options.push_back("--allow tcp.analysis.keep_alive");
  env.pcap_options.push_back("--allow tcp.analysis.keep_alive_ack");
  env.pcap_options.push_back("--walk-iscsi");
  env.pcap_options.push_back("--allow-message 'Reply header not zero'");
  offer = new();
  offer.header_digest = digests != 0 ? "CRC32C" : "None";
  offer.data_digest = digests != 0 ? "CRC32C" : "None";
  offer.max_recv_data_segment_length = 32768;
  if (flood_mode == "write") begin
    offer.immediate_data = 0;
    offer.initial_r2t = 1;
  end
  for (int unsigned s = 0; s < flood_sessions; s++) sizes.push_back(flooders / flood_sessions);
  for (int unsigned s = 0; s < fed; s++) sizes.push_back(1);
  if (workers != 0) sizes.push_back(workers);
  $display("multi_flood: seed %0d, %s with %0d pings on %0d connections in %0d sessions, %0d fed with 64-byte frames, %0d running commands, digests %0d",
           env.seed, flood_mode, flood_count, flooders, flood_sessions, fed, workers, digests);

  env.start();
  dump_at(env);
  reset_block(16, 1);
  env.fw.init();
  env.open_sessions(sizes, 0, 0, 0, 4, offer);
  flood_pings = new();
  flood_rates = new(env);
  foreach (env.groups[g]) begin
    env.groups[g].links[0].session.observers.push_back(flood_pings);
    env.groups[g].links[0].session.observers.push_back(flood_rates);
  end
  foreach (env.links[i])
  if (env.links[i].conn.header_digest != (digests != 0) || env.links[i].conn.data_digest != (digests != 0) ||
      env.links[i].tcp.ts_enabled)
    $fatal(1, "multi_flood: connection %0d has digests %0d/%0d and timestamps %0d",
           env.links[i].index, env.links[i].conn.header_digest, env.links[i].conn.data_digest,
           env.links[i].tcp.ts_enabled);

  // Put the window watch on both directions
  flood_windows = new();
  to_initiator = new(flood_windows, 1, env.to_initiator);
  env.acks.outbound.sink = to_initiator;
  to_target = new(flood_windows, 0, env.delay);
  env.to_target.sink = to_target;

  // Split the connections into flooders, fed ones and workers
  foreach (env.links[i]) begin
    if (i < flooders) flood_links.push_back(env.links[i]);
    else if (i < flooders + fed) flood_fed.push_back(env.links[i]);
    else flood_workers.push_back(env.links[i]);
  end

  // Start every connection with a READ and let every ACK settle
  foreach (env.links[i]) env.read_check(env.links[i], 64'h400 + 64'(i) * 16, 8);
  foreach (env.links[i]) env.links[i].session.wait_idle();
  repeat (20000) @(posedge clk);
  foreach (env.links[i]) begin
    timeouts_before.push_back(env.links[i].tcp.timeouts);
    fast_before.push_back(env.links[i].tcp.fast_retransmits);
    retransmitted_before.push_back(env.links[i].tcp.retransmitted_segments);
    probes_before.push_back(env.links[i].tcp.window_probes);
  end
  foreach (flood_links[i]) flood_windows.watch(flood_links[i].tcp);
  flood_windows.watching = 1;

  // Run the floods with frames back to back
  line_rate_counters(env, drops_before, received_before);
  while (!env.mac_rx.idle()) @(posedge clk);
  env.mac_rx.min_gap = 0;
  rate_busy_cycles = 0;
  rate_refused_cycles = 0;
  rate_monitor_on = 1;
  fork
    rate_monitor();
  join_none
  started = cw_tb_time::cycle;
  flood_running = 1;
  flood_feeding = fed != 0;
  if (fed != 0)
    fork
      flood_feeder();
    join_none
  flood_workers_done = 0;
  foreach (flood_workers[i]) flood_queue.push_back(flood_workers[i]);
  foreach (flood_workers[i]) begin
    fork
      flood_worker();
    join_none
  end
  repeat (2000) @(posedge clk);
  flood_floods_done = 0;
  foreach (flood_links[i]) flood_queue.push_back(flood_links[i]);
  foreach (flood_links[i]) begin
    fork
      flood_sender();
    join_none
  end
  while (flood_floods_done < flood_links.size()) @(posedge clk);
  flood_cycles = cw_tb_time::cycle - started;
  flood_running = 0;
  while (flood_workers_done < flood_workers.size()) @(posedge clk);
  flood_feeding = 0;
  rate_monitor_on = 0;
  while (!env.mac_rx.idle()) @(posedge clk);
  env.mac_rx.min_gap = 3;
  foreach (env.links[i]) env.links[i].tcp.cuts.delete();
  $display("multi_flood: %0d pings sent in %0d cycles, %0d answered, %0d refused, %0d Reject headers checked, %0d 64-byte frames fed, the MAC offered beats in %0d cycles, %0d refused",
           flood_pings.sent_pings, flood_cycles, flood_pings.echoes, flood_pings.rejects,
           flood_pings.headers_checked, flood_fed_frames, rate_busy_cycles, rate_refused_cycles);

  // Let the windows reopen once the answers have gone
  repeat (quiet) @(posedge clk);
  flood_windows.watching = 0;
  line_rate_counters(env, drops_after, received_after);

  // Nothing refused, dropped or sent again
  if (rate_refused_cycles != 0)
    problems.push_back($sformatf("tready low in %0d cycles", rate_refused_cycles));
  for (int reason = 0; reason < DropReasonCount; reason++) begin
    drop_reason_e kind = drop_reason_e'(reason);
    if (drops_after[reason] != drops_before[reason])
      problems.push_back($sformatf("%0d frames dropped with %s",
                                   drops_after[reason] - drops_before[reason], kind.name()));
  end
  foreach (env.links[i]) begin
    $display("multi_flood: connection %0d: %0d segments sent again, %0d fast retransmits, %0d timeouts, %0d window probes",
             env.links[i].index, env.links[i].tcp.retransmitted_segments - retransmitted_before[i],
             env.links[i].tcp.fast_retransmits - fast_before[i],
             env.links[i].tcp.timeouts - timeouts_before[i],
             env.links[i].tcp.window_probes - probes_before[i]);
    if (env.links[i].tcp.timeouts != timeouts_before[i] ||
        env.links[i].tcp.fast_retransmits != fast_before[i])
      problems.push_back($sformatf("connection %0d needed %0d retransmission timeouts and %0d fast retransmits",
                                   env.links[i].index, env.links[i].tcp.timeouts - timeouts_before[i],
                                   env.links[i].tcp.fast_retransmits - fast_before[i]));
  end

  // Windows of the flooding connections
  reopen_slack = 2 * env.links[0].tcp.send_mss();
  foreach (flood_windows.states[port]) begin
    state = flood_windows.states[port];
    $display("multi_flood: port %0d: window %0d at the start, least %0d, %0d now; closed %0d times (%0d zero windows, longest %0d cycles), reopened by %0d updates and %0d probe answers; %0d probes, %0d answered, longest wait %0d cycles",
             port, state.first_window, state.least_window, state.window, state.closings,
             state.zero_windows, state.longest_closed, state.updates, state.probe_openings,
             state.probes, state.probes_answered, state.longest_answer);
    if (state.probe_open) problems.push_back($sformatf("port %0d: the last window probe got no answer", port));
    if (state.window + reopen_slack < state.first_window)
      problems.push_back($sformatf("port %0d: the window is %0d after the flood, %0d before it", port,
                                   state.window, state.first_window));
    if (state.window == 0) problems.push_back($sformatf("port %0d: the window stays closed", port));
    if (need_zero != 0) begin
      if (state.closings == 0)
        problems.push_back($sformatf("port %0d: the window fell to %0d, never to zero", port,
                                     state.least_window));
      else if (state.updates == 0)
        problems.push_back($sformatf("port %0d: the window reopened only in answers to probes", port));
      if (state.closings != 0 && state.probes == 0)
        problems.push_back($sformatf("port %0d: the flood met the closed window without a probe", port));
    end
  end
  foreach (flood_windows.problems[i]) problems.push_back(flood_windows.problems[i]);

  // Answers, Rejects and the commands of the other connections
  if (flood_pings.open_pings() != 0)
    problems.push_back($sformatf("%0d pings neither answered nor refused", flood_pings.open_pings()));
  foreach (flood_rates.items[name]) begin
    if (flood_rates.items[name].expected == RateRefuse) expected_refusals++;
    if (!flood_rates.resolved(name)) problems.push_back($sformatf("%s neither answered nor refused", name));
  end
  if (flood_mode == "reject" && expected_refusals != flood_count * flooders)
    problems.push_back($sformatf("the model expects %0d refusals of %0d pings sent while the area was held",
                                 expected_refusals, flood_count * flooders));
  if (flood_mode != "reject" && expected_refusals != 0)
    problems.push_back($sformatf("the model expects %0d refusals in a run without a held area",
                                 expected_refusals));
  if (flood_mode == "reject" && flood_pings.headers_checked != flood_count * flooders)
    problems.push_back($sformatf("%0d Reject headers checked, %0d pings refused", flood_pings.headers_checked,
                                 flood_count * flooders));
  if (flood_mode == "write" && flood_data_after_pings == 0)
    problems.push_back("no Data-Out followed the pings in the stream");
  foreach (flood_workers[i])
  if (flood_commands_checked[flood_workers[i].index] == 0)
    problems.push_back($sformatf("connection %0d finished no command during the flood",
                                 flood_workers[i].index));
  foreach (flood_workers[i])
    $display("multi_flood: connection %0d checked %0d READs and WRITEs", flood_workers[i].index,
             flood_commands_checked[flood_workers[i].index]);
  if (flood_mode == "write") $display("multi_flood: %0d WRITEs behind pings checked", flood_writes_checked);
  foreach (flood_problems[i]) problems.push_back(flood_problems[i]);
  foreach (flood_pings.problems[i]) problems.push_back(flood_pings.problems[i]);
  foreach (flood_rates.problems[i]) problems.push_back(flood_rates.problems[i]);
  foreach (env.acks.failures[i]) problems.push_back(env.acks.failures[i]);

  // Stop here on a problem, since the READs below could wait on a stalled connection
  foreach (problems[i]) if (i < 20) $display("multi_flood: %s", problems[i]);
  if (problems.size() > 0)
    $fatal(1, "multi_flood: %0d problems, the first: %s", problems.size(), problems[0]);

  // Every connection serves a READ afterwards, without a further drop
  foreach (env.links[i]) env.read_check(env.links[i], 64'h800 + 64'(i) * 16, 8);
  line_rate_counters(env, drops_final, received_final);
  for (int reason = 0; reason < DropReasonCount; reason++) begin
    drop_reason_e kind = drop_reason_e'(reason);
    if (drops_final[reason] != drops_after[reason])
      problems.push_back($sformatf("%0d frames dropped with %s during the READs",
                                   drops_final[reason] - drops_after[reason], kind.name()));
  end

  foreach (problems[i]) if (i < 20) $display("multi_flood: %s", problems[i]);
  if (problems.size() > 0)
    $fatal(1, "multi_flood: %0d problems, the first: %s", problems.size(), problems[0]);
  $display("multi_flood: %0d frames received, no drop, every ping settled in order",
           received_after - received_before);
  env.finish();
endtask
