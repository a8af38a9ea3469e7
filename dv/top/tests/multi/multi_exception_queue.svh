// Commands against a full exception queue

// Hold the final login of one connection until the run lets it go
class exception_hold_hook extends cw_top_fw_login_hook;
  cw_top_fw fw;
  int unsigned conn_index;
  bit held;
  bit let_go;
  longint unsigned held_at;
  int unsigned queued;

  virtual task before_update(cw_top_fw_conn conn);
    if (held || conn.index != conn_index) return;
    held = 1;
    held_at = cw_tb_time::cycle;
    $display("multi_exception_queue: final login of connection %0d popped and held at cycle %0d",
             conn.index, held_at);
    while (!let_go) @(posedge fw.apb.vif.clk);
    fw.queued_exceptions(queued);
    $display("multi_exception_queue: configuration of connection %0d written from cycle %0d with %0d records queued",
             conn.index, cw_tb_time::cycle, queued);
  endtask
endclass

// Firmware's exception loop for these runs, apart from the event loop of the model, so events
// are served while a record is held
bit exception_popping = 1;
int unsigned exception_popped;
int unsigned exception_talks_done;
int unsigned exception_rounds_done;
int unsigned exception_full;
bit exception_filled;
bit exception_keep_tmf;
exception_record_t exception_kept[$];
cw_top_link exception_talkers[$];

// Take the head record out of the queue
task automatic exception_pop(cw_top_env env, output exception_record_t record);
  bit [511:0] raw;
  bit [31:0] value;
  for (int word = 0; word < 16; word++) begin
    env.apb.read(16'(RegExqData + 4 * word), value);
    raw[32*word+:32] = value;
  end
  env.apb.write(RegExqPop, 32'h1);
  record = env.fw.decode_record(raw);
  env.fw.records.push_back(record);
  env.fw.exceptions++;
  exception_popped++;
endtask

// Answer one record as the firmware model does
task automatic exception_dispatch(cw_top_env env, exception_record_t record);
  case (record.kind)
    EXC_UNMATCHED: env.fw.handle_unmatched(record);
    EXC_LOGIN: env.fw.handle_login(record);
    EXC_TEXT: env.fw.handle_text(record);
    EXC_LOGOUT: env.fw.handle_logout(record);
    EXC_TMF: env.fw.handle_tmf(record);
    EXC_SCSI_CMD: env.fw.handle_scsi(record);
    default: $fatal(1, "multi_exception_queue: record %s on connection %0d", record.kind.name(),
                    record.conn);
  endcase
endtask

// Pop and answer records while the run allows it
task automatic exception_loop(cw_top_env env);
  forever begin
    bit [31:0] status;
    exception_record_t record;
    repeat (50) @(posedge clk);
    if (!exception_popping) continue;
    env.apb.read(RegExqStatus, status);
    if (cw_top_regs::queue_count(status) == 0) continue;
    exception_pop(env, record);
    if (record.kind == EXC_TMF && exception_keep_tmf) begin
      exception_kept.push_back(record);
      exception_keep_tmf = 0;
      continue;
    end
    exception_dispatch(env, record);
  end
endtask

// Text exchanges on one connection, one at a time
task automatic exception_talk(cw_top_link link, int unsigned rounds);
  for (int unsigned round = 0; round < rounds; round++) begin
    string keys[$];
    string answer[string];
    keys.push_back("SendTargets=All");
    link.session.text(link.conn, keys, answer, 6000000);
    if (!answer.exists("TargetName"))
      $fatal(1, "multi_exception_queue: Text Response on port %0d without TargetName", link.port);
    exception_rounds_done++;
  end
  exception_talks_done++;
endtask

task automatic exception_talk_worker(int unsigned rounds);
  cw_top_link link = exception_talkers.pop_front();
  exception_talk(link, rounds);
endtask

// Records queued now
task automatic exception_queued(cw_top_env env, output int unsigned count);
  bit [31:0] status;
  env.apb.read(RegExqStatus, status);
  count = cw_top_regs::queue_count(status);
endtask

// Fail unless the queue still holds as many records as when it filled
task automatic exception_expect_full(cw_top_env env, string step);
  int unsigned count;
  if (!exception_filled) return;
  exception_queued(env, count);
  if (count != exception_full)
    $fatal(1, "multi_exception_queue: %0d records queued %s, the queue must stay full", count,
           step);
endtask

// Write RegErlCmd kind 1 for a connection, again while it is refused, within a bound
task automatic exception_drop(cw_top_env env, int unsigned conn, longint unsigned bound,
                              output longint unsigned waited);
  bit [31:0] unused;
  bit refused;
  longint unsigned started = cw_tb_time::cycle;
  int unsigned refusals = 0;
  forever begin
    env.apb.access(1, cw_fw_pkg::RegErlCmd,
                   (32'(conn) << cw_fw_pkg::ErlCmdConnShift) | 32'(RECOVER_CONN_DOWN), unused,
                   refused);
    if (!refused) break;
    refusals++;
    if (cw_tb_time::cycle - started > bound)
      $fatal(1, "multi_exception_queue: RegErlCmd drop of connection %0d refused %0d times in %0d cycles (bound %0d)",
             conn, refusals, cw_tb_time::cycle - started, bound);
    repeat (8) @(posedge clk);
  end
  env.fw.erl_commands++;
  waited = cw_tb_time::cycle - started;
  $display("multi_exception_queue: drop of connection %0d taken after %0d cycles, %0d refusals",
           conn, waited, refusals);
endtask

// Reset a connection from the initiator side and close it there
function automatic void exception_peer_reset(cw_tb_tcp_conn tcp);
  cw_tb_segment segment = new();
  cw_tb_frame frame = new();
  segment.dst_mac = tcp.remote_mac;
  segment.src_mac = tcp.local_mac;
  segment.has_vlan = tcp.has_vlan;
  segment.vlan_tci = tcp.vlan_tci;
  segment.ipv6 = tcp.ipv6;
  segment.src_ip = tcp.local_ip;
  segment.dst_ip = tcp.remote_ip;
  segment.src_port = tcp.local_port;
  segment.dst_port = tcp.remote_port;
  segment.seq = tcp.snd_nxt;
  segment.flags = TCP_RST;
  frame.data = segment.build();
  tcp.state = cw_tb_pkg::TCP_CLOSED;
  tcp.rto_deadline = 0;
  tcp.persist_deadline = 0;
  tcp.delack_deadline = 0;
  tcp.tx.put(frame);
endfunction

// Start connections past their handshake with the handover deferred. They first fill the free
// slots of the sessions that run already, whose logins can start at once, and then form new
// sessions of up to group connections. Count the logins that can start at once.
task automatic exception_defer(cw_top_env env, cw_tb_iscsi_params params, int unsigned count,
                               cw_top_link hosts[$], int unsigned group,
                               ref cw_top_link others[$], ref cw_top_link leaders[$],
                               ref int unsigned leader_count);
  cw_top_link joins[$];
  int unsigned in_group = 0;
  env.fw.defer_handover = 1;
  foreach (hosts[h]) begin
    int unsigned taken = env.fw.sessions[hosts[h].params.session].slots_taken;
    for (int unsigned slot = taken; slot < ConnPerSess; slot++) joins.push_back(hosts[h]);
  end
  for (int unsigned c = 0; c < count; c++) begin
    cw_top_link link;
    cw_top_link leader;
    link = new();
    if (c < joins.size()) leader = joins[c];
    else begin
      leader = in_group == 0 ? null : others[others.size()-in_group];
      in_group = in_group + 1 == group ? 0 : in_group + 1;
    end
    if (leader == null && env.sessions_opened >= SessCount)
      $fatal(1, "exception_defer: no session left for connection %0d of %0d", c, count);
    env.start_link(link, params, 0, 0, 16'h0064, 48'h80_1234_5678_00, leader, 0, null, null, 0);
    for (int waited = 0; env.fw.deferred.size() < c + 1; waited++) begin
      if (waited > 400000) $fatal(1, "exception_defer: handshake of port %0d not seen", link.port);
      @(posedge clk);
    end
    others.push_back(link);
    leaders.push_back(leader);
    if (leader == null || c < joins.size()) leader_count++;
  end
  $display("exception_defer: %0d more connections past their handshake, %0d of them join running sessions, %0d can log in at once",
           others.size(), joins.size() < count ? joins.size() : count, leader_count);
endtask

// Hand over every deferred connection and start its login, then wait until every leading Login
// Request is sent and the count of queued records has stopped rising. The queue is full then if
// it holds fewer records than were sent.
task automatic exception_fill(cw_top_env env, cw_top_link others[$], cw_top_link leaders[$],
                              int unsigned leader_count);
  longint unsigned started;
  longint unsigned full_at;
  int unsigned sent;
  int unsigned count;

  // Without connections to add, the queue is left as it is, for a check of the run's own steps
  if (others.size() == 0) begin
    $display("exception_fill: no connection to add, the exception queue is not filled");
    return;
  end

  // Handover, each with a context write, a table insert and CONN_OPEN
  env.fw.defer_handover = 0;
  while (env.fw.deferred.size() > 0) begin
    cw_top_fw_conn next = env.fw.deferred.pop_front();
    cw_tb_segment ack = env.fw.deferred_acks.pop_front();
    env.fw.hand_over(next, ack);
  end
  $display("exception_fill: %0d connections handed over by cycle %0d, longest command wait %0d cycles",
           others.size(), cw_tb_time::cycle, env.fw.command_longest);
  foreach (others[i]) begin
    login_jobs.push_back(others[i]);
    login_job_leaders.push_back(leaders[i]);
    fork
      login_worker(env);
    join_none
  end

  // Full queue
  started = cw_tb_time::cycle;
  full_at = started;
  exception_full = 0;
  do begin
    sent = 0;
    foreach (others[i]) if (others[i].conn.pdus_sent > 0) sent++;
    exception_queued(env, count);
    if (count != exception_full || sent < leader_count) begin
      exception_full = count;
      full_at = cw_tb_time::cycle;
    end
    if (cw_tb_time::cycle - started > 400000)
      $fatal(1, "exception_fill: %0d records queued and %0d of %0d Login Requests sent after %0d cycles",
             count, sent, leader_count, cw_tb_time::cycle - started);
    @(posedge clk);
  end while (cw_tb_time::cycle - full_at < 10000);
  if (exception_full >= sent)
    $fatal(1, "exception_fill: %0d records queued for %0d Login Requests, so none waits",
           exception_full, sent);
  exception_filled = 1;
  $display("exception_fill: queue full with %0d records at cycle %0d, %0d leading Login Requests sent, %0d of them wait",
           exception_full, full_at, sent, sent - exception_full);
endtask

// One session runs READs and WRITEs. A second connection's final login is held while talkers'
// Text entries are taken, and every free connection index is handed over and logs in, so the
// exception queue fills and further requests wait. While it stays full, firmware drops idle
// connections with RegErlCmd, peers reset others, firmware completes the Text entries it holds
// and writes the held configuration. Then it pops again and every login completes.
task automatic scenario_exception_queue();
  cw_top_env env;
  cw_tb_iscsi_params params;
  exception_hold_hook hook;
  login_stall_watch stalls;
  login_stall_tap inbound;
  login_stall_tap outbound;
  cw_top_link first;
  cw_top_link second;
  cw_top_link victims[$];
  cw_top_link talkers[$];
  cw_top_link hosts[$];
  cw_top_link others[$];
  cw_top_link leaders[$];
  exception_record_t kept[$];
  longint unsigned down_at[int unsigned];
  longint unsigned taken_at[int unsigned];
  int unsigned drops = 6;
  int unsigned resets = 2;
  int unsigned talker_count = 3;
  int unsigned other_count;
  int unsigned rounds = 3;
  int unsigned write_percent = 50;
  int unsigned depth = 8;
  longint unsigned command_bound = 10000;
  longint unsigned erl_bound = 20000;
  longint unsigned event_bound = 50000;
  longint unsigned answer_bound = 100000;
  longint unsigned stall_bound = 100000;
  longint unsigned login_bound = 2000000;
  longint unsigned erl_longest = 0;
  longint unsigned event_longest = 0;
  longint unsigned started;
  int unsigned popped_at_full;
  int unsigned leader_count = 0;
  int unsigned count;
  bit [31:0] store_full;

  void'($value$plusargs("drops=%d", drops));
  void'($value$plusargs("resets=%d", resets));
  void'($value$plusargs("talkers=%d", talker_count));
  void'($value$plusargs("write_percent=%d", write_percent));
  other_count = ConnCount - 2 - drops - resets - talker_count;
  void'($value$plusargs("others=%d", other_count));
  env = new("multi_exception_queue", rx_if, tx_if, axi_if, apb_if);
  params = new();
  apply_params(env, params);
  env.tcp_cfg.rto_min = 1000000;
  env.tcp_cfg.allow_reset = 1;
  stalls = new(stall_bound);
  inbound = new(stalls, 0);
  outbound = new(stalls, 1);
  inbound.sink = env.mac_rx;
  env.network.i2t.sink = inbound;
  outbound.sink = env.acks.outbound;
  env.mac_tx.sink = outbound;
  $display("multi_exception_queue: seed %0d, %0d connections, %0d drops, %0d peer resets, %0d talkers, %0d%% WRITEs at depth %0d",
           env.seed, ConnCount, drops, resets, talker_count, write_percent, depth);
  $display("multi_exception_queue: bounds %0d cycles for a command, %0d for RegErlCmd, %0d for a down event, %0d for an answer",
           command_bound, erl_bound, event_bound, answer_bound);

  env.start();
  dump_at(env);
  reset_block(16, 1);
  env.fw.init();
  env.fw.command_bound = command_bound;
  env.fw.hold_exceptions = 1;
  fork
    exception_loop(env);
    login_stall_checks(stalls);
  join_none

  // Loaded session
  env.open_link(first, params);
  fork
    login_load(env, first, depth, write_percent, stall_bound);
  join_none
  while (login_load_finished < 2 * depth) @(posedge clk);
  $display("multi_exception_queue: load running on connection %0d, %0d commands done", first.index,
           login_load_finished);

  // Idle connections to take down later, and talkers, each leading its own session
  for (int unsigned i = 0; i < drops + resets; i++) begin
    cw_top_link link;
    env.open_link(link, params);
    victims.push_back(link);
  end
  for (int unsigned i = 0; i < talker_count; i++) begin
    cw_top_link link;
    env.open_link(link, params);
    talkers.push_back(link);
  end
  $display("multi_exception_queue: %0d idle connections and %0d talkers logged in", victims.size(),
           talkers.size());

  // Second connection, whose final login firmware holds
  second = new();
  env.start_link(second, params);
  hook = new();
  hook.fw = env.fw;
  hook.conn_index = second.index;
  env.fw.login_hook = hook;

  // Every other free index: pairs of one session, handover deferred
  hosts.push_back(first);
  foreach (talkers[i]) hosts.push_back(talkers[i]);
  exception_defer(env, params, other_count, hosts, 3, others, leaders, leader_count);

  // Log the second connection in as far as its held final login
  login_jobs.delete();
  login_job_leaders.delete();
  login_jobs_done = 0;
  login_jobs.push_back(second);
  login_job_leaders.push_back(null);
  fork
    login_worker(env);
  join_none
  for (int waited = 0; !hook.held; waited++) begin
    if (waited > 400000) $fatal(1, "multi_exception_queue: final login of the second connection not seen");
    @(posedge clk);
  end
  exception_popping = 0;
  repeat (200) @(posedge clk);

  // Text requests, taken by firmware and kept
  foreach (talkers[i]) begin
    exception_talkers.push_back(talkers[i]);
    fork
      exception_talk_worker(rounds);
    join_none
  end
  started = cw_tb_time::cycle;
  do begin
    exception_queued(env, count);
    if (cw_tb_time::cycle - started > answer_bound)
      $fatal(1, "multi_exception_queue: %0d of %0d Text records queued after %0d cycles", count,
             talkers.size(), cw_tb_time::cycle - started);
  end while (count < talkers.size());
  for (int unsigned i = 0; i < talkers.size(); i++) begin
    exception_record_t record;
    exception_pop(env, record);
    if (record.kind != EXC_TEXT)
      $fatal(1, "multi_exception_queue: record %s on connection %0d ahead of the Text requests",
             record.kind.name(), record.conn);
    kept.push_back(record);
  end
  $display("multi_exception_queue: %0d Text entries held by firmware at cycle %0d", kept.size(),
           cw_tb_time::cycle);

  // Hand over every deferred connection and fill the queue with their logins
  exception_fill(env, others, leaders, leader_count);
  popped_at_full = exception_popped;

  // Drops back to back, then peer resets
  for (int unsigned i = 0; i < drops; i++) begin
    longint unsigned waited;
    env.allowed_events[$sformatf("%0d:%s", victims[i].index, "EVT_DROPPED")] = 1;
    env.pcap_options.push_back($sformatf("--allow-reset %0d", victims[i].port));
    exception_drop(env, victims[i].index, erl_bound, waited);
    taken_at[victims[i].index] = cw_tb_time::cycle;
    if (waited > erl_longest) erl_longest = waited;
  end
  for (int unsigned i = drops; i < victims.size(); i++) begin
    env.allowed_events[$sformatf("%0d:%s", victims[i].index, "EVT_PEER_RST")] = 1;
    env.pcap_options.push_back($sformatf("--allow-peer-reset %0d", victims[i].port));
    exception_peer_reset(victims[i].tcp);
    taken_at[victims[i].index] = cw_tb_time::cycle;
  end

  // Every down event, served by the event loop alone
  for (int done = 0; done < victims.size();) begin
    done = 0;
    foreach (victims[i]) begin
      int unsigned index = victims[i].index;
      if (env.fw.conns[index].down) begin
        if (!down_at.exists(index)) begin
          down_at[index] = cw_tb_time::cycle;
          if (down_at[index] - taken_at[index] > event_longest)
            event_longest = down_at[index] - taken_at[index];
        end
        done++;
      end else if (cw_tb_time::cycle - taken_at[index] > event_bound) begin
        bit [31:0] erl_status;
        bit [31:0] event_status;
        env.apb.read(cw_fw_pkg::RegErlStatus, erl_status);
        env.apb.read(RegEvqStatus, event_status);
        exception_queued(env, count);
        $fatal(1, "multi_exception_queue: no down event for connection %0d within %0d cycles of its %s (RegErlStatus 0x%08x, RegEvqStatus 0x%08x, %0d records queued)",
               index, event_bound, i < drops ? "drop" : "peer reset", erl_status, event_status,
               count);
      end
    end
    @(posedge clk);
  end
  foreach (victims[i]) begin
    conn_event_e expected = i < drops ? EVT_DROPPED : EVT_PEER_RST;
    conn_event_e seen[$] = env.fw.conns[victims[i].index].events;
    if (seen[0] != expected)
      $fatal(1, "multi_exception_queue: connection %0d reported %s first, expected %s",
             victims[i].index, seen[0].name(), expected.name());
    foreach (seen[e])
      if (e > 0 && seen[e] != EVT_CLOSED)
        $fatal(1, "multi_exception_queue: connection %0d reported %s after %s",
               victims[i].index, seen[e].name(), expected.name());
  end

  // The reset of every drop reaches its initiator
  started = cw_tb_time::cycle;
  for (int unsigned i = 0; i < drops; i++)
    while (!victims[i].tcp.reset_received) begin
      if (cw_tb_time::cycle - started > event_bound)
        $fatal(1, "multi_exception_queue: dropped connection %0d sent no reset to port %0d within %0d cycles",
               victims[i].index, victims[i].port, event_bound);
      @(posedge clk);
    end
  exception_expect_full(env, "after the down events");
  $display("multi_exception_queue: %0d drops taken within %0d cycles, %0d down events within %0d cycles, %0d records popped meanwhile",
           drops, erl_longest, victims.size(), event_longest, exception_popped - popped_at_full);

  // Answer the Text entries firmware holds
  started = cw_tb_time::cycle;
  foreach (kept[i]) env.fw.handle_text(kept[i]);
  while (exception_rounds_done < talkers.size()) begin
    if (cw_tb_time::cycle - started > answer_bound)
      $fatal(1, "multi_exception_queue: %0d of %0d held Text entries answered within %0d cycles",
             exception_rounds_done, talkers.size(), answer_bound);
    @(posedge clk);
  end
  exception_expect_full(env, "after the Text Responses");
  $display("multi_exception_queue: %0d held entries completed in %0d cycles", kept.size(),
           cw_tb_time::cycle - started);

  // Configuration and CONN_UPDATE of the held login
  started = cw_tb_time::cycle;
  hook.let_go = 1;
  for (longint unsigned waited = 0; !env.fw.conns[second.index].ready; waited++) begin
    if (waited > answer_bound)
      $fatal(1, "multi_exception_queue: held login of connection %0d not finished within %0d cycles",
             second.index, answer_bound);
    @(posedge clk);
  end
  if (exception_filled && hook.queued != exception_full)
    $fatal(1, "multi_exception_queue: %0d records queued at the held configuration, the queue must be full",
           hook.queued);
  if (exception_popped != popped_at_full)
    $fatal(1, "multi_exception_queue: %0d records popped while the queue was to stay full",
           exception_popped - popped_at_full);
  $display("multi_exception_queue: held login of connection %0d finished in %0d cycles, longest command wait %0d cycles",
           second.index, cw_tb_time::cycle - started, env.fw.command_longest);

  // Pop again; every login and every Text exchange completes
  started = cw_tb_time::cycle;
  exception_popping = 1;
  while (login_jobs_done < others.size() + 1 || exception_talks_done < talkers.size()) begin
    if (cw_tb_time::cycle - started > login_bound)
      $fatal(1, "multi_exception_queue: %0d of %0d logins and %0d of %0d talkers done after %0d cycles (bound %0d)",
             login_jobs_done, others.size() + 1, exception_talks_done, talkers.size(),
             cw_tb_time::cycle - started, login_bound);
    @(posedge clk);
  end
  $display("multi_exception_queue: %0d logins and %0d Text exchanges complete %0d cycles after popping resumed",
           others.size() + 1, talkers.size() * rounds, cw_tb_time::cycle - started);

  // One READ on every new connection while the load goes on
  login_jobs_done = 0;
  login_jobs.delete();
  login_jobs.push_back(second);
  foreach (others[i]) login_jobs.push_back(others[i]);
  for (int unsigned i = 0; i <= others.size(); i++) begin
    fork
      login_read_worker(env);
    join_none
  end
  while (login_jobs_done < others.size() + 1) @(posedge clk);
  login_load_stop = 1;
  first.session.wait_idle();
  $display("multi_exception_queue: %0d commands of the loaded session checked, longest wait for a completion %0d cycles",
           login_load_finished, login_load_longest);
  $display("multi_exception_queue: longest command wait %0d cycles, longest wait for ACK progress %0d cycles (port %0d)",
           env.fw.command_longest, stalls.longest, stalls.longest_port);

  // No frame may be lost to the frame store on a clean link
  env.apb.read(RegStatBase + 16'(4 * DROP_STORE_FULL), store_full);
  print_drops(env);
  if (store_full != 0)
    $fatal(1, "multi_exception_queue: %0d frames dropped as DROP_STORE_FULL on a clean link",
           store_full);
  env.finish();
endtask
