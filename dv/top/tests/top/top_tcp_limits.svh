// Retransmission and keepalive limits

// Counts the block's transmissions of each sequence number and its keepalive probes. A probe
// carries the sequence number one below the next new byte, with at most one byte.
class top_limit_watch extends cw_tb_net_rule;
  bit [15:0] port;
  bit silent;
  bit next_known;
  bit [31:0] next_new;
  int unsigned sent[bit [31:0]];
  int unsigned probes;
  int unsigned resets;

  virtual function cw_tb_net_action_e decide(cw_tb_frame frame, cw_tb_segment segment, bit parsed,
                                             int unsigned index);
    bit [31:0] finish;
    if (!parsed || segment.dst_port != port) return NET_DEFAULT;
    finish = segment.seq + 32'(segment.payload.size());
    if (segment.has(TCP_RST)) resets++;
    else if (silent && next_known && segment.seq == next_new - 32'd1 && segment.payload.size() <= 1)
      probes++;
    else if (segment.payload.size() > 0) begin
      if (!sent.exists(segment.seq)) sent[segment.seq] = 0;
      sent[segment.seq]++;
      if (!next_known || cw_tb_util::seq_lt(next_new, finish)) next_new = finish;
      next_known = 1;
    end
    return NET_DEFAULT;
  endfunction

  function int unsigned most_sent();
    int unsigned most = 0;
    foreach (sent[seq]) if (sent[seq] > most) most = sent[seq];
    return most;
  endfunction
endclass

task automatic scenario_tcp_limits();
  cw_top_env env;
  cw_tb_iscsi_params params;
  cw_top_link link;
  top_limit_watch watch;
  cw_tb_iscsi_task entry;
  string limit = "retransmission";
  conn_event_e expected;
  bit found = 0;
  int unsigned retx_limit = 2;
  int unsigned probes = 2;
  longint unsigned started;

  void'($value$plusargs("limit=%s", limit));
  void'($value$plusargs("retx_limit=%d", retx_limit));
  void'($value$plusargs("probes=%d", probes));
  if (limit != "retransmission" && limit != "keepalive")
    $fatal(1, "top_tcp_limits: unknown limit %s", limit);
  expected = limit == "keepalive" ? EVT_KEEPALIVE : EVT_RETX_LIMIT;
  env = new("top_tcp_limits", rx_if, tx_if, axi_if, apb_if);
  params = new();
  apply_params(env, params);
  watch = new();
  env.network.t2i.rule = watch;
  env.tcp_cfg.allow_reset = 1;

  // Short limits, so the drop comes within a few milliseconds
  env.fw.rto_max_us = 2000;
  env.fw.keepalive = limit == "keepalive";
  env.fw.extra_addresses.push_back(RegRetxLimit);
  env.fw.extra_values.push_back(retx_limit);
  env.fw.extra_addresses.push_back(RegKeepaliveIdle);
  env.fw.extra_values.push_back(1);
  env.fw.extra_addresses.push_back(RegKeepaliveIntvl);
  env.fw.extra_values.push_back(1);
  env.fw.extra_addresses.push_back(RegKeepaliveProbes);
  env.fw.extra_values.push_back(probes);
  $display("top_tcp_limits: seed %0d, %s limit, %0d retransmissions, %0d keepalive probes of 1 ms",
           env.seed, limit, retx_limit, probes);

  env.start();
  dump_at(env);
  reset_block(16, 1);
  env.fw.init();
  env.open_link(link, params);
  watch.port = link.port;
  env.read_check(link, 64'h100, 16);
  env.allowed_events[$sformatf("%0d:%s", link.index, expected.name())] = 1;
  env.pcap_options.push_back($sformatf("--allow-reset %0d", link.port));
  if (limit == "keepalive") env.pcap_options.push_back("--allow tcp.analysis.keep_alive");

  // Silence the initiator: every frame it sends from now on is lost
  if (limit == "retransmission") begin
    env.backend.min_latency = 20000;
    env.backend.max_latency = 20000;
    // A READ small enough to leave in the initial window, so the initiator receives all of it
    entry = link.session.read(link.conn, 0, 64'h800, 8);
    for (int waited = 0; env.backend.outstanding() == 0; waited++) begin
      if (waited > 200000) $fatal(1, "top_tcp_limits: the READ never reached the backend");
      @(posedge clk);
    end
  end else repeat (20000) @(posedge clk);
  env.network.i2t.drop_ppm = 1000000;
  watch.silent = 1;
  started = cw_tb_time::cycle;
  $display("top_tcp_limits: initiator silent from cycle %0d", started);

  // Wait for the down event and the reset
  for (int waited = 0; !found || !link.tcp.reset_received; waited++) begin
    if (waited > 4000000)
      $fatal(
          1,
          "top_tcp_limits: no %s event and reset within 4000000 cycles (%0d probes, %0d sent at most once)",
          expected.name(),
          watch.probes,
          watch.most_sent()
      );
    foreach (env.fw.events[i])
    if (int'(env.fw.events[i].conn) == link.index && env.fw.events[i].kind == expected) found = 1;
    @(posedge clk);
  end
  $display("top_tcp_limits: %s and reset %0d cycles after the silence began", expected.name(),
           cw_tb_time::cycle - started);

  // The READ was delivered before the ACKs were lost
  if (entry != null) begin
    bytes_t flash = env.backend.read_flash(env.layout.lun_namespace, 64'h800, 8 * 512);
    link.session.wait_done(entry, 400000);
    if (entry.status != 0 || entry.read_data != flash)
      $fatal(1, "top_tcp_limits: READ status 0x%02x or data differs from flash", entry.status);
  end

  // Count what the block sent before it gave up
  foreach (env.fw.events[i])
    if (int'(env.fw.events[i].conn) == link.index && env.fw.events[i].kind != expected &&
        env.fw.events[i].kind != EVT_CLOSED)
      $fatal(1, "top_tcp_limits: second down event %s", env.fw.events[i].kind.name());
  if (limit == "retransmission" && watch.most_sent() != retx_limit + 1)
    $fatal(
        1,
        "top_tcp_limits: a segment was sent %0d times, expected %0d with a limit of %0d",
        watch.most_sent(),
        retx_limit + 1,
        retx_limit
    );
  if (limit == "keepalive" && watch.probes != probes)
    $fatal(
        1,
        "top_tcp_limits: %0d keepalive probes before the drop, expected %0d",
        watch.probes,
        probes
    );
  $display("top_tcp_limits: %0d transmissions of one segment at most, %0d probes, %0d resets",
           watch.most_sent(), watch.probes, watch.resets);
  env.network.i2t.drop_ppm = 0;
  env.finish();
endtask
