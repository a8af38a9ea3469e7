// Connection commands while the event queue is not popped

// READs and WRITEs at a fixed depth on one connection until told to stop, each checked against
// the flash model as it completes
class event_queue_load;
  cw_top_env env;
  cw_top_link link;
  cw_tb_rng rng;
  int unsigned depth = 4;
  int unsigned write_percent = 50;
  longint unsigned gap_bound = 100000;
  bit [63:0] lba_base;
  bit stop;
  bit done;
  int unsigned issued;
  int unsigned finished;
  longint unsigned longest;
  cw_tb_iscsi_task open[$];

  local function void check(cw_tb_iscsi_task entry);
    bytes_t stored = env.backend.read_flash(env.layout.lun_namespace, entry.lba,
                                            entry.blocks << env.layout.lun_block_shift);
    if (entry.status != 0)
      cw_tb_report::fail("multi_event_queue", $sformatf(
                         "connection %0d: ITT 0x%08x ended with status 0x%02x", link.index,
                         entry.itt, entry.status));
    if (entry.is_read && entry.read_data != stored)
      cw_tb_report::fail("multi_event_queue", $sformatf(
                         "connection %0d: READ of LBA %0d returned other data than the flash holds",
                         link.index, entry.lba));
    if (entry.is_write && entry.write_data != stored)
      cw_tb_report::fail("multi_event_queue", $sformatf(
                         "connection %0d: WRITE of LBA %0d left other data in flash", link.index,
                         entry.lba));
  endfunction

  task run();
    longint unsigned last_progress = cw_tb_time::cycle;
    int unsigned blocks;
    bit [63:0] lba;
    bytes_t data;
    while (!stop || open.size() > 0) begin
      // Issue up to the depth
      while (!stop && open.size() < depth) begin
        blocks = rng.range(1, 16);
        lba = lba_base + 64'(issued) * 64'd16;
        if (open.size() == 0) last_progress = cw_tb_time::cycle;
        if (rng.range(1, 100) <= write_percent) begin
          data = cw_top_env::pattern_data(blocks << env.layout.lun_block_shift,
                                          issued + 7 * link.index);
          open.push_back(link.session.write(link.conn, 0, lba, data));
        end else open.push_back(link.session.read(link.conn, 0, lba, blocks));
        issued++;
      end

      // Check what completed
      for (int i = 0; i < open.size();) begin
        if (open[i].done) begin
          check(open[i]);
          finished++;
          last_progress = cw_tb_time::cycle;
          open.delete(i);
        end else i++;
      end

      // Bound the time without a completion
      if (open.size() > 0 && cw_tb_time::cycle - last_progress > longest)
        longest = cw_tb_time::cycle - last_progress;
      if (open.size() > 0 && cw_tb_time::cycle - last_progress > gap_bound)
        cw_tb_report::fail("multi_event_queue", $sformatf(
                           "connection %0d completed no command for %0d cycles (bound %0d), %0d open",
                           link.index, cw_tb_time::cycle - last_progress, gap_bound, open.size()));
      @(posedge env.rx_vif.clk);
    end
    done = 1;
  endtask
endclass

// Start a load on one connection
function automatic event_queue_load event_start_load(cw_top_env env, cw_top_link link,
                                                     longint unsigned gap_bound);
  event_queue_load load = new();
  load.env = env;
  load.link = link;
  load.rng = new(env.seed * 59 + 64'(link.index));
  load.gap_bound = gap_bound;
  load.lba_base = 64'h4000_0000 + (64'(link.index) << 20);
  fork
    load.run();
  join_none
  return load;
endfunction

// Events waiting in the block's queue, read without a pop
task automatic event_queued(cw_top_env env, output int unsigned count);
  bit [31:0] status;
  env.apb.read(RegEvqStatus, status);
  count = cw_top_regs::queue_count(status);
endtask

// Drop a connection with RegErlCmd kind 1 and wait until erl has taken the command. The caller
// holds the firmware's turn.
task automatic event_erl_drop(cw_top_env env, int unsigned conn, longint unsigned bound);
  bit [31:0] value = (32'(conn) << cw_fw_pkg::ErlCmdConnShift) | 32'(RECOVER_CONN_DOWN);
  bit [31:0] status;
  bit [31:0] unused;
  bit refused;
  longint unsigned started = cw_tb_time::cycle;

  // Write until accepted
  do begin
    env.apb.access(1, cw_fw_pkg::RegErlCmd, value, unused, refused);
    if (refused && cw_tb_time::cycle - started > bound)
      cw_tb_report::fail("multi_event_queue", $sformatf(
                         "RegErlCmd kind 1 of connection %0d refused for %0d cycles (bound %0d)",
                         conn, cw_tb_time::cycle - started, bound));
  end while (refused);

  // Wait for the queue to drain
  do begin
    env.apb.read(cw_fw_pkg::RegErlStatus, status);
    if (status[31] && cw_tb_time::cycle - started > bound)
      cw_tb_report::fail("multi_event_queue", $sformatf(
                         "RegErlStatus 0x%08x still not empty %0d cycles after the drop of connection %0d (bound %0d)",
                         status, cw_tb_time::cycle - started, conn, bound));
  end while (status[31]);
  if (cw_tb_time::cycle - started > env.fw.command_longest)
    env.fw.command_longest = cw_tb_time::cycle - started;
  $display("multi_event_queue: RegErlCmd kind 1 of connection %0d taken in %0d cycles", conn,
           cw_tb_time::cycle - started);
endtask

// Wait for the RST of a drop at the initiator
task automatic event_wait_reset(cw_top_link link, longint unsigned bound);
  for (longint unsigned waited = 0; !link.tcp.reset_received; waited++) begin
    if (waited > bound)
      $fatal(1, "multi_event_queue: no RST on connection %0d within %0d cycles of its drop",
             link.index, bound);
    @(posedge clk);
  end
endtask

// Check the stall watch every thousand cycles
task automatic event_stall_checks(login_stall_watch watch);
  forever begin
    repeat (1000) @(posedge clk);
    watch.check("multi_event_queue");
  end
endtask

// Print every nonzero drop counter
task automatic event_print_drops(cw_top_env env);
  bit [31:0] value;
  for (int reason = 0; reason < DropReasonCount; reason++) begin
    drop_reason_e kind = drop_reason_e'(reason);
    env.apb.read(RegStatBase + 16'(4 * reason), value);
    if (value != 0) $display("multi_event_queue: %0d frames dropped as %s", value, kind.name());
  end
endtask

// Expected events of one connection, in order, as text
function automatic string event_list(conn_event_e kinds[$]);
  string text = "";
  foreach (kinds[i]) text = {text, i == 0 ? "" : " ", kinds[i].name()};
  return text.len() == 0 ? "none" : text;
endfunction

// Sessions run traffic, then firmware stops popping the event queue. Initiators end their
// connections with a FIN and a RST, and firmware drops others, so far more events wait than the
// queue holds. Without a pop, firmware then stops, closes and deletes one connection, drops two
// more with CONN_DROP and RegErlCmd, reads a context entry, and hands over and logs in fresh
// connections, while other sessions keep their traffic going. At the end firmware pops every
// event, and each connection must have exactly the events its ending queued, in order.
task automatic scenario_event_queue();
  cw_top_env env;
  cw_tb_iscsi_params params;
  login_stall_watch stalls;
  login_stall_tap inbound;
  login_stall_tap outbound;
  event_queue_load loads[$];
  cw_top_link ending[$];
  cw_top_link dropped[$];
  cw_top_link staying[$];
  cw_top_link fresh[$];
  cw_top_link stopped;
  cw_top_link conn_dropped;
  cw_top_link erl_dropped;
  cw_top_link link;
  conn_event_e expected[int unsigned][$];
  conn_event_e seen[int unsigned][$];
  conn_table_status_e result;
  conn_cfg_t cfg;
  bit [1023:0] raw;
  bit [31:0] store_full;
  int unsigned sizes[$];
  int unsigned ending_sessions = 20;
  int unsigned drop_sessions = 2;
  int unsigned staying_sessions = 4;
  int unsigned fresh_count = 2;
  int unsigned commands = 4;
  longint unsigned command_bound = 20000;
  longint unsigned stall_bound = 100000;
  longint unsigned event_bound = 400000;
  int unsigned settle = 10000;
  int unsigned queued;
  int unsigned expected_total = 0;
  int unsigned events_mark;
  int unsigned finished_before[$];
  int unsigned first_target;
  int unsigned mismatches = 0;
  longint unsigned started;

  void'($value$plusargs("ending=%d", ending_sessions));
  void'($value$plusargs("drops=%d", drop_sessions));
  void'($value$plusargs("staying=%d", staying_sessions));
  void'($value$plusargs("fresh=%d", fresh_count));
  void'($value$plusargs("commands=%d", commands));
  env = new("multi_event_queue", rx_if, tx_if, axi_if, apb_if);
  params = new();
  apply_params(env, params);
  env.tcp_cfg.allow_reset = 1;

  // Segments of 55 busy initiators wait in the MAC receive queue, so the initiator's timeout is
  // raised as in the other runs with many connections. The stall watch bounds the ACK delay.
  env.tcp_cfg.rto_min = 1000000;
  stalls = new(stall_bound);
  inbound = new(stalls, 0);
  outbound = new(stalls, 1);
  inbound.sink = env.mac_rx;
  env.network.i2t.sink = inbound;
  outbound.sink = env.acks.outbound;
  env.mac_tx.sink = outbound;
  $display("multi_event_queue: seed %0d, %0d sessions of two end with FIN and RST, %0d of two are dropped, one of three takes the commands, %0d of two keep their traffic, %0d fresh connections",
           env.seed, ending_sessions, drop_sessions, staying_sessions, fresh_count);
  $display("multi_event_queue: bounds %0d cycles for a command, %0d without ACK progress or a completion, %0d for the events",
           command_bound, stall_bound, event_bound);
  if (2 * (ending_sessions + drop_sessions + staying_sessions) + 3 + fresh_count > ConnCount ||
      ending_sessions + drop_sessions + staying_sessions + 1 + fresh_count > SessCount)
    $fatal(1, "multi_event_queue: the plusargs ask for more connections or sessions than the block has");

  env.start();
  dump_at(env);
  reset_block(16, 1);
  env.fw.init();
  env.fw.command_bound = command_bound;
  fork
    event_stall_checks(stalls);
  join_none

  // Sessions, in the order ending, dropped, targets, staying
  for (int unsigned s = 0; s < ending_sessions + drop_sessions; s++) sizes.push_back(2);
  sizes.push_back(3);
  for (int unsigned s = 0; s < staying_sessions; s++) sizes.push_back(2);
  env.open_sessions(sizes, 1, 20, 20);
  foreach (env.groups[g]) begin
    if (g < ending_sessions)
      foreach (env.groups[g].links[k]) ending.push_back(env.groups[g].links[k]);
    else if (g < ending_sessions + drop_sessions)
      foreach (env.groups[g].links[k]) dropped.push_back(env.groups[g].links[k]);
    else if (g == ending_sessions + drop_sessions) first_target = g;
    else foreach (env.groups[g].links[k]) staying.push_back(env.groups[g].links[k]);
  end
  stopped = env.groups[first_target].links[0];
  conn_dropped = env.groups[first_target].links[1];
  erl_dropped = env.groups[first_target].links[2];
  $display("multi_event_queue: %0d connections in %0d sessions logged in", env.links.size(),
           env.groups.size());

  // Traffic on every session
  env.all_traffic(commands, 4, 16, 50);
  $display("multi_event_queue: %0d commands done on every session", commands);

  // Loads on the connections that stay up
  foreach (staying[i]) loads.push_back(event_start_load(env, staying[i], stall_bound));
  foreach (loads[i]) while (loads[i].finished < 4) @(posedge clk);

  // Stop popping events
  env.fw.turn.get();
  env.fw.hold_events = 1;
  events_mark = env.fw.events.size();
  env.fw.turn.put();
  $display("multi_event_queue: firmware pops no event from cycle %0d", cw_tb_time::cycle);

  // Firmware drops
  foreach (dropped[i]) begin
    env.fw.turn.get();
    event_erl_drop(env, dropped[i].index, command_bound);
    env.fw.turn.put();
    expected[dropped[i].index].push_back(EVT_DROPPED);
  end
  foreach (dropped[i]) event_wait_reset(dropped[i], stall_bound);
  $display("multi_event_queue: %0d connections dropped by firmware and reset", dropped.size());

  // FIN and then RST from the initiators
  foreach (ending[i]) begin
    ending[i].tcp.close();
    for (int waited = 0; !ending[i].tcp.fin_sent; waited++) begin
      if (waited > 10000)
        $fatal(1, "multi_event_queue: the initiator of connection %0d sent no FIN", ending[i].index);
      @(posedge clk);
    end
    ending[i].tcp.abort();
    expected[ending[i].index].push_back(EVT_PEER_FIN);
    expected[ending[i].index].push_back(EVT_PEER_RST);
    repeat (100) @(posedge clk);
  end
  repeat (settle) @(posedge clk);
  event_queued(env, queued);
  $display("multi_event_queue: %0d connections ended with FIN and RST by cycle %0d, %0d events in the queue",
           ending.size(), cw_tb_time::cycle, queued);
  if (queued == 0) $fatal(1, "multi_event_queue: the event queue is empty, so nothing waits");

  // Connection, table, recovery and context commands in one turn of firmware
  env.fw.turn.get();
  started = cw_tb_time::cycle;
  env.fw.conn_command(CONN_STOP, stopped.index);
  env.fw.conn_command(CONN_CLOSE, stopped.index);
  env.fw.table_command(CTAB_DELETE, stopped.index, result);
  if (result != CTAB_OK)
    $fatal(1, "multi_event_queue: table delete of connection %0d answered %s", stopped.index,
           result.name());
  $display("multi_event_queue: CONN_STOP, CONN_CLOSE and the table delete of connection %0d done in %0d cycles",
           stopped.index, cw_tb_time::cycle - started);
  started = cw_tb_time::cycle;
  env.fw.conn_command(CONN_DROP, conn_dropped.index);
  expected[conn_dropped.index].push_back(EVT_DROPPED);
  $display("multi_event_queue: CONN_DROP of connection %0d done in %0d cycles", conn_dropped.index,
           cw_tb_time::cycle - started);
  event_erl_drop(env, erl_dropped.index, command_bound);
  expected[erl_dropped.index].push_back(EVT_DROPPED);
  started = cw_tb_time::cycle;
  env.fw.ctx_read(TABLE_CONN_CFG, staying[0].index, raw, ConnCfgWidth);
  cfg = conn_cfg_t'(raw[ConnCfgWidth-1:0]);
  if (cfg != env.fw.conns[staying[0].index].cfg)
    $fatal(1, "multi_event_queue: configuration of connection %0d read back as %0h, written as %0h",
           staying[0].index, cfg, env.fw.conns[staying[0].index].cfg);
  $display("multi_event_queue: context read of connection %0d done in %0d cycles",
           staying[0].index, cw_tb_time::cycle - started);
  env.fw.turn.put();
  event_wait_reset(conn_dropped, stall_bound);
  event_wait_reset(erl_dropped, stall_bound);

  // Fresh connections: handover, CONN_OPEN, login and CONN_UPDATE, then a READ
  for (int unsigned k = 0; k < fresh_count; k++) begin
    started = cw_tb_time::cycle;
    env.open_link(link, params);
    fresh.push_back(link);
    $display("multi_event_queue: fresh connection %0d handed over and logged in within %0d cycles",
             link.index, cw_tb_time::cycle - started);
  end
  foreach (fresh[i]) env.read_check(fresh[i], 64'h2000_0000 + (64'(fresh[i].index) << 12), 8);

  // Traffic goes on meanwhile
  foreach (loads[i]) finished_before.push_back(loads[i].finished);
  foreach (loads[i]) while (loads[i].finished < finished_before[i] + 8) @(posedge clk);
  event_queued(env, queued);
  $display("multi_event_queue: every command done, %0d events in the queue at cycle %0d", queued,
           cw_tb_time::cycle);

  // Pop every event
  foreach (expected[conn]) expected_total += expected[conn].size();
  env.fw.hold_events = 0;
  started = cw_tb_time::cycle;
  while (env.fw.events.size() - events_mark < expected_total) begin
    if (cw_tb_time::cycle - started > event_bound)
      $fatal(1, "multi_event_queue: %0d of %0d events popped within %0d cycles",
             env.fw.events.size() - events_mark, expected_total, event_bound);
    @(posedge clk);
  end
  repeat (settle) @(posedge clk);
  event_queued(env, queued);
  $display("multi_event_queue: %0d events popped in %0d cycles, %0d left in the queue",
           env.fw.events.size() - events_mark, cw_tb_time::cycle - started, queued);

  // Every connection against its expected events
  for (int i = events_mark; i < env.fw.events.size(); i++)
    seen[int'(env.fw.events[i].conn)].push_back(env.fw.events[i].kind);
  foreach (seen[conn])
    if (!expected.exists(conn)) expected[conn] = {};
  foreach (expected[conn]) begin
    conn_event_e got[$];
    if (seen.exists(conn)) got = seen[conn];
    if (got != expected[conn]) begin
      mismatches++;
      $display("multi_event_queue: connection %0d has events %s, expected %s", conn,
               event_list(got), event_list(expected[conn]));
    end
    foreach (expected[conn][k])
      if (expected[conn][k] != EVT_PEER_FIN)
        env.allowed_events[$sformatf("%0d:%s", conn, expected[conn][k].name())] = 1;
  end
  if (mismatches != 0 || queued != 0)
    $fatal(1, "multi_event_queue: %0d connections with other events than expected, %0d events left",
           mismatches, queued);
  $display("multi_event_queue: %0d events on %0d connections as expected", expected_total,
           expected.size());

  // Let the loads finish
  foreach (loads[i]) loads[i].stop = 1;
  foreach (loads[i]) while (!loads[i].done) @(posedge clk);
  foreach (loads[i])
    $display("multi_event_queue: connection %0d finished %0d commands, longest wait for a completion %0d cycles",
             loads[i].link.index, loads[i].finished, loads[i].longest);
  $display("multi_event_queue: longest command wait %0d cycles, longest wait for ACK progress %0d cycles (port %0d)",
           env.fw.command_longest, stalls.longest, stalls.longest_port);

  // Resets the run ordered
  foreach (ending[i]) env.pcap_options.push_back($sformatf("--allow-peer-reset %0d", ending[i].port));
  foreach (dropped[i]) env.pcap_options.push_back($sformatf("--allow-reset %0d", dropped[i].port));
  env.pcap_options.push_back($sformatf("--allow-reset %0d", conn_dropped.port));
  env.pcap_options.push_back($sformatf("--allow-reset %0d", erl_dropped.port));

  // No frame may be lost to the frame store on a clean link
  env.apb.read(RegStatBase + 16'(4 * DROP_STORE_FULL), store_full);
  event_print_drops(env);
  if (store_full != 0)
    $fatal(1, "multi_event_queue: %0d frames dropped as DROP_STORE_FULL on a clean link", store_full);
  env.finish();
endtask
