// Command latency of a Command PDU in mid-segment

// Cycle of every accepted receive beat of the frames that start with a SCSI Command PDU
class top_command_beats;
  virtual cw_tb_axis_if vif;
  longint unsigned frame_beats[$][$];
  cw_tb_segment frames[$];

  task run();
    bytes_t data;
    longint unsigned beats[$];
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        data.delete();
        beats.delete();
        continue;
      end
      if (!(vif.tvalid && vif.tready)) continue;
      beats.push_back(cw_tb_time::cycle);
      for (int lane = 0; lane < 8; lane++) if (vif.tkeep[lane]) data.push_back(vif.tdata[8*lane+:8]);
      if (!vif.tlast) continue;
      begin
        cw_tb_segment segment = new();
        if (segment.parse(data) == PARSE_OK && segment.payload.size() > 0 &&
            segment.payload[0][5:0] == ISCSI_SCSI_CMD) begin
          frames.push_back(segment);
          frame_beats.push_back(beats);
        end
      end
      data.delete();
      beats.delete();
    end
  endtask
endclass

// One 4 KiB READ at a time, queued together with an immediate ping of 1000 bytes, so the Command
// PDU is followed by the ping in the same segment. The figure runs from the beat that carries the
// last byte of the Command PDU to the AW of the backend doorbell, and every sample must stay within
// the 80-cycle target.
task automatic scenario_latency_mid();
  cw_top_env env;
  cw_tb_iscsi_params params;
  cw_top_link link;
  top_command_beats monitor;
  longint unsigned figures[$];
  longint unsigned total = 0;
  int unsigned samples = 8;
  int unsigned trailing = 1000;

  void'($value$plusargs("samples=%d", samples));
  env = new("top_latency_mid", rx_if, tx_if, axi_if, apb_if);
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
  env.open_link(link, params);
  monitor = new();
  monitor.vif = rx_if;
  fork
    monitor.run();
  join_none

  for (int unsigned sample = 0; sample < samples; sample++) begin
    cw_tb_iscsi_task entry;
    cw_tb_iscsi_task ping;
    cw_tb_segment segment;
    bytes_t data = cw_top_env::pattern_data(trailing, 500 + sample);
    longint unsigned mark;
    longint unsigned doorbell;
    int unsigned first_frame;
    int unsigned command_bytes = ISCSI_BHS_BYTES + (link.conn.header_digest ? 4 : 0);
    int unsigned last_byte;
    repeat (2000) @(posedge clk);
    mark = cw_tb_time::cycle;
    first_frame = monitor.frames.size();
    entry = link.session.read(link.conn, 0, 64'(sample) * 8, 8);
    ping = link.session.ping(link.conn, data, 1);
    link.session.wait_done(entry);
    link.session.wait_done(ping);
    if (monitor.frames.size() != first_frame + 1)
      $fatal(1, "top_latency_mid: sample %0d: %0d frames start with a Command PDU", sample,
             monitor.frames.size() - first_frame);
    segment = monitor.frames[first_frame];
    if (segment.payload.size() < command_bytes + trailing)
      $fatal(1, "top_latency_mid: sample %0d: the Command PDU's segment has %0d bytes, not %0d",
             sample, segment.payload.size(), command_bytes + trailing);
    last_byte = segment.tcp_offset + segment.tcp_header_length + command_bytes - 1;
    doorbell = first_after(env.backend.doorbell_aw_cycles, mark);
    if (doorbell == 0) $fatal(1, "top_latency_mid: sample %0d: no doorbell", sample);
    figures.push_back(doorbell - monitor.frame_beats[first_frame][last_byte/8]);
    total += figures[$];
    $display("top_latency_mid: sample %0d: %0d payload bytes after the Command PDU, %0d cycles from its last byte to the doorbell AW",
             sample, segment.payload.size() - command_bytes, figures[$]);
  end
  if (figures.size() == 0) $fatal(1, "top_latency_mid: no sample, so the figure cannot be checked");
  figures.sort();
  $display("top_latency_mid: command in mid-segment to backend: median %0d, worst %0d cycles over %0d samples",
           figures[figures.size()/2], figures[$], samples);
  if (figures[$] > 80)
    $fatal(1, "top_latency_mid: worst %0d cycles from the last byte of a Command PDU to its doorbell, above 80",
           figures[$]);
  env.finish();
endtask
