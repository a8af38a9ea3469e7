// Request floods with error recovery

// The pings of one flood and what came back for them, in wire order
class flood_watch extends cw_tb_iscsi_observer;
  string name;
  cw_tb_iscsi_session session;
  bit expect_refusal;
  int unsigned index_of[bit [31:0]];
  bit answered[bit [31:0]];
  bit refused[bit [31:0]];
  bit [31:0] echo_stat_sn[bit [31:0]];
  longint unsigned answer_arrival[bit [31:0]];
  bit [31:0] reject_at[bit [31:0]];
  int unsigned count;
  int unsigned answers;
  int unsigned refusals;
  int unsigned resends;
  int last_answered = -1;
  longint unsigned arrivals;
  string problems[$];

  // Logout Response on the flooding connection
  bit [31:0] logout_itt = ISCSI_RESERVED_TAG;
  bit logout_seen;
  longint unsigned logout_arrival;
  bit [31:0] logout_stat_sn;

  function new(string connection, cw_tb_iscsi_session owner, bit refusals_expected);
    name = connection;
    session = owner;
    expect_refusal = refusals_expected;
  endfunction

  function void problem(string text);
    if (problems.size() < 20) $display("erl_flood: %s: %s", name, text);
    problems.push_back(text);
  endfunction

  function void add(bit [31:0] itt);
    index_of[itt] = count;
    count++;
  endfunction

  function int unsigned resolved();
    return answers + refusals;
  endfunction

  // The ITT of the ping that a NOP-In or Reject answers
  static function bit [31:0] named_itt(cw_tb_iscsi_pdu pdu);
    if (pdu.opcode() == ISCSI_REJECT)
      return pdu.data.size() >= ISCSI_BHS_BYTES ? cw_tb_util::get32(pdu.data, 16) : ISCSI_RESERVED_TAG;
    return pdu.itt();
  endfunction

  virtual function void arrived(string connection, cw_tb_iscsi_pdu pdu);
    bit [31:0] itt;
    if (!pdu.header_digest_ok) return;
    if (pdu.opcode() != ISCSI_NOP_IN && pdu.opcode() != ISCSI_REJECT &&
        pdu.opcode() != ISCSI_LOGOUT_RSP)
      return;
    itt = named_itt(pdu);

    // No answer to a ping of this flood on another connection, before or after a drop
    if (connection != name) begin
      if (index_of.exists(itt))
        problem($sformatf("%s carries ping ITT 0x%08x of this flood: %s", connection, itt,
                          pdu.summary()));
      return;
    end
    arrivals++;

    if (pdu.opcode() == ISCSI_LOGOUT_RSP) begin
      if (pdu.itt() == logout_itt) begin
        logout_seen = 1;
        logout_arrival = arrivals;
        logout_stat_sn = pdu.stat_sn();
      end
      return;
    end
    if (!index_of.exists(itt)) return;

    // Reject sent again after a Status SNACK, with the StatSN it first had
    if (pdu.opcode() == ISCSI_REJECT && reject_at.exists(pdu.stat_sn())) begin
      if (reject_at[pdu.stat_sn()] != itt)
        problem($sformatf("Reject sent again with StatSN %0d carries ITT 0x%08x, first ITT 0x%08x",
                          pdu.stat_sn(), itt, reject_at[pdu.stat_sn()]));
      resends++;
      return;
    end
    if (answered.exists(itt) || refused.exists(itt))
      problem($sformatf("second answer to ping ITT 0x%08x: %s", itt, pdu.summary()));

    if (pdu.opcode() == ISCSI_NOP_IN) begin
      if (expect_refusal)
        problem($sformatf("ping ITT 0x%08x echoed while the ping area was held", itt));
      if (int'(index_of[itt]) < last_answered)
        problem($sformatf("ping %0d echoed after ping %0d", index_of[itt], last_answered));
      last_answered = index_of[itt];
      answered[itt] = 1;
      echo_stat_sn[itt] = pdu.stat_sn();
      answer_arrival[itt] = arrivals;
      answers++;
      return;
    end

    // Reject of reason 0x06 for a ping with data while the area is busy
    if (!expect_refusal || pdu.bhs[2] != REJECT_IMMEDIATE || !pdu.data[0][6] ||
        pdu.data[0][5:0] != ISCSI_NOP_OUT)
      problem($sformatf("Reject reason 0x%02x with opcode byte 0x%02x for ping ITT 0x%08x",
                        pdu.bhs[2], pdu.data[0], itt));
    refused[itt] = 1;
    reject_at[pdu.stat_sn()] = itt;
    answer_arrival[itt] = arrivals;
    refusals++;

    // Nothing more is owed for a refused ping
    session.pings.delete(itt);
  endfunction
endclass

// One connection's flood of immediate pings, kept ahead of the sender by a backlog
class flood_source;
  cw_top_link link;
  flood_watch watch;
  int unsigned total;
  int unsigned length;
  int unsigned salt;
  int unsigned backlog = 12000;
  int unsigned held_window;
  cw_tb_iscsi_task pings[$];
  int unsigned sent;
  bit stop;
  bit finished;
  bit held;
  bit held_seen;
  longint unsigned held_cycles;
  longint unsigned started_at;
  longint unsigned finished_at;
  int unsigned least_window = 32'hffff_ffff;
  int unsigned first_window;
  int unsigned probes_before;
  int unsigned abandoned;
endclass

flood_source flood_jobs[$];

// Make a flood on a connection, with a watch on its session
function automatic flood_source flood_new(cw_top_env env, cw_top_link link, int unsigned total,
                                          int unsigned length, bit refusals_expected,
                                          int unsigned salt);
  flood_source source = new();
  source.link = link;
  source.total = total;
  source.length = length;
  source.salt = salt;
  source.held_window = (1 << env.layout.reassembly_shift) * 3 / 4;
  source.watch = new(link.conn.name, link.session, refusals_expected);
  link.session.observers.push_back(source.watch);
  return source;
endfunction

// Send the pings and follow the window that the block advertises
task automatic flood_run(flood_source source);
  cw_tb_tcp_conn tcp = source.link.tcp;
  bytes_t data = cw_top_env::pattern_data(source.length, source.salt);
  source.started_at = cw_tb_time::cycle;
  source.probes_before = tcp.window_probes;
  source.first_window = tcp.snd_wnd;
  if (source.first_window <= source.held_window)
    $fatal(1, "erl_flood: connection %0d starts with a window of %0d, at or below the held mark %0d",
           source.link.index, source.first_window, source.held_window);
  while (!source.stop) begin
    if (source.sent < source.total && tcp.send_end() - tcp.snd_nxt < source.backlog)
      for (int k = 0; k < 16 && source.sent < source.total; k++) begin
        cw_tb_iscsi_task entry = source.link.session.ping(source.link.conn, data, 1);
        source.watch.add(entry.itt);
        source.pings.push_back(entry);
        source.sent++;
      end
    if (tcp.snd_wnd < source.least_window) source.least_window = tcp.snd_wnd;
    source.held = tcp.snd_wnd <= source.held_window;
    if (source.held) begin
      source.held_seen = 1;
      source.held_cycles++;
    end
    if (source.sent == source.total && source.watch.resolved() == source.total) break;
    @(posedge clk);
  end
  source.finished = 1;
  source.finished_at = cw_tb_time::cycle;
endtask

task automatic flood_worker();
  flood_source source = flood_jobs.pop_front();
  flood_run(source);
endtask

task automatic flood_start(flood_source source);
  flood_jobs.push_back(source);
  fork
    flood_worker();
  join_none
endtask

function automatic string flood_text(flood_source source);
  return $sformatf(
      "%0d of %0d pings sent, %0d echoed, %0d refused, window %0d at the start and at least %0d, %0d cycles held back, %0d window probes",
      source.sent, source.total, source.watch.answers, source.watch.refusals, source.first_window,
      source.least_window,
      source.held_cycles, source.link.tcp.window_probes - source.probes_before);
endfunction

// Wait until the block holds the flood back in DRAM, which shows as an advertised window of a
// quarter of the reassembly area or more below its full size
task automatic flood_wait_held(cw_top_env env, flood_source source, longint unsigned timeout);
  for (longint unsigned waited = 0; !source.held; waited++) begin
    if (waited > timeout || source.finished)
      $fatal(1, "%s: the flood on connection %0d was never held back within %0d cycles: %s",
             env.name, source.link.index, waited, flood_text(source));
    @(posedge clk);
  end
  $display("%s: flood on connection %0d held back after %0d cycles: %s", env.name,
           source.link.index, cw_tb_time::cycle - source.started_at, flood_text(source));
endtask

task automatic flood_wait_done(cw_top_env env, flood_source source, longint unsigned timeout);
  for (longint unsigned waited = 0; !source.finished; waited++) begin
    if (waited > timeout)
      $fatal(1, "%s: the flood on connection %0d did not end within %0d cycles: %s", env.name,
             source.link.index, timeout, flood_text(source));
    @(posedge clk);
  end
  $display("%s: flood on connection %0d ended in %0d cycles: %s", env.name, source.link.index,
           source.finished_at - source.started_at, flood_text(source));
endtask

// Stop a flood whose connection goes down, and forget the pings it left unanswered
function automatic void flood_abandon(flood_source source);
  source.stop = 1;
  foreach (source.pings[i])
  if (!source.pings[i].done && !source.watch.refused.exists(source.pings[i].itt)) begin
    source.link.session.pings.delete(source.pings[i].itt);
    source.abandoned++;
  end
endfunction

// Read the drop counters and name every one that moved
task automatic flood_check_drops(cw_top_env env, string when, ref string problems[$]);
  bit [31:0] value;
  for (int reason = 0; reason < DropReasonCount; reason++) begin
    drop_reason_e kind = drop_reason_e'(reason);
    env.apb.read(RegStatBase + 16'(4 * reason), value);
    if (value != 0) problems.push_back($sformatf("%0d frames dropped as %s %s", value, kind.name(), when));
  end
endtask

// No initiator connection needed a retransmission
function automatic void flood_check_senders(cw_tb_tcp_conn tcps[$], ref string problems[$]);
  foreach (tcps[i])
  if (tcps[i].timeouts != 0 || tcps[i].retransmitted_segments != 0)
    problems.push_back($sformatf("initiator port %0d retransmitted %0d segments after %0d timeouts",
                                 tcps[i].local_port, tcps[i].retransmitted_segments,
                                 tcps[i].timeouts));
endfunction

// Every ping answered as expected, or given up with its connection
function automatic void flood_check_source(flood_source source, ref string problems[$]);
  foreach (source.watch.problems[i]) problems.push_back(source.watch.problems[i]);
  if (source.abandoned == 0 && source.watch.resolved() != source.total)
    problems.push_back($sformatf("%s: %0d of %0d pings answered or refused", source.watch.name,
                                 source.watch.resolved(), source.total));
  if (source.watch.expect_refusal && source.watch.answers != 0)
    problems.push_back($sformatf("%s: %0d pings echoed while the ping area was held",
                                 source.watch.name, source.watch.answers));
  if (!source.watch.expect_refusal && source.watch.refusals != 0)
    problems.push_back($sformatf("%s: %0d pings without data refused", source.watch.name,
                                 source.watch.refusals));
endfunction

task automatic flood_verdict(cw_top_env env, ref string problems[$]);
  foreach (env.acks.failures[i]) problems.push_back(env.acks.failures[i]);
  foreach (problems[i]) if (i < 20) $display("%s: %s", env.name, problems[i]);
  if (problems.size() > 0)
    $fatal(1, "%s: %0d problems, the first: %s", env.name, problems.size(), problems[0]);
endtask

// Settings common to the floods
task automatic flood_setup(cw_top_env env);
  env.tcp_cfg.rto_min = 1000000;
  env.acks.defer_failures = 1;
  env.pcap_options.push_back("--allow tcp.analysis.keep_alive");
  env.pcap_options.push_back("--allow tcp.analysis.keep_alive_ack");
  env.pcap_options.push_back("--allow tcp.analysis.zero_window");
  env.pcap_options.push_back("--allow tcp.analysis.zero_window_probe");
  env.pcap_options.push_back("--allow tcp.analysis.zero_window_probe_ack");
  env.pcap_options.push_back("--allow tcp.analysis.window_full");
  env.pcap_options.push_back("--walk-iscsi");
endtask

// An ERL 2 connection floods pings while a READ waits at the backend. Firmware drops the
// connection while the block holds the flood's bytes, the initiator reinstates it and reassigns
// the READ, and the new connection floods again. Nothing of the old flood may come back.
task automatic scenario_flood_drop();
  cw_top_env env;
  cw_tb_iscsi_params params;
  cw_top_link link;
  cw_top_link relink;
  cw_tb_iscsi_erl erl;
  cw_tb_iscsi_erl rerl;
  erl_watch watch;
  cw_tb_iscsi_task entry;
  flood_source first;
  flood_source second;
  cw_tb_tcp_conn tcps[$];
  string problems[$];
  int unsigned total = 3000;
  bit [63:0] lba = 64'h6000;

  void'($value$plusargs("pings=%d", total));
  erl_start("erl_flood_drop", env, params);
  flood_setup(env);
  env.tcp_cfg.allow_reset = 1;
  erl_open(env, params, link, erl, watch);
  if (link.params.error_recovery_level != 2) $fatal(1, "%s: needs ERL 2", env.name);
  env.read_check(link, 64'h100, 8);
  repeat (20000) @(posedge clk);

  // A READ that the backend holds past the drop
  env.backend.min_latency = 400000;
  env.backend.max_latency = 400000;
  entry = link.session.read(link.conn, 0, lba, 64);

  // Flood and drop while the block holds the bytes
  first = flood_new(env, link, total, 0, 0, 11);
  env.mac_rx.min_gap = 0;
  flood_start(first);
  flood_wait_held(env, first, 300000);
  if (entry.done) $fatal(1, "%s: the READ ended before the drop", env.name);
  flood_check_drops(env, "before the drop", problems);

  // The initiator stops reading before the drop, so no echo arrives for a ping it forgets
  first.stop = 1;
  link.conn.paused = 1;
  erl_drop(env, link, erl);
  flood_abandon(first);
  $display("%s: connection %0d dropped with %0d pings unanswered: %s", env.name, link.index,
           first.abandoned, flood_text(first));
  if (first.abandoned == 0) problems.push_back("no ping of the flood was waiting at the drop");
  tcps.push_back(link.tcp);

  // Reinstate, reassign the READ and flood the new connection
  erl_reinstate(env, link, relink, rerl);
  erl_reassign(env, erl, rerl, 1);
  second = flood_new(env, relink, total / 2, 0, 0, 12);
  flood_start(second);
  erl_wait(env, rerl, entry, 2000000, "READ after reassignment");
  erl_expect_read(env, entry, "reassigned READ");
  flood_wait_done(env, second, 4000000);
  env.mac_rx.min_gap = 3;
  env.backend.min_latency = 100;
  env.backend.max_latency = 400;
  $display("%s: READ finished on the new connection, which echoed its own flood", env.name);

  // The connection serves a READ afterwards
  env.read_check(relink, 64'h7000, 16);
  tcps.push_back(relink.tcp);
  foreach (first.watch.problems[i]) problems.push_back(first.watch.problems[i]);
  flood_check_source(second, problems);
  flood_check_drops(env, "by the end", problems);
  flood_check_senders(tcps, problems);
  flood_verdict(env, problems);
  erl_finish(env, rerl);
endtask

// One connection of a two-connection session floods pings and sends a Logout Request behind
// them in its stream. The Logout Response must follow every echo. The other connection is
// served meanwhile and afterwards.
task automatic scenario_flood_logout();
  cw_top_env env;
  cw_tb_iscsi_params params;
  int unsigned sizes[$] = '{2};
  cw_top_session group;
  cw_top_link link;
  cw_top_link other;
  cw_tb_iscsi_task logout;
  cw_tb_iscsi_task beside;
  flood_source flood;
  cw_tb_tcp_conn tcps[$];
  string problems[$];
  int unsigned total = 2000;
  bit [31:0] last_echo = 0;
  bit echo_seen = 0;
  longint unsigned last_arrival = 0;

  void'($value$plusargs("pings=%d", total));
  erl_start("erl_flood_logout", env, params);
  flood_setup(env);
  env.open_sessions(sizes, 0, 0, 0, 1, params);
  group = env.groups[0];
  link = group.links[0];
  other = group.links[1];
  foreach (group.links[i]) env.read_check(group.links[i], 64'(64'h100 + i * 64), 8);
  repeat (20000) @(posedge clk);

  // Flood, with a READ on the other connection meanwhile, then the Logout
  flood = flood_new(env, link, total, 0, 0, 21);
  env.mac_rx.min_gap = 0;
  flood_start(flood);
  beside = other.session.read(other.conn, 0, 64'h800, 64);
  for (int waited = 0; flood.sent < total; waited++) begin
    if (waited > 2000000) $fatal(1, "%s: the flood was not sent: %s", env.name, flood_text(flood));
    @(posedge clk);
  end
  logout = link.session.logout(link.conn, 7'd1, 0);
  flood.watch.logout_itt = logout.itt;
  $display("%s: Logout Request ITT 0x%08x sent behind %0d pings", env.name, logout.itt, total);
  other.session.wait_done(beside, 2000000);
  erl_expect_read(env, beside, "READ beside the flood");
  link.session.wait_done(logout, 4000000);
  if (logout.response != 0) problems.push_back($sformatf("Logout Response %0d", logout.response));
  flood_wait_done(env, flood, 400000);
  env.mac_rx.min_gap = 3;

  // The Logout Response follows every echo in arrival and in StatSN
  foreach (flood.watch.echo_stat_sn[itt]) begin
    if (!echo_seen || cw_tb_util::seq_lt(last_echo, flood.watch.echo_stat_sn[itt]))
      last_echo = flood.watch.echo_stat_sn[itt];
    echo_seen = 1;
    if (flood.watch.answer_arrival[itt] > last_arrival) last_arrival = flood.watch.answer_arrival[itt];
  end
  if (!flood.watch.logout_seen) problems.push_back("no Logout Response arrived on the connection");
  else begin
    if (flood.watch.logout_arrival < last_arrival)
      problems.push_back($sformatf("Logout Response arrived %0d PDUs before the last echo",
                                   last_arrival - flood.watch.logout_arrival));
    if (flood.watch.logout_stat_sn != last_echo + 1)
      problems.push_back($sformatf("Logout Response has StatSN %0d, the last echo %0d",
                                   flood.watch.logout_stat_sn, last_echo));
    $display("%s: Logout Response with StatSN %0d after %0d echoes, the last with StatSN %0d",
             env.name, flood.watch.logout_stat_sn, flood.watch.answers, last_echo);
  end

  // The initiator closes the connection, which needs every held byte taken
  link.tcp.close();
  for (int waited = 0; !(link.tcp.fin_acked && link.tcp.fin_received); waited++) begin
    if (waited > 400000) $fatal(1, "%s: the logged-out connection did not close", env.name);
    @(posedge clk);
  end
  $display("%s: logged-out connection closed on both sides", env.name);

  env.read_check(other, 64'h900, 16);
  tcps.push_back(link.tcp);
  tcps.push_back(other.tcp);
  flood_check_source(flood, problems);
  flood_check_drops(env, "by the end", problems);
  flood_check_senders(tcps, problems);
  flood_verdict(env, problems);
  erl_finish(env, null);
endtask

// At ERL 1 a ping with data holds the ping area, because the initiator keeps its ExpStatSN
// below the echo. A flood of pings with data is refused with Rejects, one of which the initiator
// loses and asks for with a Status SNACK. After the flood a Status SNACK asks for a run of the
// Rejects again. Each comes back with its first StatSN and the header it first carried.
task automatic scenario_flood_snack();
  cw_top_env env;
  cw_tb_iscsi_params params;
  cw_top_link link;
  cw_tb_iscsi_erl erl;
  erl_watch watch;
  cw_tb_iscsi_task holder;
  cw_tb_iscsi_task entry;
  flood_source flood;
  cw_tb_tcp_conn tcps[$];
  bytes_t data;
  bytes_t none;
  string problems[$];
  int unsigned total = 480;
  int unsigned length = 8;
  int unsigned run = 8;
  int unsigned resends;
  bit [31:0] first_stat_sn;
  bit found = 0;

  void'($value$plusargs("pings=%d", total));
  void'($value$plusargs("length=%d", length));
  erl_start("erl_flood_snack", env, params);
  flood_setup(env);
  env.board.allow_reject = 1;
  erl_open(env, params, link, erl, watch);
  if (link.params.error_recovery_level != 1) $fatal(1, "%s: needs ERL 1", env.name);
  env.read_check(link, 64'h100, 8);
  repeat (20000) @(posedge clk);

  // Take the ping area with a ping whose echo the initiator does not acknowledge
  link.conn.hold_exp_stat_sn = 1;
  link.conn.held_exp_stat_sn = link.conn.exp_stat_sn;
  data = cw_top_env::pattern_data(256, 31);
  holder = link.session.ping(link.conn, data, 1);
  erl_wait_ping(env, holder, 200000, "ping that holds the area");

  // Flood, losing one Reject inside the initiator
  erl.lose_opcode = ISCSI_REJECT;
  erl.lose_skip = total * 3 / 4;
  erl.lose_count = 1;
  flood = flood_new(env, link, total, length, 1, 32);
  env.mac_rx.min_gap = 0;
  flood_start(flood);
  flood_wait_done(env, flood, 2000000);
  env.mac_rx.min_gap = 3;
  for (int waited = 0; !erl.idle(); waited++) begin
    if (waited > 400000) $fatal(1, "%s: the lost Reject was not sent again: %s", env.name, erl.summary());
    @(posedge clk);
  end
  if (erl.lost != 1 || erl.status_snacks != 1 || flood.watch.resends != 1)
    problems.push_back($sformatf("lost Reject: %0d sent again, %s", flood.watch.resends, erl.summary()));
  $display("%s: every ping refused, the lost Reject sent again: %s", env.name, erl.summary());

  // Ask for a run of Rejects near the end of the flood again
  foreach (flood.watch.reject_at[number])
    if (flood.watch.index_of[flood.watch.reject_at[number]] == total - 5 * run) begin
      first_stat_sn = number;
      found = 1;
    end
  if (!found) $fatal(1, "%s: no Reject found for ping %0d", env.name, total - 5 * run);
  resends = flood.watch.resends;
  link.session.snack(link.conn, 4'd1, ISCSI_RESERVED_TAG, ISCSI_RESERVED_TAG, first_stat_sn, run);
  for (int waited = 0; flood.watch.resends < resends + run; waited++) begin
    if (waited > 400000)
      $fatal(1, "%s: %0d of %0d Rejects sent again after the Status SNACK from StatSN %0d", env.name,
             flood.watch.resends - resends, run, first_stat_sn);
    @(posedge clk);
  end
  $display("%s: Status SNACK from StatSN %0d answered by %0d Rejects with their first StatSN and header",
           env.name, first_stat_sn, run);

  // Acknowledge everything, and the area takes a ping with data again
  link.conn.hold_exp_stat_sn = 0;
  entry = link.session.ping(link.conn, none, 1);
  erl_wait_ping(env, entry, 200000, "ping that acknowledges the Rejects");
  entry = link.session.ping(link.conn, data, 1);
  erl_wait_ping(env, entry, 200000, "ping with data after the flood");
  env.read_check(link, 64'h200, 16);
  repeat (2000) @(posedge clk);
  if (flood.watch.resends != resends + run)
    problems.push_back($sformatf("%0d Rejects sent again for a Status SNACK of %0d",
                                 flood.watch.resends - resends, run));
  tcps.push_back(link.tcp);
  flood_check_source(flood, problems);
  flood_check_drops(env, "by the end", problems);
  flood_check_senders(tcps, problems);
  flood_verdict(env, problems);
  env.check_statistics();
  erl_finish(env, erl);
endtask

// Both connections of one session flood pings while a READ of each waits at the backend, and
// firmware aborts the session while the block holds both floods. A second session of two
// connections is served throughout.
task automatic scenario_flood_session_abort();
  cw_top_env env;
  cw_tb_iscsi_params params;
  int unsigned sizes[$] = '{2, 2};
  cw_top_session aborted;
  cw_top_session kept;
  cw_tb_iscsi_task open[$];
  cw_tb_iscsi_task served[$];
  flood_source floods[$];
  cw_tb_tcp_conn tcps[$];
  int unsigned after_reset[$];
  int unsigned left;
  int unsigned events_before;
  string problems[$];
  int unsigned total = 8000;
  bytes_t data;

  void'($value$plusargs("pings=%d", total));
  erl_start("erl_flood_session_abort", env, params);
  flood_setup(env);
  env.tcp_cfg.allow_reset = 1;
  env.open_sessions(sizes, 0, 0, 0, 1, params);
  aborted = env.groups[0];
  kept = env.groups[1];
  foreach (env.links[i]) env.read_check(env.links[i], 64'(64'h100 + i * 64), 8);
  repeat (20000) @(posedge clk);

  // READs that the backend holds, then a flood on each connection of the first session
  env.backend.min_latency = 400000;
  env.backend.max_latency = 400000;
  foreach (aborted.links[i])
    open.push_back(aborted.links[i].session.read(aborted.links[i].conn, 0, 64'(64'h400 + i * 64), 32));
  repeat (2000) @(posedge clk);
  env.backend.min_latency = 100;
  env.backend.max_latency = 400;
  env.mac_rx.min_gap = 0;
  foreach (aborted.links[i]) begin
    floods.push_back(flood_new(env, aborted.links[i], total, 0, 0, 41 + i));
    flood_start(floods[i]);
  end

  // The other session is served while both floods are held back
  foreach (kept.links[i])
    served.push_back(kept.links[i].session.read(kept.links[i].conn, 0, 64'(64'h600 + i * 64), 32));
  for (int waited = 0; !(floods[0].held && floods[1].held); waited++) begin
    if (waited > 300000 || floods[0].finished || floods[1].finished)
      $fatal(1, "%s: the floods were not held back together: %s; %s", env.name, flood_text(floods[0]),
             flood_text(floods[1]));
    @(posedge clk);
  end
  foreach (floods[i])
    $display("%s: connection %0d held back: %s", env.name, aborted.links[i].index,
             flood_text(floods[i]));
  foreach (served[i]) begin
    kept.links[0].session.wait_done(served[i], 1000000);
    erl_expect_read(env, served[i], "READ of the other session during the floods");
  end
  foreach (open[i]) if (open[i].done) $fatal(1, "%s: a READ of the aborted session ended early", env.name);
  flood_check_drops(env, "before the abort", problems);

  // Abort while both are held, with the initiator no longer reading either connection
  foreach (aborted.links[i]) begin
    env.allowed_events[$sformatf("%0d:%s", aborted.links[i].index, "EVT_DROPPED")] = 1;
    env.pcap_options.push_back($sformatf("--allow-reset %0d", aborted.links[i].port));
    floods[i].stop = 1;
    aborted.links[i].conn.paused = 1;
  end
  events_before = env.fw.events.size();
  env.fw.erl_command(3'd5, 0, 0, aborted.index);
  foreach (aborted.links[i]) begin
    cw_top_link link = aborted.links[i];
    for (int waited = 0; !link.tcp.reset_received || !env.fw.conns.exists(link.index) ||
         !env.fw.conns[link.index].down; waited++) begin
      if (waited > 400000) $fatal(1, "%s: connection %0d not reset and reported down", env.name, link.index);
      @(posedge clk);
    end
    after_reset.push_back(link.tcp.segments_after_close);
    tcps.push_back(link.tcp);
  end
  foreach (floods[i]) flood_abandon(floods[i]);
  foreach (floods[i])
    $display("%s: connection %0d reset with %0d pings unanswered", env.name,
             aborted.links[i].index, floods[i].abandoned);

  // The initiator gives up the session, and the other one goes on
  foreach (aborted.links[i]) env.board.forget_conn(aborted.links[i].conn.name);
  foreach (open[i]) aborted.links[0].session.tasks.delete(open[i].itt);
  env.mac_rx.min_gap = 3;
  foreach (kept.links[i]) begin
    data = cw_top_env::pattern_data(8192, 90 + i);
    env.write_check(kept.links[i], 64'(64'h700 + i * 64), data);
    env.read_check(kept.links[i], 64'(64'h700 + i * 64), 16);
  end

  // Every task of the aborted session ends, and only its connections went down
  for (int waited = 0; ; waited += 1000) begin
    abort_open_tasks(env, aborted.index, left);
    if (left == 0) break;
    if (waited > 800000)
      $fatal(1, "%s: %0d tasks of session %0d still in the task table", env.name, left, aborted.index);
    repeat (1000) @(posedge clk);
  end
  foreach (aborted.links[i]) begin
    int unsigned drops = 0;
    for (int k = events_before; k < env.fw.events.size(); k++)
      if (int'(env.fw.events[k].conn) == aborted.links[i].index && env.fw.events[k].kind == EVT_DROPPED)
        drops++;
    if (drops != 1)
      problems.push_back($sformatf("%0d EVT_DROPPED on connection %0d", drops, aborted.links[i].index));
    if (aborted.links[i].tcp.segments_after_close != after_reset[i])
      problems.push_back($sformatf("%0d segments on connection %0d after its reset",
                                   aborted.links[i].tcp.segments_after_close - after_reset[i],
                                   aborted.links[i].index));
    foreach (floods[i].watch.problems[k]) problems.push_back(floods[i].watch.problems[k]);
  end
  foreach (kept.links[i]) begin
    if (kept.links[i].tcp.reset_received || env.fw.conns[kept.links[i].index].down)
      problems.push_back($sformatf("connection %0d of the other session went down", kept.links[i].index));
    tcps.push_back(kept.links[i].tcp);
  end
  flood_check_drops(env, "by the end", problems);
  flood_check_senders(tcps, problems);
  flood_verdict(env, problems);
  $display("%s: session %0d aborted with both floods held, session %0d served throughout", env.name,
           aborted.index, kept.index);
  erl_finish(env, null);
endtask

// With both digests on at ERL 1, a WRITE's solicited Data-Out inside a flood of pings fails its
// data digest. The block rejects it and asks for the range again with a recovery R2T, and every
// ping is echoed.
task automatic scenario_flood_digest();
  cw_top_env env;
  cw_tb_iscsi_params params;
  cw_top_link link;
  cw_tb_iscsi_erl erl;
  erl_watch watch;
  cw_tb_iscsi_task entry;
  flood_source flood;
  cw_tb_tcp_conn tcps[$];
  bytes_t data;
  string problems[$];
  int unsigned leading = 500;
  int unsigned trailing = 1000;
  int unsigned sent_at_spoil;
  bit [63:0] lba = 64'h3000;

  void'($value$plusargs("leading=%d", leading));
  void'($value$plusargs("trailing=%d", trailing));
  erl_start("erl_flood_digest", env, params);
  flood_setup(env);
  erl_open(env, params, link, erl, watch);
  if (!link.conn.header_digest || !link.conn.data_digest || link.params.error_recovery_level != 1 ||
      link.params.immediate_data || !link.params.initial_r2t)
    $fatal(1, "%s: needs both digests, ERL 1 and solicited data only", env.name);
  env.read_check(link, 64'h100, 8);
  repeat (20000) @(posedge clk);

  // Start the flood, then the WRITE whose first solicited Data-Out is spoiled. The flood goes
  // on until a given number of pings follow the Data-Out.
  flood = flood_new(env, link, 32'h7fff_ffff, 0, 0, 51);
  env.mac_rx.min_gap = 0;
  flood_start(flood);
  for (int waited = 0; flood.sent < leading; waited++) begin
    if (waited > 2000000) $fatal(1, "%s: the flood was not sent: %s", env.name, flood_text(flood));
    @(posedge clk);
  end
  data = cw_top_env::pattern_data(16384, 52);
  env.digests.corrupt_ppm = 1000000;
  entry = link.session.write(link.conn, 0, lba, data);
  for (int waited = 0; env.digests.injected == 0; waited++) begin
    if (waited > 2000000) $fatal(1, "%s: no Data-Out was spoiled: %s", env.name, flood_text(flood));
    @(posedge clk);
  end
  env.digests.corrupt_ppm = 0;
  sent_at_spoil = flood.sent;
  flood.total = sent_at_spoil + trailing;
  $display("%s: Data-Out spoiled behind %0d pings, %0d of them answered, %0d more to follow",
           env.name, sent_at_spoil, flood.watch.answers, trailing);
  if (flood.watch.resolved() >= sent_at_spoil)
    problems.push_back($sformatf("every ping ahead of the spoiled Data-Out was answered before it left (%0d)",
                                 sent_at_spoil));
  erl_wait(env, erl, entry, 4000000, "WRITE with a spoiled Data-Out inside the flood");
  flood_wait_done(env, flood, 4000000);
  env.mac_rx.min_gap = 3;

  // One Reject for the Data-Out and a recovery R2T, and the data in flash
  if (watch.rejects.size() != 1 || watch.rejects[0].bhs[2] != REJECT_DATA_DIGEST)
    problems.push_back($sformatf("%0d Rejects, expected one with reason 0x%02x", watch.rejects.size(),
                                 REJECT_DATA_DIGEST));
  if (entry.status != 0 || entry.r2t_count < 2)
    problems.push_back($sformatf("WRITE ended with status 0x%02x after %0d R2Ts", entry.status,
                                 entry.r2t_count));
  erl_expect_flash(env, lba, data, "WRITE with a spoiled Data-Out inside the flood");
  $display("%s: WRITE recovered with %0d R2Ts, every ping echoed", env.name, entry.r2t_count);

  env.read_check(link, lba, 32);
  tcps.push_back(link.tcp);
  flood_check_source(flood, problems);
  flood_check_drops(env, "by the end", problems);
  flood_check_senders(tcps, problems);
  flood_verdict(env, problems);
  env.check_statistics();
  erl_finish(env, erl);
endtask
