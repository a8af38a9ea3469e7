// Quiesce while a digest write-back waits behind an open slot write

bit quiesce_traffic_halt;
bit quiesce_traffic_halted;

// tcptx holds the data digest write-back of a PDU while pdutx still writes a slot of its connection
function automatic bit digest_write_back_waits();
  return bench.dut.u_tcptx.u_fetch.wb_request_q && !bench.dut.u_tcptx.u_fetch.wb_raised_q &&
      bench.dut.u_tcptx.u_fetch.slot_writes[bench.dut.u_tcptx.u_fetch.wb_conn_q];
endfunction

// Keep READs and WRITEs open at the given depth until told to halt
task automatic quiesce_traffic(cw_top_link link, cw_tb_rng rng, int unsigned depth,
                               bit [63:0] lba_base);
  cw_tb_iscsi_task open[$];
  bit [63:0] busy_lba[$];
  int unsigned issued = 0;
  while (!quiesce_traffic_halt) begin
    int unsigned blocks;
    bit [63:0] lba;
    bit overlap;

    // Retire finished commands; each must have passed
    for (int i = open.size() - 1; i >= 0; i--)
    if (open[i].done) begin
      if (open[i].status != 0)
        $fatal(1, "command ITT 0x%08x ended with status 0x%02x", open[i].itt, open[i].status);
      open.delete(i);
      busy_lba.delete(i);
    end
    if (open.size() >= depth) begin
      @(posedge clk);
      continue;
    end

    // Mostly READs, so Data-In with data digests leave back to back
    blocks = rng.range(1, 64);
    do begin
      lba = lba_base + 64'(rng.range(0, 1023)) * 8;
      overlap = 0;
      foreach (busy_lba[i]) if (lba + 64'(blocks) > busy_lba[i] && lba < busy_lba[i] + 64) overlap = 1;
    end while (overlap);
    if (rng.range(0, 3) != 0) open.push_back(link.session.read(link.conn, 0, lba, blocks));
    else begin
      bytes_t data;
      data = cw_top_env::pattern_data(blocks * 512, issued);
      open.push_back(link.session.write(link.conn, 0, lba, data));
    end
    busy_lba.push_back(lba);
    issued++;
  end
  $display("top_quiesce: traffic halted after %0d commands, %0d still open", issued, open.size());
  quiesce_traffic_halted = 1;
endtask

task automatic scenario_quiesce();
  cw_top_env env;
  cw_tb_iscsi_params params;
  cw_top_link link;
  cw_tb_rng rng;
  bytes_t data;
  int unsigned stops = 4;
  longint unsigned bound = 20000;
  int unsigned depth = 8;
  int unsigned landed = 0;

  void'($value$plusargs("stops=%d", stops));
  void'($value$plusargs("bound=%d", bound));
  void'($value$plusargs("depth=%d", depth));
  env = new("top_quiesce", rx_if, tx_if, axi_if, apb_if);
  params = new();
  apply_params(env, params);
  if (!env.policy.digests) $fatal(1, "the quiesce runs need digests, give +digests=1");
  rng = new(env.seed + 1000);
  env.backend.min_latency = 50;
  env.backend.max_latency = 400;
  $display("top_quiesce: seed %0d, %0d stops, idle expected within %0d cycles", env.seed, stops,
           bound);

  env.start();
  dump_at(env);
  reset_block(16, 1);
  env.fw.init();

  for (int unsigned round = 0; round < stops; round++) begin
    int unsigned hold;
    int unsigned held;
    longint unsigned waited;
    longint unsigned stop_cycle;
    bit [31:0] status;
    bit in_window;

    // Traffic on a fresh LBA range of a new connection
    env.open_link(link, params);
    quiesce_traffic_halt = 0;
    quiesce_traffic_halted = 0;
    fork
      quiesce_traffic(link, rng, depth, 64'(round + 1) << 16);
    join_none

    // Wait until the write-back has waited for a drawn number of cycles
    hold = rng.range(0, 8);
    held = 0;
    waited = 0;
    while (held <= hold) begin
      @(posedge clk);
      held = digest_write_back_waits() ? held + 1 : 0;
      if (++waited > 4000000) $fatal(1, "no digest write-back waited behind a slot write");
    end
    quiesce_traffic_halt = 1;
    env.apb.lock.get();

    // Note whether the stop lands inside the wait
    fork
      begin
        while (!bench.dut.cfg_bus.cfg.stop) @(posedge clk);
        in_window = digest_write_back_waits();
        stop_cycle = cw_tb_time::cycle;
      end
    join_none
    begin
      bit [31:0] unused;
      bit slave_error;
      env.apb.access(1, RegCtrl,
                     (32'd1 << CtrlStopBit) | (32'd1 << CtrlBackendEnableBit) |
                     (32'd1 << CtrlBackendDrainedBit), unused, slave_error, 1);
      if (slave_error) $fatal(1, "pslverr on the stop write");
    end
    env.apb.lock.put();
    while (!bench.dut.cfg_bus.cfg.stop) @(posedge clk);
    @(posedge clk);
    if (in_window) landed++;

    // Idle must follow within the bound
    do begin
      env.apb.read(RegStatus, status);
      if (cw_tb_time::cycle - stop_cycle > bound)
        $fatal(1, "stop %0d: RegStatus idle not set within %0d cycles of the stop", round, bound);
    end while (!status[StatusIdleBit]);
    waited = cw_tb_time::cycle - stop_cycle;
    if (!env.dram.idle()) $fatal(1, "stop %0d: idle set with AXI transfers outstanding", round);

    // Nothing starts on AXI while the stop stays set
    for (int unsigned cycle = 0; cycle < 2000; cycle++) begin
      @(posedge clk);
      if (axi_if.arvalid || axi_if.awvalid || axi_if.wvalid)
        $fatal(1, "stop %0d: AXI transfer started after idle", round);
    end
    env.apb.read(RegStatus, status);
    if (!status[StatusIdleBit]) $fatal(1, "stop %0d: idle fell while stopped", round);
    $display("top_quiesce: stop %0d at cycle %0d, %s the write-back wait, idle after %0d cycles",
             round, stop_cycle, in_window ? "inside" : "outside", waited);
    while (!quiesce_traffic_halted) @(posedge clk);

    // Reset the block alone, as firmware may once idle is seen
    env.fw.running = 0;
    fork
      reset_block(16, 0);
    join_none
    @(negedge rst_n);
    env.drop_links();
    env.backend.reset(1);
    env.backend.epoch = env.backend.epoch + 1;
    env.fw.epoch = env.backend.epoch;
    @(posedge rst_n);
    env.fw.init();
    env.backend.flush_stale();
  end
  if (landed == 0) $fatal(1, "no stop landed while the digest write-back waited");
  $display("top_quiesce: %0d of %0d stops landed while the digest write-back waited", landed, stops);

  // The block works again after the last reset
  env.open_link(link, params);
  data = cw_top_env::pattern_data(32768, 11);
  env.write_check(link, 64'hA000, data);
  env.read_check(link, 64'hA000, 64);
  $display("top_quiesce: new login after the last reset served");
  env.finish();
endtask
