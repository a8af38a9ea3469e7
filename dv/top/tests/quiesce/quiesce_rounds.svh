// Rounds of traffic, a stop at a drawn cycle, the quiesce and a reset

// Settings of the run line and the findings of every round
class quiesce_settings;
  int unsigned rounds = 10;
  int unsigned commands = 40;
  int unsigned depth = 8;
  int unsigned most_blocks = 32;
  int unsigned write_percent = 50;
  int unsigned spread = 160;
  int unsigned quiet = 5000;
  int unsigned idle_bound = 50000;
  int unsigned login_span = 6000;
  quiesce_aim_e aim = AIM_NONE;
  bit login;

  int unsigned stops;
  int unsigned hung;
  int unsigned unsettled;
  int unsigned noisy;
  int unsigned aim_missed;
  int unsigned after_traffic;
  int unsigned during_login;
  longint unsigned longest_drain;
  string findings[$];

  function void read_plusargs();
    string aim_name = "none";
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("commands=%d", commands));
    void'($value$plusargs("depth=%d", depth));
    void'($value$plusargs("blocks=%d", most_blocks));
    void'($value$plusargs("write_percent=%d", write_percent));
    void'($value$plusargs("spread=%d", spread));
    void'($value$plusargs("quiet=%d", quiet));
    void'($value$plusargs("idle_bound=%d", idle_bound));
    void'($value$plusargs("login_span=%d", login_span));
    void'($value$plusargs("login=%d", login));
    void'($value$plusargs("aim=%s", aim_name));
    case (aim_name)
      "none": aim = AIM_NONE;
      "tx_ring": aim = AIM_TX_RING_WRITE;
      "buffer_write": aim = AIM_BUFFER_WRITE;
      "buffer_read": aim = AIM_BUFFER_READ;
      "reassembly": aim = AIM_REASSEMBLY;
      "completion": aim = AIM_COMPLETION;
      default: cw_tb_report::fail("quiesce", {"unknown aim ", aim_name});
    endcase
  endfunction
endclass

// The two connections of one round and the workers that drive them
class quiesce_round;
  cw_top_env env;
  quiesce_settings settings;
  cw_tb_rng rng;
  cw_tb_iscsi_params offer;
  int unsigned number;

  cw_top_link first;
  cw_top_link second;
  bit second_ready;
  int unsigned issued;
  int unsigned finished;
  bit traffic_done;
  longint unsigned started;
  longint unsigned issue_cycles[$];
  process workers[$];

  function new(cw_top_env test_env, quiesce_settings run_settings, cw_tb_rng round_rng,
               cw_tb_iscsi_params params, int unsigned round_number);
    env = test_env;
    settings = run_settings;
    rng = round_rng;
    offer = params.copy();
    number = round_number;
  endfunction

  // Log in the leader with the data digest and its partner without it
  task open_links(bit partner_in_background);
    offer.header_digest = rng.range(0, 1) == 1 ? "CRC32C" : "None";
    offer.data_digest = "CRC32C";
    env.open_link(first, offer);
    first.session.params.header_digest = rng.range(0, 1) == 1 ? "CRC32C" : "None";
    first.session.params.data_digest = "None";
    second = new();
    if (partner_in_background) begin
      fork
        begin
          workers.push_back(process::self());
          open_partner();
        end
      join_none
    end else open_partner();
  endtask

  local task open_partner();
    env.start_link(second, offer, 0, 0, 16'h0064, 48'h80_1234_5678_00, first);
    env.finish_link(second, first);
    second_ready = 1;
    cw_tb_report::info("quiesce", $sformatf("round %0d: connections %0d and %0d logged in",
                                            number, first.index, second.index));
  endtask

  function bit partner_started();
    return second.tcp != null && second.tcp.established();
  endfunction

  task start_traffic();
    started = cw_tb_time::cycle;
    fork
      begin
        workers.push_back(process::self());
        traffic();
      end
    join_none
  endtask

  // READs and WRITEs on ranges of their own, at most depth open at a time
  local task traffic();
    cw_tb_iscsi_task open[$];
    cw_top_link link;
    for (int unsigned k = 0; k < settings.commands; k++) begin
      int unsigned blocks = rng.range(1, settings.most_blocks);
      bit [63:0] lba = 64'(number * settings.commands + k) * 64'(settings.most_blocks);
      link = second_ready && rng.range(0, 1) == 1 ? second : first;
      while (open.size() >= settings.depth) begin
        reap(open);
        @(posedge env.rx_vif.clk);
      end
      if (rng.range(1, 100) <= settings.write_percent) begin
        bytes_t data = cw_top_env::pattern_data(blocks << env.layout.lun_block_shift,
                                                number * settings.commands + k);
        open.push_back(link.session.write(link.conn, 0, lba, data));
      end else open.push_back(link.session.read(link.conn, 0, lba, blocks));
      issued++;
      issue_cycles.push_back(cw_tb_time::cycle);
    end
    while (open.size() > 0) begin
      reap(open);
      @(posedge env.rx_vif.clk);
    end
    traffic_done = 1;
  endtask

  local function void reap(ref cw_tb_iscsi_task open[$]);
    for (int i = 0; i < open.size();) begin
      if (open[i].done) begin
        if (open[i].status != 0)
          cw_tb_report::fail("quiesce", $sformatf("round %0d: ITT 0x%08x ended with status 0x%02x",
                                                  number, open[i].itt, open[i].status));
        finished++;
        open.delete(i);
      end else i++;
    end
  endfunction

  // End the initiator side of the round before the block forgets it
  function void end_workers();
    foreach (workers[i]) if (workers[i].status() != process::FINISHED) workers[i].kill();
    workers.delete();
  endfunction
endclass

// Wait for the drawn point of the traffic, then for the aimed access, then the last few cycles
task automatic quiesce_wait_stop_point(quiesce_round round, quiesce_settings settings,
                                       quiesce_axi_monitor monitor, cw_tb_rng rng,
                                       output string where);
  int unsigned command = rng.range(0, settings.commands - 1);
  int unsigned fraction = rng.range(0, 999);
  int unsigned extra = rng.range(0, settings.spread);
  longint unsigned gap;
  longint unsigned hits;

  // Login stops count from the partner's handshake
  if (settings.login) begin
    for (int waited = 0; !round.partner_started(); waited++) begin
      if (waited > 2000000)
        cw_tb_report::fail("quiesce", $sformatf("round %0d: partner connection never opened",
                                                round.number));
      @(posedge clk);
    end
    repeat (rng.range(0, settings.login_span)) @(posedge clk);
    where = $sformatf("%0d cycles into the partner login", cw_tb_time::cycle - round.started);
    return;
  end

  // Between the drawn command and the next, at the drawn fraction of the mean issue gap
  while (round.issued <= command && !round.traffic_done) @(posedge clk);
  if (round.issued > command) begin
    gap = (round.issue_cycles[command] - round.started) / (longint'(command) + 1);
    repeat (int'(gap * longint'(fraction) / 1000)) @(posedge clk);
  end
  where = $sformatf("after command %0d of %0d", command, settings.commands);

  // The next aimed access, unless the traffic ends first
  if (settings.aim != AIM_NONE) begin
    hits = monitor.hits[settings.aim];
    while (monitor.hits[settings.aim] == hits && !round.traffic_done) @(posedge clk);
    if (monitor.hits[settings.aim] == hits) begin
      settings.aim_missed++;
      where = {where, ", no aimed access before the traffic ended"};
    end else where = {where, $sformatf(", %0d cycles after a %s", extra, settings.aim.name())};
  end
  repeat (extra) @(posedge clk);
endtask

// Set the stop bit and poll the idle bit, then check the bus and keep watching it
task automatic quiesce_stop(cw_top_env env, quiesce_round round, quiesce_settings settings,
                            quiesce_axi_monitor monitor, string where, output bit hung);
  bit [31:0] value;
  longint unsigned stop_cycle;
  longint unsigned drain;
  string head;

  if (round.traffic_done) settings.after_traffic++;
  if (settings.login && !round.second_ready) settings.during_login++;
  settings.stops++;
  stop_cycle = cw_tb_time::cycle;
  head = $sformatf("round %0d, stop bit written at cycle %0d (%s, %0d of %0d commands issued, %0d done)",
                   round.number, stop_cycle, where, round.issued, settings.commands, round.finished);
  env.apb.write(RegCtrl, (32'd1 << CtrlStopBit) | (32'd1 << CtrlBackendEnableBit) |
                         (32'd1 << CtrlBackendDrainedBit));

  // Poll with a bound
  hung = 0;
  forever begin
    env.apb.read(RegStatus, value);
    if (value[StatusIdleBit]) break;
    if (cw_tb_time::cycle - stop_cycle > longint'(settings.idle_bound)) begin
      hung = 1;
      break;
    end
    repeat (8) @(posedge clk);
  end
  drain = cw_tb_time::cycle - stop_cycle;
  if (hung) begin
    settings.hung++;
    settings.findings.push_back($sformatf(
        "%s: idle bit still 0 after %0d cycles; AXI %s, last response at cycle %0d, last request at cycle %0d",
        head, drain, monitor.open_text(), monitor.last_response, monitor.last_request));
    $display("quiesce: HANG %s", settings.findings[$]);
    return;
  end
  if (drain > settings.longest_drain) settings.longest_drain = drain;

  // Nothing outstanding once idle, and no request for the quiet window
  monitor.violations = 0;
  monitor.watching = 1;
  if (!monitor.settled()) begin
    settings.unsettled++;
    settings.findings.push_back($sformatf("%s: idle bit 1 at cycle %0d with AXI %s", head,
                                          cw_tb_time::cycle, monitor.open_text()));
    $display("quiesce: UNSETTLED %s", settings.findings[$]);
  end
  repeat (settings.quiet) @(posedge clk);
  monitor.watching = 0;
  if (monitor.violations != 0) begin
    settings.noisy++;
    settings.findings.push_back($sformatf(
        "%s: idle at cycle %0d, then %0d cycles with an AXI request valid in the next %0d, first at %s",
        head, stop_cycle + drain, monitor.violations, settings.quiet, monitor.first_violation));
    $display("quiesce: REQUEST AFTER IDLE %s", settings.findings[$]);
  end
  $display("quiesce: round %0d idle %0d cycles after the stop bit (%s), %0d reads and %0d writes in all",
           round.number, drain, where, monitor.reads, monitor.writes);
endtask

// Let the backend finish, close the firmware loop and reset the block; the AXI port only after a hang
task automatic quiesce_reset(cw_top_env env, quiesce_round round, bit with_axi);
  for (int waited = 0; env.backend.outstanding() != 0; waited++) begin
    if (waited > 200000)
      cw_tb_report::fail("quiesce", $sformatf("round %0d: backend commands never completed",
                                              round.number));
    @(posedge clk);
  end
  round.end_workers();

  // No firmware pass and no APB transfer may span the reset
  env.fw.running = 0;
  for (int waited = 0; env.fw.turn.try_get() == 0; waited++) begin
    if (waited > 400000)
      cw_tb_report::fail("quiesce", $sformatf("round %0d: firmware pass did not end while stopped",
                                              round.number));
    @(posedge clk);
  end
  env.apb.lock.get();
  fork
    reset_block(16, with_axi);
  join_none
  @(negedge rst_n);
  env.drop_links();
  env.backend.reset(0);
  env.backend.epoch = env.backend.epoch + 1;
  env.fw.epoch = env.backend.epoch;
  @(posedge rst_n);
  env.apb.lock.put();
  env.fw.init();
  env.fw.turn.put();
endtask

task automatic scenario_quiesce();
  cw_top_env env;
  cw_tb_iscsi_params params;
  quiesce_settings settings;
  quiesce_axi_monitor monitor;
  quiesce_round round;
  cw_tb_rng rng;
  int unsigned value;
  bit hung;

  env = new("quiesce", rx_if, tx_if, axi_if, apb_if);
  params = new();
  apply_params(env, params);
  settings = new();
  settings.read_plusargs();
  if ($value$plusargs("backend_min=%d", value)) env.backend.min_latency = value;
  if ($value$plusargs("backend_max=%d", value)) env.backend.max_latency = value;
  if ($value$plusargs("i2t_drop=%d", value)) env.network.i2t.drop_ppm = value;
  if ($value$plusargs("i2t_reorder=%d", value)) env.network.i2t.reorder_ppm = value;
  if ($value$plusargs("t2i_drop=%d", value)) env.network.t2i.drop_ppm = value;
  if ($value$plusargs("read_jitter=%d", value)) env.dram.read_jitter = value;
  if ($value$plusargs("write_jitter=%d", value)) env.dram.write_jitter = value;
  rng = new(env.seed * 7919 + 3);
  monitor = new(axi_if, env.layout);
  begin
    quiesce_completion_count completions = new(monitor);
    env.backend.listeners.push_back(completions);
  end
  $display(
      "quiesce: seed %0d, %0d rounds of %0d commands at depth %0d, up to %0d blocks, %0d%% WRITEs, aim %s, login %0d, loss %0d/%0d ppm, backend %0d to %0d cycles",
      env.seed, settings.rounds, settings.commands, settings.depth, settings.most_blocks,
      settings.write_percent, settings.aim.name(), settings.login, env.network.i2t.drop_ppm,
      env.network.i2t.reorder_ppm, env.backend.min_latency, env.backend.max_latency);

  env.start();
  fork
    monitor.run();
  join_none
  dump_at(env);
  reset_block(16, 1);
  env.fw.init();

  // Stop rounds
  for (int unsigned number = 0; number < settings.rounds; number++) begin
    string where;
    round = new(env, settings, rng, params, number);
    round.open_links(settings.login);
    round.start_traffic();
    quiesce_wait_stop_point(round, settings, monitor, rng, where);
    quiesce_stop(env, round, settings, monitor, where, hung);
    quiesce_reset(env, round, hung);
  end

  // A last round runs to its end, so the block is shown to serve after the resets
  round = new(env, settings, rng, params, settings.rounds);
  round.open_links(0);
  round.start_traffic();
  while (!round.traffic_done) @(posedge clk);

  $display(
      "quiesce: %0d stops, %0d hung, %0d idle with a burst open, %0d with a request after idle; %0d after the traffic, %0d during a login, %0d without the aimed access; longest drain %0d cycles",
      settings.stops, settings.hung, settings.unsettled, settings.noisy, settings.after_traffic,
      settings.during_login, settings.aim_missed, settings.longest_drain);
  foreach (settings.findings[i]) $display("quiesce: finding %0d: %s", i, settings.findings[i]);
  if (settings.findings.size() != 0)
    cw_tb_report::fail("quiesce", $sformatf("%0d findings over %0d stops, %0d of them hung",
                                            settings.findings.size(), settings.stops, settings.hung));
  if (settings.login && settings.during_login == 0)
    cw_tb_report::fail("quiesce", "no stop landed during a login");
  if (settings.aim != AIM_NONE && settings.aim_missed == settings.stops)
    cw_tb_report::fail("quiesce", "no stop followed its aimed access");
  env.finish();
endtask
