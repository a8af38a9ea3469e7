// Reset after a quiesce and in mid-traffic, each followed by an access in the first cycle

// Start a register read and a MAC frame in the first cycle after reset and check that no port
// takes a transfer before the init sweep has finished
task automatic first_cycle_checks(cw_top_env env);
  cw_tb_frame  frame = new();
  int unsigned waited = 0;
  for (int i = 0; i < 60; i++) frame.data.push_back(i < 6 ? 8'hff : 8'(i));
  frame.data[6]  = 8'h02;
  frame.data[12] = 8'h88;
  frame.data[13] = 8'hb5;
  env.mac_rx.put(frame);
  env.apb.lock.get();

  // Setup phase and first frame beat driven from the edge that ends reset
  @(posedge rst_n);
  env.mac_rx.offer_now();
  apb_if.psel <= 1'b1;
  apb_if.penable <= 1'b0;
  apb_if.pwrite <= 1'b0;
  apb_if.paddr <= RegId;
  @(posedge clk);
  if (rx_if.tvalid !== 1'b1) $fatal(1, "first cycle after reset: no MAC frame offered");
  if (rx_if.tready !== 1'b0)
    $fatal(1, "first cycle after reset: s_axis_rx_tready is %b", rx_if.tready);
  if (apb_if.pready !== 1'b0) $fatal(1, "first cycle after reset: pready is %b", apb_if.pready);
  if (axi_if.awvalid !== 1'b0 || axi_if.arvalid !== 1'b0 || axi_if.wvalid !== 1'b0)
    $fatal(1, "first cycle after reset: AXI request valid");
  if (tx_if.tvalid !== 1'b0) $fatal(1, "first cycle after reset: MAC transmit valid");
  apb_if.penable <= 1'b1;

  // The read must wait out the init sweep and then answer
  do begin
    @(posedge clk);
    if (++waited > 20000)
      $fatal(1, "register read from the first cycle after reset never answered");
  end while (apb_if.pready !== 1'b1);
  if (apb_if.pslverr || apb_if.prdata != BlockId)
    $fatal(
        1,
        "ID read started in the first cycle after reset returned 0x%08x, error %0d",
        apb_if.prdata,
        apb_if.pslverr
    );
  apb_if.psel <= 1'b0;
  apb_if.penable <= 1'b0;
  env.apb.lock.put();
  $display("top_reset: ID read from the first cycle after reset answered after %0d cycles",
           waited + 1);
endtask

task automatic scenario_reset();
  cw_top_env env;
  cw_tb_iscsi_params params;
  cw_top_link link;
  cw_tb_iscsi_task open[$];
  bytes_t data;
  int unsigned mode;

  void'($value$plusargs("mode=%d", mode));
  env = new("top_reset", rx_if, tx_if, axi_if, apb_if);
  params = new();
  apply_params(env, params);
  env.backend.min_latency = 2000;
  env.backend.max_latency = 6000;
  $display("top_reset: seed %0d, %s", env.seed,
           mode == 0 ? "reset after a quiesce" : "reset in mid-traffic with the AXI port");

  env.start();
  dump_at(env);
  reset_block(16, 1);
  env.fw.init();
  env.open_link(link, params);
  env.read_check(link, 64'h100, 16);

  // Traffic that is still running when reset comes
  data = cw_top_env::pattern_data(65536, 9);
  open.push_back(link.session.write(link.conn, 0, 64'h4000, data));
  open.push_back(link.session.read(link.conn, 0, 64'h8000, 128));
  open.push_back(link.session.read(link.conn, 0, 64'h9000, 128));
  if (mode == 0) begin
    foreach (open[i]) link.session.wait_done(open[i]);
    env.fw.quiesce();
    if (env.backend.outstanding() != 0) $fatal(1, "backend busy after the quiesce");
    fork
      reset_block(16, 0);
    join_none
  end else begin
    for (int waited = 0; env.backend.outstanding() == 0; waited++) begin
      if (waited > 2000000) $fatal(1, "no backend command outstanding to reset under");
      @(posedge clk);
    end
    $display("top_reset: reset with %0d backend commands outstanding", env.backend.outstanding());
    fork
      reset_block(16, 1);
    join_none
  end

  // Every connection is forgotten by the reset
  env.fw.running = 0;
  @(negedge rst_n);
  env.drop_links();
  env.backend.reset(mode == 1);
  env.backend.epoch = env.backend.epoch + 1;
  env.fw.epoch = env.backend.epoch;
  first_cycle_checks(env);

  // New epoch; the old completions arrive after it and must be dropped
  env.fw.init();
  env.backend.flush_stale();
  env.open_link(link, params);
  env.read_check(link, 64'h4000, 128);
  data = cw_top_env::pattern_data(32768, 10);
  env.write_check(link, 64'hA000, data);
  env.read_check(link, 64'hA000, 64);
  $display("top_reset: new login after reset served, %0d stale completions delivered",
           env.backend.stale_completions);
  env.finish();
endtask
