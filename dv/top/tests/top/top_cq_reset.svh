// First completion doorbell after a reset and set-up

// A READ is still at the backend when the block and its AXI port are reset. After the set-up the
// backend completes it with the old epoch at index 0 of the completion ring and writes 1 to
// RegBeCqDoorbell. The block must read that entry and drop it, so RegBeCqHead reads 1.
task automatic scenario_cq_reset();
  cw_top_env env;
  cw_tb_iscsi_params params;
  cw_top_link link;
  cw_tb_iscsi_task late;
  bytes_t data;
  bit [31:0] head;
  bit [15:0] old_epoch;
  longint unsigned rung;
  longint unsigned bound = 2000;

  void'($value$plusargs("bound=%d", bound));
  env = new("top_cq_reset", rx_if, tx_if, axi_if, apb_if);
  params = new();
  apply_params(env, params);
  $display("top_cq_reset: seed %0d, RegBeCqHead must read 1 within %0d cycles of the doorbell",
           env.seed, bound);

  env.start();
  dump_at(env);
  reset_block(16, 1);
  env.fw.init();
  env.open_link(link, params);

  // Traffic before the reset
  env.read_check(link, 64'h100, 16);
  data = cw_top_env::pattern_data(16384, 5);
  env.write_check(link, 64'h2000, data);
  env.read_check(link, 64'h2000, 32);
  env.apb.read(RegBeCqHead, head);
  $display("top_cq_reset: RegBeCqHead reads %0d after the traffic", head[15:0]);

  // One READ left at the backend
  env.backend.min_latency = 200000;
  env.backend.max_latency = 200000;
  late = link.session.read(link.conn, 0, 64'h3000, 8);
  for (int waited = 0; env.backend.outstanding() == 0; waited++) begin
    if (waited > 200000) $fatal(1, "top_cq_reset: the READ never reached the backend");
    @(posedge clk);
  end
  if (env.backend.outstanding() != 1)
    $fatal(1, "top_cq_reset: %0d backend commands outstanding, expected 1",
           env.backend.outstanding());

  // Reset with the AXI port, so every connection is forgotten
  env.fw.running = 0;
  fork
    reset_block(16, 1);
  join_none
  @(negedge rst_n);
  env.drop_links();
  env.backend.reset(1);
  old_epoch = env.backend.epoch;
  env.backend.epoch = old_epoch + 16'd1;
  env.fw.epoch = env.backend.epoch;
  env.backend.min_latency = 100;
  env.backend.max_latency = 400;
  @(posedge rst_n);
  $display("top_cq_reset: reset with the READ at the backend, epoch %0d to %0d", old_epoch,
           env.fw.epoch);

  // Set-up, then check the ring state it starts from
  env.fw.init();
  if (env.layout.backend_cq_shift == 0)
    $fatal(1, "top_cq_reset: the completion ring needs RegBeCqShift above 0");
  env.apb.read(RegBeCqHead, head);
  if (head[15:0] != 0)
    $fatal(1, "top_cq_reset: RegBeCqHead reads %0d after the reset, expected 0", head[15:0]);

  // Old-epoch completion at index 0 and its doorbell
  env.backend.flush_stale();
  if (env.backend.completion_tail() != 1 || env.backend.stale_completions != 1)
    $fatal(1, "top_cq_reset: backend tail %0d after %0d stale completions, expected 1 and 1",
           env.backend.completion_tail(), env.backend.stale_completions);
  rung = env.backend.cq_doorbell_cycles[env.backend.cq_doorbell_cycles.size()-1];
  $display("top_cq_reset: stale completion written at index 0, doorbell 1 at cycle %0d", rung);

  // The head must pass the dropped entry
  do begin
    env.apb.read(RegBeCqHead, head);
    if (head[15:0] != 1 && cw_tb_time::cycle - rung > bound)
      $fatal(1, "top_cq_reset: RegBeCqHead reads %0d %0d cycles after the doorbell, expected 1",
             head[15:0], cw_tb_time::cycle - rung);
  end while (head[15:0] != 1);
  $display("top_cq_reset: RegBeCqHead reads 1 after %0d cycles", cw_tb_time::cycle - rung);

  // A new login and traffic on the same rings
  env.open_link(link, params);
  env.read_check(link, 64'h3000, 8);
  data = cw_top_env::pattern_data(8192, 6);
  env.write_check(link, 64'h5000, data);
  env.read_check(link, 64'h5000, 16);
  env.apb.read(RegBeCqHead, head);
  if (head[15:0] != 16'(env.backend.completion_tail()))
    $fatal(1, "top_cq_reset: RegBeCqHead reads %0d, the backend's tail is %0d", head[15:0],
           env.backend.completion_tail());
  $display("top_cq_reset: traffic after the reset served, RegBeCqHead %0d", head[15:0]);
  env.finish();
endtask
