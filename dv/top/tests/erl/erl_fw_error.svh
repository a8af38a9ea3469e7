// Read errors on firmware PDUs and status replays

// Fields of the AXI error registers, taken from the interface document
localparam bit [15:0] ErlRegAxiErrorInfo = 16'h0618;
localparam bit [15:0] ErlRegAxiErrorAddrLo = 16'h061C;
localparam bit [15:0] ErlRegAxiErrorAddrHi = 16'h0620;
localparam bit [15:0] ErlRegStatAxiErrors = RegStatBase + 16'h30;
localparam int unsigned ErlEventQueueDepth = 16;

// Length of the longest run of the DRAM's error byte in a frame
function automatic int unsigned fw_error_run(const ref bytes_t data, input bit [7:0] pattern,
                                             output int unsigned at);
  int unsigned longest = 0;
  int unsigned run = 0;
  at = 0;
  foreach (data[i]) begin
    run = data[i] == pattern ? run + 1 : 0;
    if (run > longest) begin
      longest = run;
      at = i + 1 - run;
    end
  end
  return longest;
endfunction

// Fails the run when a frame carries a beat's worth of the error byte. Whole frames are checked
// on their way to the initiator, before it decodes them, and aborted frames at the port.
class fw_error_tap extends cw_tb_frame_sink;
  cw_tb_frame_sink sink;
  bit [7:0] pattern = 8'hee;
  int unsigned longest_allowed = 7;
  int unsigned frames_checked;

  function void check(const ref bytes_t data, input string what);
    int unsigned at;
    int unsigned run = fw_error_run(data, pattern, at);
    frames_checked++;
    if (run > longest_allowed)
      cw_tb_report::fail("fw_error", $sformatf(
                         "%s of %0d bytes carries %0d bytes of 0x%02x from byte %0d: %s", what,
                         data.size(), run, pattern, at, cw_tb_util::hex(data, 0, 96)));
  endfunction

  virtual function void put(cw_tb_frame frame);
    check(frame.data, "frame");
    if (sink != null) sink.put(frame);
  endfunction

  task watch_aborted(virtual cw_tb_axis_if tx);
    bytes_t data;
    forever begin
      @(posedge tx.clk);
      if (!tx.rst_n) begin
        data.delete();
        continue;
      end
      if (tx.tvalid && tx.tready) begin
        for (int lane = 0; lane < 8; lane++) if (tx.tkeep[lane]) data.push_back(tx.tdata[8*lane+:8]);
        if (tx.tlast) begin
          if (tx.tuser) check(data, "aborted frame");
          data.delete();
        end
      end
    end
  endtask
endclass

// Queue a PDU from a DRAM address of the test's choice, BHS followed by the data segment
task automatic fw_error_submit(cw_top_env env, int unsigned conn, cw_tb_iscsi_pdu pdu,
                               bit [39:0] address, output int unsigned image_bytes);
  bytes_t image = pdu.bhs;
  int unsigned length = pdu.data.size();
  image[5] = length[23:16];
  image[6] = length[15:8];
  image[7] = length[7:0];
  foreach (pdu.data[i]) image.push_back(pdu.data[i]);
  image_bytes = image.size();
  env.dram.write_bytes(address, image);
  env.apb.write64(RegFwPduAddrLo, address);
  env.apb.write(RegFwPduLen, length);
  env.apb.write_retry(RegFwPduCtrl, cw_top_regs::fw_pdu_control(conn, 1, 0, 1));
endtask

// Stop firmware from popping events and drop connections until their down events fill the queue.
// With past_full the drops go on until one is refused or no candidate is left.
task automatic fw_error_fill_events(cw_top_env env, cw_top_link candidates[$], bit past_full);
  bit [31:0] status;
  int unsigned dropped = 0;
  int unsigned refused = 0;

  // Let the firmware loop finish the service it is in
  env.fw.running = 0;
  repeat (4 * env.fw.poll_interval) @(posedge clk);
  env.apb.read(RegEvqStatus, status);
  if (cw_top_regs::queue_count(status) != 0)
    $fatal(1, "%s: %0d events queued before the drops", env.name, cw_top_regs::queue_count(status));

  // Drop one connection at a time
  foreach (candidates[i]) begin
    bit [31:0] unused;
    bit slave_error;
    bit [31:0] command = (32'(candidates[i].index) << cw_fw_pkg::ErlCmdConnShift) |
        32'(RECOVER_CONN_DOWN);
    env.apb.access(1, cw_fw_pkg::RegErlCmd, command, unused, slave_error);
    if (slave_error) begin
      refused++;
      $display("%s: drop of connection %0d refused", env.name, candidates[i].index);
      break;
    end
    dropped++;
    repeat (3000) @(posedge clk);
    env.apb.read(RegEvqStatus, status);
    $display("%s: connection %0d dropped, %0d events queued", env.name, candidates[i].index,
             cw_top_regs::queue_count(status));
    if (!past_full && cw_top_regs::queue_count(status) >= ErlEventQueueDepth) break;
  end
  env.apb.read(RegEvqStatus, status);
  if (cw_top_regs::queue_count(status) < ErlEventQueueDepth)
    $fatal(1, "%s: %0d drops left %0d events queued, the queue holds %0d", env.name, dropped,
           cw_top_regs::queue_count(status), ErlEventQueueDepth);
  $display("%s: event queue full with %0d events after %0d drops, %0d drop refused", env.name,
           cw_top_regs::queue_count(status), dropped, refused);
endtask

// An AXI read error meets a firmware PDU (+target=header, the first burst of its BHS, or
// +target=data, a line in the middle of its data) or the status ring read of a Status SNACK
// replay (+target=status), with the event queue full (+queue=full) or empty (+queue=empty).
// +past_full=1 goes on dropping until a drop is refused or no other connection is left.
// The DRAM answers the burst with SLVERR and 0xee in every byte. No frame may carry those
// bytes, the connection must stop without sending the PDU and answer nothing afterwards, and
// the error must be counted and latched for the connection.
task automatic scenario_fw_read_error();
  cw_top_env env;
  cw_tb_iscsi_params params;
  cw_top_link link;
  cw_top_link spare;
  cw_top_link candidates[$];
  cw_tb_iscsi_erl erl;
  cw_tb_iscsi_pdu pdu;
  cw_tb_iscsi_task entry;
  cw_tb_iscsi_task probe;
  cw_tb_dram_error error;
  stop_monitor monitor;
  fw_error_tap tap;
  int unsigned sizes[$];
  string target = "header";
  string queue = "full";
  string first;
  int unsigned sessions = 12;
  int unsigned data_bytes;
  int unsigned image_bytes;
  int unsigned late;
  int unsigned slack = 64;
  int unsigned past_full = 0;
  bit [39:0] address;
  bit [39:0] range_first;
  bit [39:0] range_last;
  bit [31:0] errors_before;
  bit [31:0] errors_after;
  bit [31:0] info;
  bit [31:0] address_low;
  bit [31:0] address_high;
  bit [39:0] error_address;
  dram_region_e region;
  bytes_t no_data;
  longint unsigned submitted_at;
  longint unsigned stopped_at;

  void'($value$plusargs("target=%s", target));
  void'($value$plusargs("queue=%s", queue));
  void'($value$plusargs("sessions=%d", sessions));
  void'($value$plusargs("slack=%d", slack));
  void'($value$plusargs("past_full=%d", past_full));
  if (target != "header" && target != "data" && target != "status")
    $fatal(1, "erl_fw_read_error: unknown target %s", target);
  if (queue != "full" && queue != "empty") $fatal(1, "erl_fw_read_error: unknown queue %s", queue);
  erl_start($sformatf("erl_fw_read_error_%s_%s", target, queue), env, params);
  env.tcp_cfg.allow_reset = 1;
  env.dram.fill_error_beats = 1;
  if (target == "status" && params.error_recovery_level == 0)
    $fatal(1, "%s: a Status SNACK needs ERL 1 or 2", env.name);

  // Check every frame before the initiator sees it
  tap = new();
  tap.pattern = env.dram.error_byte;
  tap.sink = env.mac_tx.sink;
  env.mac_tx.sink = tap;
  stop_watch_frames(monitor);
  fork
    tap.watch_aborted(tx_if);
  join_none

  // Sessions of two connections; the first connection of session 0 meets the error
  for (int unsigned s = 0; s < sessions; s++) sizes.push_back(2);
  env.open_sessions(sizes, 0, 0, 0, 4, params);
  link = env.groups[0].links[0];
  spare = env.groups[0].links[1];
  for (int unsigned g = 1; g < env.groups.size(); g++)
    foreach (env.groups[g].links[i]) candidates.push_back(env.groups[g].links[i]);
  erl = new(link.conn);
  env.read_check(link, 64'h100, 8);
  env.read_check(spare, 64'h200, 8);
  $display("%s: %0d sessions of two connections, the error meets connection %0d", env.name,
           sessions, link.index);

  if (queue == "full") fw_error_fill_events(env, candidates, past_full != 0);
  env.apb.read(ErlRegStatAxiErrors, errors_before);

  // Arm the error and start what meets it
  if (target == "status") begin
    bytes_t data = cw_top_env::pattern_data(4096, 51);
    erl.lose_opcode = ISCSI_SCSI_RSP;
    erl.lose_count = 1;
    entry = link.session.write(link.conn, 0, 64'h400, data);
    for (int waited = 0; erl.lost == 0; waited++) begin
      if (waited > 1000000) $fatal(1, "%s: the WRITE was never answered", env.name);
      @(posedge clk);
    end
    range_first = env.layout.status_ring_base + 40'(link.index) * 256 * 128;
    range_last = range_first + 256 * 128 - 1;
    error = env.dram.inject(range_first, range_last, AXI_SLVERR, 1, 1, 0);
    $display("%s: response of StatSN %0d lost, status ring reads of connection %0d armed",
             env.name, erl.wire_stat_sn, link.index);
    submitted_at = cw_tb_time::cycle;
    void'(link.session.ping(link.conn, no_data, 1));
  end else begin
    pdu = new(ISCSI_NOP_IN);
    pdu.set_final(1);
    pdu.set_word(16, ISCSI_RESERVED_TAG);
    pdu.set_word(20, ISCSI_RESERVED_TAG);
    data_bytes = target == "header" ? 12 : 1024;
    pdu.data = cw_top_env::pattern_data(data_bytes, 50);
    address = env.layout.fw_scratch_base + 40'h0040_0000;
    if (target == "header") begin
      range_first = address;
      range_last = address + 47;
    end else begin
      range_first = address + 48 + 512;
      range_last = range_first + 15;
    end
    error = env.dram.inject(range_first, range_last, AXI_SLVERR, 1, 1, 0);
    submitted_at = cw_tb_time::cycle;
    fw_error_submit(env, link.index, pdu, address, image_bytes);
    $display("%s: NOP-In of %0d data bytes at 0x%010x queued on connection %0d, bytes 0x%010x to 0x%010x armed",
             env.name, data_bytes, address, link.index, range_first, range_last);
    range_first = address;
    range_last = address + 40'(image_bytes) - 1;
  end

  // Wait for the error response
  for (int waited = 0; error.hits == 0; waited++) begin
    if (waited > 1000000) $fatal(1, "%s: no read met the armed range", env.name);
    @(posedge clk);
  end
  for (int waited = 0; !monitor.read_error_seen; waited++) begin
    if (waited > 10000) $fatal(1, "%s: no error response seen on the read channel", env.name);
    @(posedge clk);
  end
  stopped_at = monitor.read_error_at + longint'(slack);
  $display("%s: error response at cycle %0d, %0d cycles after the request", env.name,
           monitor.read_error_at, monitor.read_error_at - submitted_at);
  repeat (20000) @(posedge clk);

  // A ping on the stopped connection must go unanswered
  probe = link.session.ping(link.conn, no_data, 1);
  repeat (30000) @(posedge clk);

  // Frames of the connection after the stop
  foreach (monitor.frames[i])
    if (monitor.frames[i].tcp && monitor.frames[i].dst_port == link.port &&
        monitor.frames[i].last_beat + 4000 > submitted_at)
      $display("%s: %s", env.name, monitor.frames[i].summary());
  late = stop_late_frames(monitor, link.port, stopped_at, 0, first);
  if (late != 0)
    $fatal(1, "%s: %0d frames of connection %0d left after its stop at cycle %0d, first: %s",
           env.name, late, link.index, stopped_at, first);
  if (probe.done) $fatal(1, "%s: the ping after the stop was answered", env.name);
  // A PDU whose data failed may have sent its first bytes before the error, one whose header failed none
  if (target == "header")
    foreach (monitor.frames[i])
      if (monitor.frames[i].tcp && monitor.frames[i].dst_port == link.port &&
          monitor.frames[i].first_beat >= submitted_at && monitor.frames[i].payload != 0)
        $fatal(1, "%s: connection %0d sent payload after the PDU was queued: %s", env.name,
               link.index, monitor.frames[i].summary());
  $display("%s: connection %0d sent nothing after its stop, %0d frames checked for 0x%02x",
           env.name, link.index, tap.frames_checked, tap.pattern);

  // The error is counted and latched for the connection
  env.apb.read(ErlRegStatAxiErrors, errors_after);
  env.apb.read(ErlRegAxiErrorInfo, info);
  env.apb.read(ErlRegAxiErrorAddrLo, address_low);
  env.apb.read(ErlRegAxiErrorAddrHi, address_high);
  error_address = {address_high[7:0], address_low};
  $display("%s: AXI error count %0d to %0d, info 0x%08x, address 0x%010x", env.name, errors_before,
           errors_after, info, error_address);
  if (errors_after != errors_before + 1)
    $fatal(1, "%s: AXI error count went from %0d to %0d after one error response", env.name,
           errors_before, errors_after);
  if (!info[31] || info[4] || info[13:8] != 6'(link.index))
    $fatal(1, "%s: AXI error info 0x%08x, expected a read on connection %0d", env.name, info,
           link.index);
  region = dram_region_e'(info[3:0]);
  if (target == "status" ? region != REGION_STATUS_RING :
      region != REGION_CONTROL && region != REGION_TASK_BUFFER)
    $fatal(1, "%s: AXI error info names region %s", env.name, region.name());
  if (error_address < (range_first & ~40'hf) || error_address > range_last)
    $fatal(1, "%s: AXI error address 0x%010x outside 0x%010x to 0x%010x", env.name, error_address,
           range_first, range_last);

  // With the queue empty, firmware sees the error and the down event
  if (queue == "empty") begin
    bit axi_event = 0;
    bit down_event = 0;
    foreach (env.fw.events[i])
      if (env.fw.events[i].conn == conn_t'(link.index)) begin
        if (env.fw.events[i].kind == EVT_AXI_ERROR) axi_event = 1;
        if (env.fw.events[i].kind == EVT_DROPPED) down_event = axi_event;
      end
    if (!axi_event || !down_event)
      $fatal(1, "%s: events of connection %0d: EVT_AXI_ERROR %0d, EVT_DROPPED after it %0d",
             env.name, link.index, axi_event, down_event);
  end

  // Firmware serves its queue again, and the other connection of the session still works
  env.fw.running = 1;
  repeat (20000) @(posedge clk);
  env.read_check(spare, 64'h600, 8);
  $display("%s: connection %0d still serves READs", env.name, spare.index);
  $display("%s: read error handled as specified; capture check not run, because the stopped connection is abandoned",
           env.name);
  env.pcap.close();
  env.impairments.close();
  $display("TEST PASSED");
  $finish;
endtask
