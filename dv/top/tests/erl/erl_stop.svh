// Transmit state across a stop, a drop and the reuse of a connection index

// One frame from the MAC transmit port, with its first and last beat
class stop_frame;
  longint unsigned first_beat;
  longint unsigned last_beat;
  bit aborted;
  bit tcp;
  bit has_vlan;
  bit [15:0] vlan_tci;
  bit [127:0] dst_ip;
  bit [15:0] src_port;
  bit [15:0] dst_port;
  bit [31:0] seq;
  bit [7:0] flags;
  int unsigned payload;

  function string summary();
    return $sformatf("%sframe to port %0d, seq %0d, %0d bytes, flags 0x%02x, beats %0d to %0d",
                     aborted ? "aborted " : "", dst_port, seq, payload, flags, first_beat,
                     last_beat);
  endfunction
endclass

// Every frame the block sends, whole or aborted, and the first AXI error responses
class stop_monitor;
  virtual cw_tb_axis_if tx;
  virtual cw_tb_axi_if axi;
  virtual cw_top_apb_if apb;
  stop_frame frames[$];
  longint unsigned erl_commands[$];
  bit read_error_seen;
  bit write_error_seen;
  longint unsigned read_error_at;
  longint unsigned write_error_at;

  // Take ports and sequence from the header also when an aborted frame fails its checksum
  static function stop_frame decode(const ref bytes_t data, input bit aborted);
    stop_frame frame = new();
    cw_tb_segment segment = new();
    cw_tb_parse_e result = segment.parse(data);
    frame.aborted = aborted;
    frame.has_vlan = segment.has_vlan;
    frame.vlan_tci = segment.vlan_tci;
    if (result == PARSE_OK || result == PARSE_BAD_TCP_CHECKSUM) begin
      int unsigned offset = segment.tcp_offset;
      frame.tcp = 1;
      frame.dst_ip = segment.dst_ip;
      frame.src_port = cw_tb_util::get16(data, offset);
      frame.dst_port = cw_tb_util::get16(data, offset + 2);
      frame.seq = cw_tb_util::get32(data, offset + 4);
      frame.flags = data[offset+13];
      frame.payload = result == PARSE_OK ? segment.payload.size() :
          segment.ip_offset + segment.ip_length - offset - segment.tcp_header_length;
    end
    return frame;
  endfunction

  task run();
    bytes_t data;
    bit in_frame;
    longint unsigned first;
    forever begin
      @(posedge tx.clk);
      if (axi.rst_n && axi.rvalid && axi.rready && axi.rresp[1] && !read_error_seen) begin
        read_error_seen = 1;
        read_error_at = cw_tb_time::cycle;
      end
      if (axi.rst_n && axi.bvalid && axi.bready && axi.bresp[1] && !write_error_seen) begin
        write_error_seen = 1;
        write_error_at = cw_tb_time::cycle;
      end
      if (apb.psel && apb.penable && apb.pready && apb.pwrite && apb.paddr == cw_fw_pkg::RegErlCmd)
        erl_commands.push_back(cw_tb_time::cycle);
      if (!tx.rst_n) begin
        data.delete();
        in_frame = 0;
        continue;
      end
      if (tx.tvalid && tx.tready) begin
        if (!in_frame) first = cw_tb_time::cycle;
        in_frame = 1;
        for (int lane = 0; lane < 8; lane++) if (tx.tkeep[lane]) data.push_back(tx.tdata[8*lane+:8]);
        if (tx.tlast) begin
          stop_frame frame = decode(data, tx.tuser);
          frame.first_beat = first;
          frame.last_beat = cw_tb_time::cycle;
          frames.push_back(frame);
          data.delete();
          in_frame = 0;
        end
      end
    end
  endtask
endclass

// READs and WRITEs on one connection until told to stop
class stop_traffic;
  virtual cw_tb_axis_if vif;
  cw_top_link link;
  cw_tb_rng rng;
  int unsigned depth = 6;
  int unsigned most_blocks = 64;
  int unsigned read_percent = 50;
  bit [63:0] lba_base;
  bit stop;
  bit check_status = 1;
  int unsigned issued;
  int unsigned finished;
  cw_tb_iscsi_task open[$];

  task run();
    while (!stop) begin
      if (open.size() < depth) begin
        bit [63:0] lba = lba_base + 64'(issued) * 64'(most_blocks);
        int unsigned blocks = rng.range(1, most_blocks);
        if (rng.range(1, 100) > read_percent) begin
          bytes_t data = cw_top_env::pattern_data(blocks * 512, issued + 300);
          open.push_back(link.session.write(link.conn, 0, lba, data));
        end else open.push_back(link.session.read(link.conn, 0, lba, blocks));
        issued++;
      end
      for (int i = 0; i < open.size();) begin
        if (open[i].done) begin
          if (check_status && open[i].status != 0)
            cw_tb_report::fail(link.conn.name, $sformatf("ITT 0x%08x ended with status 0x%02x",
                                                         open[i].itt, open[i].status));
          open.delete(i);
          finished++;
        end else i++;
      end
      @(posedge vif.clk);
    end
  endtask
endclass

// Start the frame monitor of a scenario
task automatic stop_watch_frames(output stop_monitor monitor);
  stop_monitor started = new();
  started.tx  = tx_if;
  started.axi = axi_if;
  started.apb = apb_if;
  monitor = started;
  fork
    started.run();
  join_none
endtask

// Frames of one connection that leave after its stop. After an AXI error the stop is at the
// error response, after a drop at the write of RegErlCmd, each plus the slack. Later, only the one
// RST of a drop may leave.
function automatic int unsigned stop_late_frames(stop_monitor monitor, bit [15:0] port,
                                                 longint unsigned stopped_at, bit drop,
                                                 output string first);
  int unsigned late = 0;
  int unsigned resets = 0;
  foreach (monitor.frames[i]) begin
    stop_frame frame = monitor.frames[i];
    if (!frame.tcp || frame.dst_port != port || frame.first_beat <= stopped_at) continue;
    if (drop && frame.flags[2] && resets == 0) begin
      resets++;
      continue;
    end
    if (late == 0) first = frame.summary();
    late++;
  end
  return late;
endfunction

// Two sessions with READ and WRITE traffic. +cause=read answers the next task buffer read (a
// Data-In payload) with SLVERR, +cause=write the next task buffer write, and +cause=drop has
// firmware drop a connection with a READ in flight. The stopped connection must send nothing
// afterwards but the RST of a drop. The slack covers the block's own latency from the error
// response or the register write to the stop.
task automatic scenario_stop_frames();
  cw_top_env env;
  cw_tb_iscsi_params params;
  cw_top_link links[2];
  cw_tb_iscsi_erl erls[2];
  erl_watch watches[2];
  stop_traffic traffic[2];
  stop_monitor monitor;
  cw_tb_dram_error error;
  cw_top_link stopped;
  string cause = "read";
  string first;
  int unsigned slack = 64;
  int unsigned read_percent = 50;
  int unsigned late;
  int unsigned events_before;
  int hit = -1;
  longint unsigned stopped_at;

  void'($value$plusargs("cause=%s", cause));
  void'($value$plusargs("slack=%d", slack));
  void'($value$plusargs("read_percent=%d", read_percent));
  erl_start($sformatf("erl_stop_%s", cause), env, params);
  env.tcp_cfg.allow_reset = 1;
  stop_watch_frames(monitor);
  for (int s = 0; s < 2; s++) begin
    erl_open(env, params, links[s], erls[s], watches[s]);
    traffic[s] = new();
    traffic[s].vif = rx_if;
    traffic[s].link = links[s];
    traffic[s].rng = new(env.seed * 7 + 64'(s));
    traffic[s].lba_base = 64'(s) << 20;
    traffic[s].read_percent = read_percent;
  end
  fork
    traffic[0].run();
    traffic[1].run();
  join_none
  repeat (30000) @(posedge clk);
  events_before = env.fw.events.size();

  if (cause == "drop") begin
    // Drop the first connection while one of its READs is partway
    cw_tb_iscsi_task reading;
    for (int waited = 0; reading == null; waited++) begin
      foreach (traffic[0].open[i])
        if (traffic[0].open[i].is_read && !traffic[0].open[i].done &&
            traffic[0].open[i].read_data.size() > 0)
          reading = traffic[0].open[i];
      if (waited > 400000) $fatal(1, "%s: no READ in flight on connection %0d", env.name,
                                  links[0].index);
      @(posedge clk);
    end
    stopped = links[0];
    traffic[0].stop = 1;
    traffic[0].check_status = 0;
    erl_drop(env, stopped, erls[0]);
    if (monitor.erl_commands.size() == 0)
      $fatal(1, "%s: the monitor saw no write of RegErlCmd", env.name);
    stopped_at = monitor.erl_commands[monitor.erl_commands.size()-1] + longint'(slack);
  end else begin
    error = env.dram.inject(
        env.layout.task_buffer_base,
        env.layout.task_buffer_base + (40'(TaskCount) << env.layout.task_buffer_shift) - 1,
        AXI_SLVERR, 1, cause == "read", cause == "write");
    for (int waited = 0; error.hits == 0; waited++) begin
      if (waited > 1000000) $fatal(1, "%s: no task buffer %s met the error", env.name, cause);
      @(posedge clk);
    end
    for (int waited = 0; hit < 0; waited++) begin
      for (int i = events_before; i < env.fw.events.size(); i++)
        if (env.fw.events[i].kind == EVT_AXI_ERROR) hit = int'(env.fw.events[i].conn);
      if (waited > 200000) $fatal(1, "%s: no EVT_AXI_ERROR after the error response", env.name);
      @(posedge clk);
    end
    for (int s = 0; s < 2; s++)
      if (links[s].index == hit) begin
        stopped = links[s];
        traffic[s].stop = 1;
        traffic[s].check_status = 0;
        env.allowed_events[$sformatf("%0d:EVT_AXI_ERROR", hit)] = 1;
        env.allowed_events[$sformatf("%0d:EVT_DROPPED", hit)] = 1;
      end
    if (stopped == null) $fatal(1, "%s: EVT_AXI_ERROR names connection %0d", env.name, hit);
    stopped.conn.paused = 1;
    stopped_at = (cause == "read" ? monitor.read_error_at : monitor.write_error_at) + longint'(slack);
    for (int waited = 0; !env.fw.conns[stopped.index].down; waited++) begin
      if (waited > 400000) $fatal(1, "%s: connection %0d not down after the AXI error", env.name,
                                  stopped.index);
      @(posedge clk);
    end
  end
  $display("%s: connection %0d stopped by the %s at cycle %0d", env.name, stopped.index, cause,
           stopped_at);

  // Let the other session run on, then look at what left the stopped connection
  repeat (60000) @(posedge clk);
  late = stop_late_frames(monitor, stopped.port, stopped_at, cause == "drop", first);

  // Print the connection's frames around its stop
  foreach (monitor.frames[i])
    if (monitor.frames[i].tcp && monitor.frames[i].dst_port == stopped.port &&
        monitor.frames[i].last_beat + 2000 > stopped_at)
      $display("%s: %s", env.name, monitor.frames[i].summary());
  if (late != 0)
    $fatal(1, "%s: %0d frames of connection %0d left after its stop at cycle %0d, first: %s",
           env.name, late, stopped.index, stopped_at, first);

  // Let the other session complete its commands
  for (int s = 0; s < 2; s++) begin
    if (links[s] == stopped) continue;
    traffic[s].stop = 1;
    foreach (traffic[s].open[i]) erl_wait(env, erls[s], traffic[s].open[i], 1000000, "command");
    foreach (traffic[s].open[i])
      if (traffic[s].open[i].status != 0)
        $fatal(1, "%s: ITT 0x%08x status 0x%02x", env.name, traffic[s].open[i].itt,
               traffic[s].open[i].status);
    $display("%s: connection %0d finished %0d commands", env.name, links[s].index,
             traffic[s].issued);
  end
  $display("%s: nothing left connection %0d after its stop; capture check not run, because the stopped connection is abandoned",
           env.name, stopped.index);
  env.pcap.close();
  env.impairments.close();
  $display("TEST PASSED");
  $finish;
endtask

// Checks the Login Responses of one use of a connection index against the CmdSN its initiator
// sent
class stop_login_check extends cw_tb_iscsi_observer;
  cw_tb_iscsi_session session;
  int unsigned checked;

  virtual function void arrived(string connection, cw_tb_iscsi_pdu pdu);
    if (pdu.opcode() != ISCSI_LOGIN_RSP || !pdu.header_digest_ok) return;
    checked++;
    if (pdu.exp_cmd_sn() != session.cmd_sn)
      cw_tb_report::fail("login_check", $sformatf(
                         "%s: Login Response with ExpCmdSN %0d, firmware wrote %0d", connection,
                         pdu.exp_cmd_sn(), session.cmd_sn));
  endfunction
endclass

// A connection carries traffic and is dropped with a READ in flight, closed and deleted, and its
// index is handed over again for a new session with a new tuple, other digests and another
// VLAN setting, three times. Every frame of a use must carry its own VLAN setting, and every PDU
// its own numbers and digests. +ring_shift sets the size of the transmit rings.
task automatic scenario_index_reuse();
  cw_top_env env;
  cw_tb_iscsi_params params;
  cw_top_link link;
  cw_tb_iscsi_erl erl;
  erl_watch watch;
  stop_monitor monitor;
  stop_login_check login;
  cw_top_link uses[$];
  longint unsigned reset_at[$];
  cw_tb_rng rng;
  int unsigned index;
  int unsigned reuses = 3;
  int unsigned ring_shift = 8;
  int unsigned checked_frames = 0;

  void'($value$plusargs("reuses=%d", reuses));
  void'($value$plusargs("ring_shift=%d", ring_shift));
  erl_start("erl_index_reuse", env, params);
  env.layout.tx_ring_shift = ring_shift;
  env.tcp_cfg.allow_reset = 1;
  rng = new(env.seed * 13 + 5);
  stop_watch_frames(monitor);

  for (int turn = 0; turn <= reuses; turn++) begin
    cw_tb_iscsi_params offer = params.copy();
    cw_tb_iscsi_task entries[$];
    cw_tb_iscsi_task reading;
    bit vlan = turn % 2 == 1;
    offer.header_digest = turn % 2 == 0 ? "CRC32C" : "None";
    offer.data_digest = turn % 3 == 0 ? "None" : "CRC32C";

    // Log in on the reused index with a new tuple and a CmdSN of its own
    if (turn > 0) env.fw.reuse_indices.push_back(index);
    link = new();
    env.start_link(link, offer, 0, vlan, 16'(100 + turn * 7));
    link.session.start_cmd_sn(rng.next32());
    login = new();
    login.session = link.session;
    link.session.observers.push_back(login);
    env.finish_link(link);
    erl = new(link.conn);
    watch = new();
    link.session.observers.push_back(watch);
    if (turn == 0) index = link.index;
    else if (link.index != index)
      $fatal(1, "%s: use %0d got connection %0d, expected %0d", env.name, turn, link.index, index);
    uses.push_back(link);
    $display("%s: use %0d of connection %0d: port %0d, VLAN %0d, digests %0d/%0d, CmdSN %0d",
             env.name, turn, index, link.port, vlan, link.conn.header_digest,
             link.conn.data_digest, link.session.cmd_sn);

    // Run traffic, then drop with a READ in flight
    for (int i = 0; i < 8; i++) begin
      bit [63:0] lba = 64'(turn * 4096 + i * 64);
      if (i % 2 == 0) begin
        bytes_t data = cw_top_env::pattern_data(512 * rng.range(1, 48), turn * 100 + i);
        entries.push_back(link.session.write(link.conn, 0, lba, data));
      end else entries.push_back(link.session.read(link.conn, 0, lba, rng.range(1, 48)));
    end
    foreach (entries[i]) begin
      erl_wait(env, erl, entries[i], 1000000, "command");
      if (entries[i].status != 0)
        $fatal(1, "%s: ITT 0x%08x status 0x%02x", env.name, entries[i].itt, entries[i].status);
    end
    if (turn == reuses) break;
    reading = link.session.read(link.conn, 0, 64'(turn * 4096 + 2048), 128);
    for (int waited = 0; reading.read_data.size() == 0; waited++) begin
      if (waited > 400000 || reading.done)
        $fatal(1, "%s: the READ to drop was not in flight", env.name);
      @(posedge clk);
    end
    erl_drop(env, link, erl);
    reset_at.push_back(cw_tb_time::cycle);
    link.session.tasks.delete(reading.itt);
    env.board.forget_task(link.params.session, reading.itt);
    foreach (env.links[i])
      if (env.links[i] == link) begin
        env.links.delete(i);
        break;
      end

    // Let firmware serve the down event with CONN_CLOSE and the table delete
    repeat (20000) @(posedge clk);
  end

  // Check each use's VLAN setting, and that nothing of an old use follows its RST
  foreach (monitor.frames[i]) begin
    stop_frame frame = monitor.frames[i];
    if (!frame.tcp || frame.aborted) continue;
    foreach (uses[u]) begin
      if (frame.dst_port != uses[u].port) continue;
      checked_frames++;
      if (frame.has_vlan != uses[u].tcp.has_vlan || frame.has_vlan && frame.vlan_tci != uses[u].tcp.vlan_tci)
        $fatal(1, "%s: use %0d of connection %0d has VLAN %0d (TCI %0d), a frame carries VLAN %0d (TCI %0d): %s",
               env.name, u, index, uses[u].tcp.has_vlan, uses[u].tcp.vlan_tci, frame.has_vlan,
               frame.vlan_tci, frame.summary());
      if (u < reset_at.size() && frame.first_beat > reset_at[u] && !frame.flags[2])
        $fatal(1, "%s: use %0d of connection %0d sent a frame after its RST: %s", env.name, u,
               index, frame.summary());
    end
  end
  $display("%s: %0d uses of connection %0d, %0d frames checked", env.name, reuses + 1, index,
           checked_frames);
  erl_finish(env, erl);
endtask

// Two sessions and three connections, every transmit ring of two slots, 512-byte Data-In,
// READ and WRITE traffic and a MAC that stalls now and then
task automatic scenario_ring_two_slots();
  cw_top_env env;
  cw_tb_iscsi_params params;
  int unsigned sizes[$];
  int unsigned commands = 40;
  int unsigned stall_ppm = 150000;

  void'($value$plusargs("commands=%d", commands));
  void'($value$plusargs("stall_ppm=%d", stall_ppm));
  erl_start("erl_ring_two_slots", env, params);
  env.layout.tx_ring_shift = 1;
  env.mac_tx.backpressure_ppm = stall_ppm;
  params.max_recv_data_segment_length = 512;
  sizes.push_back(2);
  sizes.push_back(1);
  env.open_sessions(sizes, 0, 0, 0, 2, params);
  foreach (env.links[i])
    if (env.links[i].params.datain_segment_len != 512)
      $fatal(1, "%s: connection %0d has Data-In segments of %0d bytes", env.name,
             env.links[i].index, env.links[i].params.datain_segment_len);
  $display("%s: %0d connections with rings of two slots, MAC ready held low %0d ppm", env.name,
           env.links.size(), stall_ppm);
  env.all_traffic(commands, 8, 16, 50);
  foreach (env.groups[g])
    if (env.groups[g].finished != commands)
      $fatal(1, "%s: session %0d finished %0d of %0d commands", env.name, env.groups[g].index,
             env.groups[g].finished, commands);
  erl_finish(env, null);
endtask
