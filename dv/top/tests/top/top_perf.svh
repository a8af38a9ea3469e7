// Latency and throughput figures

// Cycle of the MAC beat that ends the first PDU of each receive frame with payload
longint unsigned perf_first_pdu_end[$];
int unsigned perf_first_pdu_bytes = 48;

// Probe stamps along the command path
longint unsigned probe_segment[$];
longint unsigned probe_store_read[$];
longint unsigned probe_chunk[$];
longint unsigned probe_header_request[$];
longint unsigned probe_header_answer[$];
longint unsigned probe_pdu_end[$];
longint unsigned probe_entry_request[$];
longint unsigned probe_entry_aw[$];
longint unsigned probe_entry_b[$];

// First entry of a list at or after a cycle
function automatic longint unsigned first_after(longint unsigned list[$], longint unsigned cycle);
  foreach (list[i]) if (list[i] >= cycle) return list[i];
  return 0;
endfunction

// Record the beat that carries the last byte of each frame's first PDU
task automatic perf_watch_first_pdu();
  bytes_t data;
  longint unsigned beats[$];
  forever begin
    @(posedge clk);
    if (rx_if.rst_n && rx_if.tvalid && rx_if.tready) begin
      beats.push_back(cw_tb_time::cycle);
      for (int lane = 0; lane < 8; lane++)
      if (rx_if.tkeep[lane]) data.push_back(rx_if.tdata[8*lane+:8]);
      if (rx_if.tlast) begin
        cw_tb_segment segment = new();
        if (segment.parse(data) == PARSE_OK && segment.payload.size() >= perf_first_pdu_bytes) begin
          int unsigned last_byte;
          last_byte = segment.tcp_offset + segment.tcp_header_length + perf_first_pdu_bytes - 1;
          perf_first_pdu_end.push_back(beats[last_byte/8]);
        end
        data.delete();
        beats.delete();
      end
    end
  end
endtask

// Stamp the handshakes of the command path inside the block
task automatic perf_probe();
  logic [39:0] entry_addr;
  logic [4:0] entry_id;
  bit entry_open;
  bit entry_issued;
  entry_open   = 0;
  entry_issued = 0;
  entry_addr   = '0;
  entry_id     = '0;
`ifdef CW_NETLIST
  // Refuse the probe on a netlist, because the unit interfaces it watches are flattened there
  $fatal(1, "top_perf: +probe needs the RTL, the netlist has no unit interfaces");
`else
  forever begin
    @(posedge clk);
    if (bench.dut.rx_segment.valid && bench.dut.rx_segment.ready)
      probe_segment.push_back(cw_tb_time::cycle);
    if (bench.dut.fs_read_req.valid && bench.dut.fs_read_req.ready)
      probe_store_read.push_back(cw_tb_time::cycle);
    if (bench.dut.rx_chunk.valid && bench.dut.rx_chunk.ready && bench.dut.rx_chunk.data.first)
      probe_chunk.push_back(cw_tb_time::cycle);
    if (bench.dut.hdr_req.valid && bench.dut.hdr_req.ready)
      probe_header_request.push_back(cw_tb_time::cycle);
    if (bench.dut.hdr_rsp.valid && bench.dut.hdr_rsp.ready)
      probe_header_answer.push_back(cw_tb_time::cycle);
    if (bench.dut.pdu_end.valid && bench.dut.pdu_end.ready)
      probe_pdu_end.push_back(cw_tb_time::cycle);
    if (bench.dut.dma_wr_task.req_valid && bench.dut.dma_wr_task.req_ready &&
        bench.dut.dma_wr_task.req.region == REGION_BACKEND_SQ) begin
      probe_entry_request.push_back(cw_tb_time::cycle);
      entry_addr   = bench.dut.dma_wr_task.req.addr;
      entry_open   = 1;
      entry_issued = 0;
    end
    if (axi_if.bvalid && axi_if.bready && entry_issued && axi_if.bid == entry_id) begin
      probe_entry_b.push_back(cw_tb_time::cycle);
      entry_issued = 0;
    end
    if (axi_if.awvalid && axi_if.awready && entry_open && axi_if.awaddr == entry_addr) begin
      probe_entry_aw.push_back(cw_tb_time::cycle);
      entry_id     = axi_if.awid;
      entry_open   = 0;
      entry_issued = 1;
    end
  end
`endif
endtask

// Print where the cycles of one command went
function automatic void perf_probe_report(string label, int unsigned sample, longint unsigned start,
                                          longint unsigned doorbell);
  longint unsigned stamps[10];
  string names[10];
  string line;
  names = '{
      "segment",
      "store read",
      "chunk",
      "header request",
      "header answer",
      "PDU end",
      "entry request",
      "entry AW",
      "entry B",
      "doorbell AW"
  };
  stamps[0] = first_after(probe_segment, start);
  stamps[1] = first_after(probe_store_read, start);
  stamps[2] = first_after(probe_chunk, start);
  stamps[3] = first_after(probe_header_request, start);
  stamps[4] = first_after(probe_header_answer, start);
  stamps[5] = first_after(probe_pdu_end, start);
  stamps[6] = first_after(probe_entry_request, start);
  stamps[7] = first_after(probe_entry_aw, start);
  stamps[8] = first_after(probe_entry_b, start);
  stamps[9] = doorbell;
  line = $sformatf("top_perf: probe %s %0d:", label, sample);
  foreach (stamps[i]) line = {line, $sformatf(" %s %0d", names[i], stamps[i] - start)};
  $display("%s", line);
endfunction

task automatic scenario_perf();
  cw_top_env env;
  cw_tb_iscsi_params params;
  cw_top_link links[$];
  cw_top_link link;
  cw_tb_iscsi_task open[$];
  longint unsigned command_worst = 0;
  longint unsigned command_best = '1;
  longint unsigned command_sum = 0;
  longint unsigned middle_worst = 0;
  longint unsigned middle_best = '1;
  longint unsigned middle_sum = 0;
  longint unsigned data_worst = 0;
  string misses[$];
  longint unsigned started;
  longint unsigned cycles;
  real gbps;
  int unsigned samples = 64;
  int unsigned connections = 4;
  bit probe = 0;

  void'($value$plusargs("samples=%d", samples));
  void'($value$plusargs("connections=%d", connections));
  probe = $test$plusargs("probe");
  if (samples < 64) $fatal(1, "the latency figures need at least 64 samples, %0d asked", samples);
  if (connections < 2)
    $fatal(1, "the latency figures need several connections, %0d asked", connections);
  env = new("top_perf", rx_if, tx_if, axi_if, apb_if);
  params = new();
  env.set_mtu(9000);
  env.tcp_cfg.delack_segments = 1;
  apply_params(env, params);
  env.backend.min_latency = 200;
  env.backend.max_latency = 200;

  env.start();
  dump_at(env);
  reset_block(16, 1);
  env.fw.init();
  for (int unsigned index = 0; index < connections; index++) begin
    env.open_link(link, params);
    links.push_back(link);
  end
  perf_first_pdu_bytes = links[0].conn.header_digest ? 52 : 48;
  fork
    perf_watch_first_pdu();
    perf_probe();
  join_none

  // Latency: one 4 KiB READ at a time, each Command PDU ending its segment
  for (int unsigned sample = 0; sample < samples; sample ++) begin
    cw_tb_iscsi_task entry;
    longint unsigned mark;
    longint unsigned command_end;
    longint unsigned doorbell;
    longint unsigned completion;
    longint unsigned first_byte;
    link = links[sample%connections];
    repeat (2000) @(posedge clk);
    mark  = cw_tb_time::cycle;
    entry = link.session.read(link.conn, 0, 64'(sample) * 8, 8);
    link.session.wait_done(entry);
    command_end = first_after(env.rx_payload_end, mark);
    doorbell = first_after(env.backend.doorbell_aw_cycles, mark);
    completion = first_after(env.backend.cq_doorbell_cycles, mark);
    first_byte = 0;
    foreach (env.tx_payload_start[i])
    if (env.tx_payload_start[i] >= completion && env.tx_payload_opcode[i][5:0] == OP_DATA_IN) begin
      first_byte = env.tx_payload_start[i];
      break;
    end
    if (command_end == 0 || doorbell == 0 || completion == 0 || first_byte == 0)
      $fatal(
          1,
          "latency sample %0d incomplete: command %0d, doorbell %0d, completion %0d, Data-In %0d",
          sample,
          command_end,
          doorbell,
          completion,
          first_byte
      );
    $display(
        "top_perf: sample %0d on connection %0d: command to doorbell AW %0d cycles, completion doorbell to Data-In byte 0 %0d cycles",
        sample, link.index, doorbell - command_end, first_byte - completion);
    if (probe) perf_probe_report("end", sample, command_end, doorbell);
    if (doorbell - command_end > command_worst) command_worst = doorbell - command_end;
    if (doorbell - command_end < command_best) command_best = doorbell - command_end;
    command_sum += doorbell - command_end;
    if (first_byte - completion > data_worst) data_worst = first_byte - completion;
  end

  // Latency in mid-segment: two READs sent at once share a segment, and the first is measured
  for (int unsigned sample = 0; sample < samples; sample ++) begin
    cw_tb_iscsi_task first;
    cw_tb_iscsi_task second;
    longint unsigned mark;
    longint unsigned command_end;
    longint unsigned segment_end;
    longint unsigned doorbell;
    link = links[sample%connections];
    repeat (2000) @(posedge clk);
    mark   = cw_tb_time::cycle;
    first  = link.session.read(link.conn, 0, 64'h1000 + 64'(sample) * 16, 8);
    second = link.session.read(link.conn, 0, 64'h1008 + 64'(sample) * 16, 8);
    link.session.wait_done(first);
    link.session.wait_done(second);
    command_end = first_after(perf_first_pdu_end, mark);
    segment_end = first_after(env.rx_payload_end, mark);
    doorbell = first_after(env.backend.doorbell_aw_cycles, mark);
    if (command_end == 0 || doorbell == 0 || segment_end == 0)
      $fatal(
          1,
          "mid-segment sample %0d incomplete: command %0d, segment end %0d, doorbell %0d",
          sample,
          command_end,
          segment_end,
          doorbell
      );
    // Both commands must have shared the frame, or the sample measures nothing in mid-segment
    if (segment_end == command_end)
      $fatal(
          1,
          "mid-segment sample %0d: the first command ended its frame at cycle %0d",
          sample,
          command_end
      );
    $display(
        "top_perf: mid-segment sample %0d on connection %0d: command to doorbell AW %0d cycles, %0d after the segment end",
        sample, link.index, doorbell - command_end, doorbell - segment_end);
    if (probe) perf_probe_report("middle", sample, command_end, doorbell);
    if (doorbell - command_end > middle_worst) middle_worst = doorbell - command_end;
    if (doorbell - command_end < middle_best) middle_best = doorbell - command_end;
    middle_sum += doorbell - command_end;
  end
  $display(
      "top_perf: command to backend, PDU ending its segment: %0d samples on %0d connections, best %0d, mean %0.1f, worst %0d cycles (target 80)",
      samples, connections, command_best, real'(command_sum) / real'(samples), command_worst);
  $display(
      "top_perf: command to backend, PDU in mid-segment: %0d samples on %0d connections, best %0d, mean %0.1f, worst %0d cycles (target 80)",
      samples, connections, middle_best, real'(middle_sum) / real'(samples), middle_worst);
  $display("top_perf: worst completion to Data-In %0d cycles (target 120)", data_worst);

  // Throughput: 64 KiB READs, then WRITEs, four outstanding, on one connection
  link = links[0];
  for (int pass = 0; pass < 2; pass++) begin
    started = cw_tb_time::cycle;
    open.delete();
    for (int unsigned k = 0; k < 16; k++) begin
      while (open.size() >= 4) begin
        foreach (open[i])
        if (open[i].done) begin
          open.delete(i);
          break;
        end
        @(posedge clk);
      end
      if (pass == 0) open.push_back(link.session.read(link.conn, 0, 64'h10000 + 64'(k) * 128, 128));
      else begin
        bytes_t data;
        data = cw_top_env::pattern_data(65536, k);
        open.push_back(link.session.write(link.conn, 0, 64'h20000 + 64'(k) * 128, data));
      end
    end
    foreach (open[i]) link.session.wait_done(open[i]);
    cycles = cw_tb_time::cycle - started;
    gbps   = real'(16 * 65536 * 8) / (real'(cycles) * 2.56);
    $display("top_perf: 16 x 64 KiB %s on one connection in %0d cycles, %0.2f Gb/s of SCSI data",
             pass == 0 ? "READ " : "WRITE", cycles, gbps);
  end

  // Check every latency figure against its target, and report throughput only
  if (command_worst > 80)
    misses.push_back($sformatf(
                     "a Command PDU that ends its segment took %0d cycles to the backend, target 80",
                     command_worst));
  if (middle_worst > 80)
    misses.push_back($sformatf(
                     "a Command PDU in mid-segment took %0d cycles to the backend, target 80",
                     middle_worst));
  if (data_worst > 120)
    misses.push_back($sformatf("completion to Data-In took %0d cycles, target 120", data_worst));
  if (misses.size() > 0) begin
    foreach (misses[i]) $display("top_perf: ERROR %s", misses[i]);
    $fatal(1, "top_perf: %0d latency figures miss their targets", misses.size());
  end
  env.finish();
endtask
