// Command latency of two Command PDUs in one segment

// Receive beat that carried the last byte of one SCSI Command PDU
class top_pair_end;
  bit [31:0] itt;
  bit [15:0] port;
  longint unsigned cycle;
  int unsigned frame;
  int unsigned position;
  bit ends_segment;
endclass

// Stamp the end of every Command PDU in the received frames that start with one, and every AW of
// the backend doorbell. Both ports are stamped from one counter in one process, because stamps
// that different processes take from the shared cycle count can differ by one in the same cycle.
class top_pair_monitor;
  virtual cw_tb_axis_if vif;
  virtual cw_tb_axi_if axi;
  bit [39:0] doorbell_address;
  bit header_digest;
  bit data_digest;
  top_pair_end ends[$];
  int unsigned commands_in_frame[$];
  bit walk_fits[$];
  longint unsigned doorbells[$];
  local longint unsigned cycle;

  task run();
    bytes_t data;
    longint unsigned beats[$];
    forever begin
      @(posedge vif.clk);
      cycle++;

      // Count doorbell writes as the backend model does
      if (axi.rst_n && axi.awvalid && axi.awready && axi.awaddr[39:4] == doorbell_address[39:4])
        doorbells.push_back(cycle);

      // Collect the receive beats of a frame
      if (!vif.rst_n) begin
        data.delete();
        beats.delete();
        continue;
      end
      if (!(vif.tvalid && vif.tready)) continue;
      beats.push_back(cycle);
      for (int lane = 0; lane < 8; lane++) if (vif.tkeep[lane]) data.push_back(vif.tdata[8*lane+:8]);
      if (!vif.tlast) continue;
      take(data, beats);
      data.delete();
      beats.delete();
    end
  endtask

  local function void take(const ref bytes_t data, const ref longint unsigned beats[$]);
    cw_tb_segment segment = new();
    int unsigned start;
    int unsigned offset = 0;
    int unsigned commands = 0;
    int unsigned frame = commands_in_frame.size();
    if (segment.parse(data) != PARSE_OK || segment.payload.size() < ISCSI_BHS_BYTES) return;
    if (segment.payload[0][5:0] != ISCSI_SCSI_CMD) return;
    start = segment.tcp_offset + segment.tcp_header_length;

    // Walk the PDUs of the payload
    while (offset + ISCSI_BHS_BYTES <= segment.payload.size()) begin
      bytes_t header = segment.payload[offset:offset+ISCSI_BHS_BYTES-1];
      int unsigned length = cw_tb_iscsi_pdu::wire_length(header, header_digest, data_digest);
      if (header[0][5:0] == ISCSI_SCSI_CMD && offset + length <= segment.payload.size()) begin
        top_pair_end entry = new();
        entry.itt = cw_tb_util::get32(header, 16);
        entry.port = segment.src_port;
        entry.cycle = beats[(start+offset+length-1)/8];
        entry.frame = frame;
        entry.position = commands;
        entry.ends_segment = offset + length == segment.payload.size();
        ends.push_back(entry);
        commands++;
      end
      offset += length;
    end
    commands_in_frame.push_back(commands);
    walk_fits.push_back(offset == segment.payload.size());
  endfunction

  // Find the end of a Command PDU seen since a given entry
  function top_pair_end find(int unsigned since, bit [15:0] port, bit [31:0] itt);
    for (int unsigned i = since; i < ends.size(); i++)
    if (ends[i].port == port && ends[i].itt == itt) return ends[i];
    return null;
  endfunction
endclass

// Number of the doorbell write that submitted each backend entry, by the entry's LBA
class top_pair_submissions extends cw_top_backend_listener;
  int unsigned doorbell_of_lba[bit [63:0]];

  virtual function void submitted(cw_top_backend_command command);
    doorbell_of_lba[command.entry.lba] = command.doorbell_number;
  endfunction
endclass

// Two 4 KiB READs queued at once, so both Command PDUs go in one segment. Each figure runs from the
// receive beat that carries the last byte of a Command PDU to the AW of the doorbell write that
// submitted its backend entry, and every figure must stay within the 80-cycle target.
task automatic scenario_command_pair();
  cw_top_env env;
  cw_tb_iscsi_params params;
  cw_top_link links[$];
  cw_top_link link;
  top_pair_monitor monitor;
  top_pair_submissions submissions;
  longint unsigned figures[2][$];
  string names[2] = '{"first", "second"};
  string misses[$];
  int unsigned samples = 32;
  int unsigned connections = 4;
  int unsigned digests = 0;
  bit ipv6;
  bit vlan;

  void'($value$plusargs("samples=%d", samples));
  void'($value$plusargs("connections=%d", connections));
  void'($value$plusargs("digests=%d", digests));
  void'($value$plusargs("ipv6=%d", ipv6));
  void'($value$plusargs("vlan=%d", vlan));
  if (samples == 0 || connections == 0)
    $fatal(1, "top_command_pair: %0d samples on %0d connections measure nothing", samples,
           connections);
  env = new("top_command_pair", rx_if, tx_if, axi_if, apb_if);
  params = new();
  env.set_mtu(9000);
  env.tcp_cfg.delack_segments = 1;
  apply_params(env, params);

  // Set DRAM to 16 cycles, the MAC transmit side always ready and the backend to 300 cycles
  env.dram.read_latency = 16;
  env.dram.write_latency = 16;
  env.dram.read_jitter = 0;
  env.dram.write_jitter = 0;
  env.dram.ready_low_ppm = 0;
  env.dram.response_stall_ppm = 0;
  env.mac_tx.close_cycles = 0;
  env.mac_tx.backpressure_ppm = 0;
  env.backend.min_latency = 300;
  env.backend.max_latency = 300;
  submissions = new();
  env.backend.listeners.push_back(submissions);
  $display("top_command_pair: %0d samples on %0d connections of their own sessions, IPv%0d, VLAN %0d, digests %0d",
           samples, connections, ipv6 ? 6 : 4, vlan, digests);

  // Bring up and log in
  env.start();
  monitor = new();
  monitor.vif = rx_if;
  monitor.axi = axi_if;
  monitor.doorbell_address = env.layout.backend_sq_doorbell;
  fork
    monitor.run();
  join_none
  dump_at(env);
  reset_block(16, 1);
  env.fw.init();
  for (int unsigned index = 0; index < connections; index++) begin
    env.open_link(link, params, ipv6, vlan);
    if (digests != 0 && !(link.conn.header_digest && link.conn.data_digest))
      $fatal(1, "top_command_pair: connection %0d logged in without both digests", index);
    links.push_back(link);
  end
  monitor.header_digest = links[0].conn.header_digest;
  monitor.data_digest = links[0].conn.data_digest;

  // Measure both Command PDUs of each segment
  for (int unsigned sample = 0; sample < samples; sample++) begin
    cw_tb_iscsi_task reads[2];
    top_pair_end ends[2];
    longint unsigned doorbells[2];
    string last;
    int unsigned since;
    link = links[sample%connections];
    repeat (2000) @(posedge clk);
    since = monitor.ends.size();
    reads[0] = link.session.read(link.conn, 0, 64'h4000 + 64'(sample) * 16, 8);
    reads[1] = link.session.read(link.conn, 0, 64'h4008 + 64'(sample) * 16, 8);
    link.session.wait_done(reads[0]);
    link.session.wait_done(reads[1]);

    // Check that both Command PDUs shared one segment, in order
    foreach (reads[k]) begin
      ends[k] = monitor.find(since, link.port, reads[k].itt);
      if (ends[k] == null)
        $fatal(1, "top_command_pair: sample %0d: the %s Command PDU (ITT 0x%08x) was not seen whole in a frame that starts with a Command PDU",
               sample, names[k], reads[k].itt);
      if (!submissions.doorbell_of_lba.exists(reads[k].lba))
        $fatal(1, "top_command_pair: sample %0d: the %s command reached no backend doorbell",
               sample, names[k]);
    end
    if (ends[0].frame != ends[1].frame)
      $fatal(1, "top_command_pair: sample %0d: the Command PDUs went in frames %0d and %0d, not in one segment",
             sample, ends[0].frame, ends[1].frame);
    if (monitor.commands_in_frame[ends[0].frame] != 2)
      $fatal(1, "top_command_pair: sample %0d: the segment holds %0d Command PDUs, not 2", sample,
             monitor.commands_in_frame[ends[0].frame]);
    if (!monitor.walk_fits[ends[0].frame])
      $fatal(1, "top_command_pair: sample %0d: the PDUs of the segment do not end with its payload",
             sample);
    if (ends[0].position != 0 || ends[1].position != 1)
      $fatal(1, "top_command_pair: sample %0d: the first READ's Command PDU is not first in its segment",
             sample);

    // Take the figures
    foreach (reads[k]) begin
      int unsigned number = submissions.doorbell_of_lba[reads[k].lba];
      if (number >= monitor.doorbells.size())
        $fatal(1, "top_command_pair: sample %0d: doorbell write %0d of the %s command was not stamped",
               sample, number, names[k]);
      doorbells[k] = monitor.doorbells[number];
      if (doorbells[k] < ends[k].cycle)
        $fatal(1, "top_command_pair: sample %0d: the %s doorbell AW at cycle %0d precedes its Command PDU's end at cycle %0d",
               sample, names[k], doorbells[k], ends[k].cycle);
      figures[k].push_back(doorbells[k] - ends[k].cycle);
    end
    last = ends[1].ends_segment ? "ends" : "does not end";
    $display("top_command_pair: sample %0d on connection %0d: first Command PDU %0d cycles, second %0d cycles from its last byte to its doorbell AW, last bytes %0d cycles apart, second %s the segment",
             sample, link.index, figures[0][$], figures[1][$], ends[1].cycle - ends[0].cycle, last);
  end

  // Report each figure against the target
  foreach (figures[k]) begin
    longint unsigned total = 0;
    longint unsigned sorted[$] = figures[k];
    if (sorted.size() == 0) begin
      misses.push_back($sformatf("no sample of the %s Command PDU", names[k]));
      continue;
    end
    sorted.sort();
    foreach (sorted[i]) total += sorted[i];
    $display("top_command_pair: %s Command PDU of the segment to backend: %0d samples, min %0d, max %0d, mean %0.1f cycles (target 80)",
             names[k], sorted.size(), sorted[0], sorted[$], real'(total) / real'(sorted.size()));
    if (sorted[$] > 80)
      misses.push_back($sformatf("%s Command PDU of the segment took up to %0d cycles", names[k],
                                 sorted[$]));
  end
  if (misses.size() > 0) begin
    foreach (misses[i]) $display("top_command_pair: ERROR %s, target 80", misses[i]);
    $fatal(1, "top_command_pair: %0d of 2 command latency figures miss the 80-cycle target",
           misses.size());
  end
  env.finish();
endtask
