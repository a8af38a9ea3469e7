// Connection recovery at level 2

// Wait until a task has moved some of its data, but not all of it
task automatic erl_wait_partway(cw_top_env env, cw_tb_iscsi_task entry, bit placed_only,
                                int unsigned data_ins, int unsigned bytes);
  for (int waited = 0;; waited++) begin
    if (entry.done) $fatal(1, "%s: ITT 0x%08x ended before the drop", env.name, entry.itt);
    if (entry.is_read && entry.next_data_sn >= data_ins) break;
    if (entry.is_write && entry.r2t_count >= 1 && env.placement.bytes_placed >= bytes) break;
    if (waited > 2000000)
      $fatal(1, "%s: ITT 0x%08x moved no data (%0d Data-In, %0d R2Ts)", env.name, entry.itt,
             entry.next_data_sn, entry.r2t_count);
    @(posedge clk);
  end
endtask

// A READ or WRITE whose connection firmware drops partway, then the initiator reinstates the
// connection and reassigns the task. With +spoil=1 a Data-In after the reassignment fails its
// data digest and is asked for again. With +rdata=1 the initiator sends an R-Data SNACK for the
// READ right after the reassignment, while its Data-In arrive on the new connection. The block
// finishes those Data-In, resends the READ from the acknowledged DataSN with the new segment
// length and ends with a SCSI Response that carries the SNACK Tag.
task automatic scenario_drop();
  cw_top_env env;
  cw_tb_iscsi_params params;
  cw_top_link link;
  cw_top_link relink;
  cw_tb_iscsi_erl erl;
  cw_tb_iscsi_erl rerl;
  erl_watch watch;
  cw_tb_iscsi_task entry;
  bytes_t data;
  string kind = "read";
  int unsigned new_mrdsl = 0;
  int unsigned spoil = 0;
  int unsigned rdata = 0;
  bit [63:0] lba = 64'h4000;

  void'($value$plusargs("kind=%s", kind));
  void'($value$plusargs("new_mrdsl=%d", new_mrdsl));
  void'($value$plusargs("spoil=%d", spoil));
  void'($value$plusargs("rdata=%d", rdata));
  erl_start({"erl_drop_", kind}, env, params);
  env.tcp_cfg.allow_reset = 1;
  erl_open(env, params, link, erl, watch);
  if (link.params.error_recovery_level != 2) $fatal(1, "%s: needs ERL 2", env.name);
  env.read_check(link, 64'h100, 8);

  // Start the transfer and drop its connection partway
  if (kind == "read") entry = link.session.read(link.conn, 0, lba, 2048);
  else begin
    data  = cw_top_env::pattern_data(524288, 41);
    entry = link.session.write(link.conn, 0, lba, data);
  end
  erl_wait_partway(env, entry, kind != "read", 8, 65536);
  $display("%s: dropping at DataSN %0d, %0d R2Ts, %0d bytes placed", env.name,
           entry.next_data_sn, entry.r2t_count, env.placement.bytes_placed);
  erl_drop(env, link, erl);

  // Reinstate, optionally with a smaller segment limit, and reassign
  erl_reinstate(env, link, relink, rerl, new_mrdsl);
  if (spoil != 0) begin
    rerl.spoil_received_opcode = ISCSI_DATA_IN;
    rerl.spoil_received_skip = 2;
    rerl.spoil_received = spoil;
  end
  erl_reassign(env, erl, rerl, 1);

  // R-Data SNACK after the reassignment, while the Data-In arrive on the new connection
  if (rdata != 0) begin
    if (kind != "read" || new_mrdsl == 0)
      $fatal(1, "%s: an R-Data SNACK needs a READ and +new_mrdsl", env.name);
    link.session.rdata_snack(relink.conn, entry, 32'h0000_5a5a);
    $display("%s: R-Data SNACK sent for ITT 0x%08x at DataSN %0d, resend expected from DataSN %0d",
             env.name, entry.itt, entry.next_data_sn, entry.rdata_data_sn);
  end
  erl_wait(env, rerl, entry, 2000000, {kind, " after reassignment"});
  if (rdata != 0) begin
    int unsigned expected = (entry.length - (entry.rdata_data_sn == 0 ? 0 :
                             entry.data_end[entry.rdata_data_sn-1]) + new_mrdsl - 1) / new_mrdsl;
    if (watch.rejects.size() != 0)
      $fatal(1, "%s: %0d Rejects after the R-Data SNACK", env.name, watch.rejects.size());
    if (!entry.rdata_resending || entry.rdata_resent != expected)
      $fatal(1, "%s: %0d Data-In resent after the R-Data SNACK, expected %0d of at most %0d bytes",
             env.name, entry.rdata_resent, expected, new_mrdsl);
    $display("%s: %0d Data-In resent from DataSN %0d, then the SCSI Response with the SNACK Tag",
             env.name, entry.rdata_resent, entry.rdata_data_sn);
  end
  if (kind == "read") erl_expect_read(env, entry, "reassigned READ");
  else begin
    if (entry.status != 0) $fatal(1, "%s: WRITE status 0x%02x", env.name, entry.status);
    erl_expect_flash(env, lba, data, "reassigned WRITE");
  end
  if (spoil != 0 && (rerl.data_digest_errors != spoil || rerl.data_snacks != spoil))
    $fatal(1, "%s: after reassignment: %s", env.name, rerl.summary());
  $display("%s: %s finished on the new connection: %s", env.name, kind, rerl.summary());

  env.read_check(relink, lba, 64);
  erl_finish(env, rerl);
endtask

// A header digest error in a Data-In at the initiator: the connection is given up, reinstated,
// and its READ goes on (level 2) or is issued again as a new task (level 1)
task automatic scenario_header_digest_in();
  cw_top_env env;
  cw_tb_iscsi_params params;
  cw_top_link link;
  cw_top_link relink;
  cw_tb_iscsi_erl erl;
  cw_tb_iscsi_erl rerl;
  erl_watch watch;
  cw_tb_iscsi_task entry;
  bit [63:0] lba = 64'h5000;

  erl_start("erl_header_digest_in", env, params);
  env.tcp_cfg.allow_reset = 1;
  erl_open(env, params, link, erl, watch);
  if (!link.conn.header_digest) $fatal(1, "%s: needs header digests", env.name);

  // Spoil the header of the third Data-In of a 256 KiB READ
  erl.spoil_header_opcode = ISCSI_DATA_IN;
  erl.spoil_header_skip = 2;
  erl.spoil_header = 1;
  entry = link.session.read(link.conn, 0, lba, 512);
  for (int waited = 0; !erl.failed; waited++) begin
    if (waited > 1000000) $fatal(1, "%s: no header digest error seen", env.name);
    @(posedge clk);
  end
  $display("%s: header digest error at DataSN %0d, connection given up", env.name,
           entry.next_data_sn);

  // The new login drops the old connection at the target
  env.allowed_events[$sformatf("%0d:%s", link.index, "EVT_DROPPED")] = 1;
  erl_reinstate(env, link, relink, rerl);
  if (env.fw.reinstated != 1) $fatal(1, "%s: firmware saw no reinstatement", env.name);

  // The block resets the connection that the initiator gave up, and the capture check allows
  // that one reset
  for (int waited = 0; !link.tcp.reset_received; waited++) begin
    if (waited > 400000) $fatal(1, "%s: the given-up connection was not reset", env.name);
    @(posedge clk);
  end
  env.pcap_options.push_back($sformatf("--allow-reset %0d", link.port));
  $display("%s: given-up connection from port %0d reset by the block", env.name, link.port);
  if (link.params.error_recovery_level == 2) begin
    erl_reassign(env, erl, rerl, 1);
    erl_wait(env, rerl, entry, 2000000, "READ after reassignment");
    erl_expect_read(env, entry, "reassigned READ");
  end else begin
    cw_tb_iscsi_task again;
    link.session.tasks.delete(entry.itt);
    env.board.forget_task(link.params.session, entry.itt);
    again = link.session.read(relink.conn, 0, lba, 512);
    erl_wait(env, rerl, again, 2000000, "READ issued again");
    erl_expect_read(env, again, "READ issued again");
  end
  $display("%s: READ complete after reinstatement at ERL %0d", env.name,
           link.params.error_recovery_level);

  env.read_check(relink, lba, 16);
  erl_finish(env, rerl);
endtask
