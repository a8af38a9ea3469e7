// Many live tasks of a session in one set of the ITT table

// Set of a key, as the task unit document gives it: the 37-bit key (session above ITT) read as a
// polynomial over GF(2) and divided by x^7 + x^3 + 1, or by x^4 + x + 1 at the reduced size
class itt_set_table;
`ifdef CW_SIZE_REDUCED
  static int unsigned degree = 4;
  static bit [7:0] divisor = 8'h13;
`else
  static int unsigned degree = 7;
  static bit [7:0] divisor = 8'h89;
`endif

  static function int unsigned sets();
    return 1 << degree;
  endfunction

  static function int unsigned set_of(int unsigned session, bit [31:0] itt);
    bit [36:0] key = {5'(session), itt};
    bit [8:0] remainder = 0;
    for (int position = 36; position >= 0; position--) begin
      remainder = {remainder[7:0], key[position]};
      if (remainder[degree]) remainder = remainder ^ 9'(divisor);
    end
    return int'(remainder);
  endfunction

  // The number-th ITT of a session that falls into a set. The bits above the low ones pick the
  // ITT, and the low bits, which enter the remainder unchanged, cancel what the others add.
  static function bit [31:0] itt_in(int unsigned session, int unsigned set, int unsigned number);
    bit [31:0] high = 32'(number + 1) << degree;
    bit [31:0] itt = high | 32'(set ^ set_of(session, high));
    if (set_of(session, itt) != set)
      $fatal(1, "erl_itt_set: ITT 0x%08x of session %0d falls into set %0d, not %0d", itt, session,
             set_of(session, itt), set);
    return itt;
  endfunction

  // The number-th ITT of a session from a range of its own that avoids two sets
  static function bit [31:0] itt_outside(int unsigned session, int unsigned first_set,
                                         int unsigned second_set, ref int unsigned number);
    bit [31:0] itt;
    do begin
      itt = 32'h7000_0000 + 32'(number);
      number++;
    end while (set_of(session, itt) == first_set || set_of(session, itt) == second_set);
    return itt;
  endfunction

  // Live tasks of every session of the run whose key falls into a set
  static function int unsigned live(cw_top_env env, int unsigned set);
    int unsigned count = 0;
    foreach (env.links[i]) begin
      if (i > 0 && env.links[i].session == env.links[i-1].session) continue;
      foreach (env.links[i].session.tasks[itt])
        if (set_of(env.links[i].params.session, itt) == set) count++;
    end
    return count;
  endfunction
endclass

// Loses chosen R2Ts and Data-In inside the initiator, so recovery asks for them by SNACK
class itt_set_loss extends cw_tb_iscsi_observer;
  cw_tb_iscsi_erl erl;
  bit lose_r2t[bit [31:0]];
  bit lose_data_in[bit [31:0]];
  int unsigned r2t_losses;
  int unsigned data_in_losses;
  int unsigned skipped;

  // Arm the loss of the PDU that recovery takes right after this call. A PDU is lost only while
  // recovery holds nothing, because recovery delivers the PDU that fills a gap ahead of PDUs it
  // holds behind another gap.
  virtual function void arrived(string connection, cw_tb_iscsi_pdu pdu);
    bit [31:0] itt = pdu.itt();
    if (connection != erl.conn.name) return;
    if (pdu.opcode() == ISCSI_R2T && pdu.data_sn() == 0 && lose_r2t.exists(itt))
      lose_r2t.delete(itt);
    else if (pdu.opcode() == ISCSI_DATA_IN && pdu.data_sn() == 1 && !pdu.final_bit() &&
             lose_data_in.exists(itt))
      lose_data_in.delete(itt);
    else return;
    if (erl.gaps.size() != 0 || erl.held.size() != 0) begin
      skipped++;
      return;
    end
    if (pdu.opcode() == ISCSI_R2T) r2t_losses++;
    else data_in_losses++;
    erl.lose_opcode = pdu.opcode();
    erl.lose_skip = 0;
    erl.lose_count = 1;
  endfunction
endclass

// Counts the PDUs sent for tasks of the set that the block must find by ITT
class itt_set_lookups extends cw_tb_iscsi_observer;
  bit in_set[bit [31:0]];
  int unsigned data_outs;
  int unsigned snacks[4];

  virtual function void sent(string connection, cw_tb_iscsi_pdu pdu);
    if (!in_set.exists(pdu.itt())) return;
    if (pdu.opcode() == ISCSI_DATA_OUT && pdu.ttt() == ISCSI_RESERVED_TAG) data_outs++;
    if (pdu.opcode() == ISCSI_SNACK) snacks[pdu.bhs[1][1:0]]++;
  endfunction
endclass

// A session whose ITTs all fall into one set runs tasks alternately WRITE and READ, all issued
// at once so that they are live together. Each WRITE sends unsolicited Data-Out (InitialR2T=No)
// and leaves two R2Ts. At ERL 1 and 2 the initiator loses the first R2T of every WRITE and the
// second Data-In of every READ, so it asks for them with R2T and Data SNACKs. Every task must end
// GOOD with the data of the reference model, and no command in its window may be refused.
task automatic scenario_itt_set();
  cw_top_env env;
  cw_tb_iscsi_params params;
  cw_top_link link;
  cw_tb_iscsi_erl erl;
  erl_watch watch;
  itt_set_loss loss;
  itt_set_lookups lookups;
  itt_window_watch window_watch;
  cw_tb_iscsi_session session;
  int unsigned tasks = 8;
  int unsigned rounds = 2;
  int unsigned set = 5;
  int unsigned segment = 512;
  int unsigned latency_min = 3000;
  int unsigned latency_max = 6000;
  int unsigned number = 0;
  int unsigned peak = 0;
  int unsigned write_count = 0;
  int unsigned read_count = 0;
  int unsigned level;
  int unsigned session_index;
  int unsigned write_bytes;

  void'($value$plusargs("tasks=%d", tasks));
  void'($value$plusargs("rounds=%d", rounds));
  void'($value$plusargs("set=%d", set));
  void'($value$plusargs("target_mrdsl=%d", segment));
  erl_start("erl_itt_set", env, params);
  set = set % itt_set_table::sets();
  env.policy.max_recv_data_segment_length = segment;
  env.policy.quota = tasks + 4;
  env.backend.min_latency = latency_min;
  env.backend.max_latency = latency_max;
  if (tasks + 4 > TaskCount - SessCount)
    $fatal(1, "erl_itt_set: %0d tasks do not fit beside the entries kept for other sessions", tasks);
  erl_open(env, params, link, erl, watch);
  level = link.params.error_recovery_level;
  session = link.session;
  session_index = link.params.session;
  if (link.params.initial_r2t)
    $fatal(1, "erl_itt_set: the run needs InitialR2T=No for unsolicited Data-Out");
  if (level > 0 && link.params.max_outstanding_r2t < 2)
    $fatal(1, "erl_itt_set: R2T SNACKs need MaxOutstandingR2T of at least 2");
  write_bytes = link.params.first_burst_length + 2 * link.params.max_burst_length;
  $display("erl_itt_set: %0d tasks of session %0d in set %0d of %0d, %0d rounds, ERL %0d, Data-Out of %0d bytes, WRITEs of %0d bytes",
           tasks, session_index, set, itt_set_table::sets(), rounds, level, segment, write_bytes);

  // Watch the answers and count the lookups
  window_watch = new();
  window_watch.session = session;
  window_watch.env = env;
  session.observers.push_back(window_watch);
  lookups = new();
  session.observers.push_back(lookups);
  loss = new();
  loss.erl = erl;
  if (level > 0) session.observers.push_back(loss);

  for (int unsigned round = 0; round < rounds; round++) begin
    cw_tb_iscsi_task entries[$];
    bytes_t data[$];
    int unsigned open;

    // Issue every task of the round at once
    for (int unsigned k = 0; k < tasks; k++) begin
      bit [31:0] itt = itt_set_table::itt_in(session_index, set, number);
      bit [63:0] lba = 64'h2_0000 + 64'(round) * 64'h1000 + 64'(k) * 64'h20;
      cw_tb_iscsi_task entry;
      bytes_t payload;
      number++;
      session.next_itt = itt;
      lookups.in_set[itt] = 1;
      if (k % 2 == 0) begin
        payload = cw_top_env::pattern_data(write_bytes, 600 + round * 97 + k);
        entry = session.write(link.conn, 0, lba, payload);
        if (level > 0) loss.lose_r2t[itt] = 1;
        write_count++;
      end else begin
        entry = session.read(link.conn, 0, lba, 8);
        if (level > 0 && 4096 / link.params.datain_segment_len >= 3) loss.lose_data_in[itt] = 1;
        read_count++;
      end
      if (entry.itt != itt)
        $fatal(1, "erl_itt_set: task took ITT 0x%08x instead of 0x%08x", entry.itt, itt);
      entries.push_back(entry);
      data.push_back(payload);
    end

    // Wait for all, noting how many were live in the set at once
    for (int waited = 0; ; waited++) begin
      int unsigned live = itt_set_table::live(env, set);
      if (live > peak) peak = live;
      open = 0;
      foreach (entries[i]) if (!entries[i].done) open++;
      if (open == 0) break;
      if (waited > 4000000)
        $fatal(1, "erl_itt_set: round %0d: %0d of %0d tasks not done after %0d cycles; %s",
               round, open, tasks, waited, erl.summary());
      @(posedge clk);
    end

    // Compare every task with the flash model
    foreach (entries[i]) begin
      string what = $sformatf("%s ITT 0x%08x", entries[i].is_write ? "WRITE" : "READ",
                              entries[i].itt);
      if (entries[i].status != 0 || entries[i].response != 0)
        $fatal(1, "erl_itt_set: %s ended with response %0d status 0x%02x", what,
               entries[i].response, entries[i].status);
      if (entries[i].is_write) begin
        bytes_t stored = env.backend.read_flash(env.layout.lun_namespace, entries[i].lba,
                                                entries[i].length);
        if (stored != data[i]) $fatal(1, "erl_itt_set: %s left other data in flash", what);
      end else erl_expect_read(env, entries[i], what);
    end
    $display("erl_itt_set: round %0d: %0d tasks in set %0d done and checked", round, tasks, set);
  end

  // Check that the stimulus reached what it was meant to
  $display("erl_itt_set: %0d WRITEs and %0d READs, at most %0d live tasks in the set at once, %0d unsolicited Data-Out, %0d Data/R2T SNACKs and %0d DataACKs sent for them",
           write_count, read_count, peak, lookups.data_outs, lookups.snacks[0], lookups.snacks[2]);
  if (peak <= 4)
    $fatal(1, "erl_itt_set: the set never held more than four live tasks");
  if (lookups.data_outs == 0) $fatal(1, "erl_itt_set: no unsolicited Data-Out was sent");
  if (level > 0) begin
    $display("erl_itt_set: %0d R2Ts and %0d Data-In lost, %0d chosen ones kept because recovery held a gap, recovery %s",
             loss.r2t_losses, loss.data_in_losses, loss.skipped, erl.summary());
    if (loss.lose_r2t.size() != 0 || loss.lose_data_in.size() != 0)
      $fatal(1, "erl_itt_set: %0d R2Ts and %0d Data-In chosen for loss never arrived",
             loss.lose_r2t.size(), loss.lose_data_in.size());
    if (loss.r2t_losses == 0 || erl.r2t_snacks < loss.r2t_losses ||
        erl.data_snacks < loss.data_in_losses || erl.lost != loss.r2t_losses + loss.data_in_losses)
      $fatal(1, "erl_itt_set: %0d R2T SNACKs for %0d lost R2Ts and %0d Data SNACKs for %0d lost Data-In",
             erl.r2t_snacks, loss.r2t_losses, erl.data_snacks, loss.data_in_losses);
    if (read_count > 0 && loss.data_in_losses == 0)
      $fatal(1, "erl_itt_set: no Data-In was lost, so no Data SNACK was sent");
  end
  $display("erl_itt_set: %0d SCSI Responses checked for TASK SET FULL", window_watch.responses);
  erl_finish(env, erl);
endtask

//------------------------------------------------------------------------------------------------
// Timing of lookups and of commands behind them

// Holds the backend completion of chosen commands until released, so their tasks stay live, and
// notes the doorbell that submitted each command
class itt_set_hold extends cw_top_backend_listener;
  bit [63:0] hold_from = 64'h8_0000;
  cw_top_backend_command held[$];
  int unsigned doorbell_of_lba[bit [63:0]];

  virtual function void submitted(cw_top_backend_command command);
    doorbell_of_lba[command.entry.lba] = command.doorbell_number;
    if (command.entry.lba < hold_from) return;
    command.due = '1;
    held.push_back(command);
  endfunction

  function void release_all();
    foreach (held[i]) held[i].due = 0;
    held.delete();
  endfunction
endclass

// One PDU as it ended on the receive port
class itt_set_pdu_end;
  bit [15:0] port;
  bit [5:0] opcode;
  bit [31:0] itt;
  bit [31:0] offset;
  longint unsigned cycle;
endclass

// Byte stream of one initiator connection, with the receive cycle of each byte
class itt_set_stream;
  bit header_digest;
  bit data_digest;
  bit synced;
  bit [31:0] next_seq;
  bytes_t data;
  longint unsigned cycles[$];
endclass

// Stamps the end of every PDU of the watched connections, every task buffer AW and every AW of the
// backend doorbell, all from one cycle count in one process
class itt_set_monitor;
  virtual cw_tb_axis_if vif;
  virtual cw_tb_axi_if axi;
  cw_top_layout layout;
  itt_set_stream streams[bit [15:0]];
  itt_set_pdu_end ends[$];
  longint unsigned doorbells[$];
  longint unsigned aw_cycles[$];
  bit [39:0] aw_addresses[$];
  int unsigned aw_beats[$];
  int unsigned gaps;
  local longint unsigned cycle;

  // Walk a connection from its next segment on, which must start a PDU
  function void watch(bit [15:0] port, bit header_digest, bit data_digest);
    itt_set_stream stream = new();
    stream.header_digest = header_digest;
    stream.data_digest = data_digest;
    streams[port] = stream;
  endfunction

  task run();
    bytes_t data;
    longint unsigned beats[$];
    forever begin
      @(posedge vif.clk);
      cycle++;

      // Stamp the AWs
      if (axi.rst_n && axi.awvalid && axi.awready) begin
        if (axi.awaddr[39:4] == layout.backend_sq_doorbell[39:4]) doorbells.push_back(cycle);
        else if (layout.in_task_buffers(axi.awaddr)) begin
          aw_cycles.push_back(cycle);
          aw_addresses.push_back(axi.awaddr);
          aw_beats.push_back(int'(axi.awlen) + 1);
        end
      end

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

  local function void take(const ref bytes_t frame, const ref longint unsigned beats[$]);
    cw_tb_segment segment = new();
    itt_set_stream stream;
    int unsigned start;
    if (segment.parse(frame) != PARSE_OK || segment.payload.size() == 0) return;
    if (!streams.exists(segment.src_port)) return;
    stream = streams[segment.src_port];
    start = segment.tcp_offset + segment.tcp_header_length;
    if (!stream.synced) begin
      stream.synced = 1;
      stream.next_seq = segment.seq;
    end

    // Skip retransmissions; a hole loses the walk until the next watch
    if (segment.seq != stream.next_seq) begin
      if (cw_tb_util::seq_lt(segment.seq, stream.next_seq)) return;
      gaps++;
      streams.delete(segment.src_port);
      return;
    end
    foreach (segment.payload[i]) begin
      stream.data.push_back(segment.payload[i]);
      stream.cycles.push_back(beats[(start+i)/8]);
    end
    stream.next_seq += segment.payload.size();

    // Stamp every PDU that is now whole
    while (stream.data.size() >= ISCSI_BHS_BYTES) begin
      int unsigned length = cw_tb_iscsi_pdu::wire_length(stream.data, stream.header_digest,
                                                          stream.data_digest);
      itt_set_pdu_end entry;
      if (stream.data.size() < length) break;
      entry = new();
      entry.port = segment.src_port;
      entry.opcode = stream.data[0][5:0];
      entry.itt = cw_tb_util::get32(stream.data, 16);
      entry.offset = cw_tb_util::get32(stream.data, 40);
      entry.cycle = stream.cycles[length-1];
      ends.push_back(entry);

      // Pop the PDU byte by byte, because a slice from the end of a queue kept its last byte
      repeat (length) begin
        void'(stream.data.pop_front());
        void'(stream.cycles.pop_front());
      end
    end
  endfunction

  function itt_set_pdu_end find(int unsigned since, bit [15:0] port, bit [5:0] opcode,
                                bit [31:0] itt);
    for (int unsigned i = since; i < ends.size(); i++)
      if (ends[i].port == port && ends[i].opcode == opcode && ends[i].itt == itt) return ends[i];
    return null;
  endfunction

  // First task buffer AW at or after a cycle whose burst holds a byte at a buffer offset
  function longint unsigned placement(longint unsigned after, bit [31:0] offset);
    bit [39:0] mask = (40'd1 << layout.task_buffer_shift) - 40'd1;
    foreach (aw_cycles[i]) begin
      bit [39:0] first = aw_addresses[i] & mask;
      if (aw_cycles[i] < after) continue;
      if (40'(offset) >= first && 40'(offset) < first + 40'(aw_beats[i] * 16)) return aw_cycles[i];
    end
    return 0;
  endfunction
endclass

// Figures of one kind, in one set of the table or in the control set
class itt_set_figures;
  string name;
  longint unsigned values[$];
  int unsigned occupancy[$];

  function void add(longint unsigned value, int unsigned live);
    values.push_back(value);
    occupancy.push_back(live);
  endfunction

  function longint unsigned worst();
    longint unsigned result = 0;
    foreach (values[i]) if (values[i] > result) result = values[i];
    return result;
  endfunction

  function string summary();
    longint unsigned sorted[$] = values;
    longint unsigned total = 0;
    if (sorted.size() == 0) return $sformatf("%s: no sample", name);
    sorted.sort();
    foreach (sorted[i]) total += sorted[i];
    return $sformatf("%s: %0d samples, min %0d, median %0d, mean %0.1f, max %0d cycles", name,
                     sorted.size(), sorted[0], sorted[sorted.size()/2],
                     real'(total) / real'(sorted.size()), sorted[$]);
  endfunction

  // Worst figure of the samples taken with a given range of live tasks in the set
  function string by_occupancy(int unsigned low, int unsigned high);
    longint unsigned result = 0;
    int unsigned count = 0;
    foreach (values[i])
      if (occupancy[i] >= low && occupancy[i] <= high) begin
        count++;
        if (values[i] > result) result = values[i];
      end
    if (count == 0) return "";
    return $sformatf("%s with %0d to %0d live tasks in the set: %0d samples, max %0d cycles", name,
                     low, high, count, result);
  endfunction
endclass

// Wait for the doorbell of a command and give its cycle
task automatic itt_set_doorbell(cw_top_env env, itt_set_hold hold, itt_set_monitor monitor,
                                bit [63:0] lba, string what, output longint unsigned cycle);
  int unsigned number;
  for (int waited = 0; !hold.doorbell_of_lba.exists(lba); waited++) begin
    if (waited > 400000) $fatal(1, "%s: %s reached no backend doorbell", env.name, what);
    @(posedge clk);
  end
  number = hold.doorbell_of_lba[lba];
  if (number >= monitor.doorbells.size())
    $fatal(1, "%s: doorbell write %0d of %s was not stamped", env.name, number, what);
  cycle = monitor.doorbells[number];
endtask

// From the last byte of a Command PDU to the AW of its backend doorbell
task automatic itt_set_command(cw_top_env env, itt_set_hold hold, itt_set_monitor monitor,
                               int unsigned since, cw_top_link link, cw_tb_iscsi_task entry,
                               string what, output longint unsigned figure);
  itt_set_pdu_end command;
  longint unsigned doorbell;
  itt_set_doorbell(env, hold, monitor, entry.lba, what, doorbell);
  command = monitor.find(since, link.port, ISCSI_SCSI_CMD, entry.itt);
  if (command == null)
    $fatal(1, "%s: the Command PDU of %s (ITT 0x%08x) was not seen whole", env.name, what,
           entry.itt);
  if (doorbell < command.cycle)
    $fatal(1, "%s: the doorbell of %s at cycle %0d precedes its Command PDU's end at %0d",
           env.name, what, doorbell, command.cycle);
  figure = doorbell - command.cycle;
endtask

// A session whose ITTs fall into one set (the test set), and a control set of the same session
// that never holds more than three live tasks. Another session on another connection sends a READ
// each time the first session sends its lookups, so its Command PDU arrives right behind them.
//
// Data-Out samples send a WRITE of FirstBurstLength bytes, all of it unsolicited in Data-Out of
// +dataout_bytes, into the test set or the control set. The backend holds the test WRITEs, so the
// test set grows by one task a sample. Each Data-Out is measured from its last byte to the task
// buffer AW of its data.
//
// SNACK samples (ERL 1 and 2) send +snack_run DataACK SNACKs for READs that the backend holds in
// the test set or in the control set, and a READ of the same session in the same segment behind
// them.
//
// Every command must reach its doorbell within the 80-cycle budget, and no figure of the test set
// may exceed the worst of the control set by more than +slack cycles.
task automatic scenario_itt_set_timing();
  cw_top_env env;
  cw_tb_iscsi_params params;
  cw_top_link link;
  cw_top_link other;
  cw_tb_iscsi_erl erl;
  cw_tb_iscsi_erl other_erl;
  erl_watch watch;
  erl_watch other_watch;
  cw_top_fw_policy target;
  cw_top_fw_policy other_target;
  itt_set_hold hold;
  itt_set_monitor monitor;
  itt_set_figures lookup[2];
  itt_set_figures behind[2];
  itt_set_figures beside[2];
  cw_tb_iscsi_task probes[$];
  bytes_t probe_data[$];
  cw_tb_iscsi_task holders[2][$];
  string kinds[2] = '{"control set", "test set"};
  string misses[$];
  int unsigned tasks = 64;
  int unsigned snack_samples = 16;
  int unsigned snack_run = 4;
  int unsigned dataout_bytes = 128;
  int unsigned gap = 1500;
  int unsigned slack = 8;
  int unsigned set = 5;
  int unsigned control_set;
  int unsigned session_index;
  int unsigned other_index;
  int unsigned test_number = 0;
  int unsigned control_number = 1000;
  int unsigned outside_number = 0;
  int unsigned other_number = 0;
  int unsigned level;
  bit [63:0] held_lba = 64'h8_0000;
  bit [63:0] free_lba = 64'h1000;

  void'($value$plusargs("tasks=%d", tasks));
  void'($value$plusargs("snack_samples=%d", snack_samples));
  void'($value$plusargs("snack_run=%d", snack_run));
  void'($value$plusargs("dataout_bytes=%d", dataout_bytes));
  void'($value$plusargs("gap=%d", gap));
  void'($value$plusargs("slack=%d", slack));
  void'($value$plusargs("set=%d", set));
  erl_start("erl_itt_set_timing", env, params);
  set = set % itt_set_table::sets();
  control_set = (set + itt_set_table::sets() / 2) % itt_set_table::sets();
  foreach (kinds[k]) begin
    lookup[k] = new();
    lookup[k].name = {"Data-Out last byte to placement AW, ", kinds[k]};
    behind[k] = new();
    behind[k].name = {"Command PDU behind SNACKs in its segment to doorbell AW, ", kinds[k]};
    beside[k] = new();
    beside[k].name = {"Command PDU of the other session to doorbell AW, ", kinds[k]};
  end

  // Quiet DRAM and transmit side, and a backend that holds the test tasks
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
  env.tcp_cfg.delack_segments = 1;
  hold = new();
  hold.hold_from = held_lba;
  env.backend.listeners.push_back(hold);
  monitor = new();
  monitor.vif = rx_if;
  monitor.axi = axi_if;
  monitor.layout = env.layout;
  fork
    monitor.run();
  join_none

  // Two sessions of one connection each
  target = env.policy.copy();
  target.quota = tasks + snack_run + 12;
  other_target = env.policy.copy();
  other_target.quota = 4;
  if (target.quota + other_target.quota > TaskCount - SessCount)
    $fatal(1, "erl_itt_set_timing: %0d tasks do not fit in the table", tasks);
  env.open_link(link, params, 0, 0, 16'h0064, 48'h80_1234_5678_00, null, 0, null, target);
  erl = new(link.conn);
  watch = new();
  link.session.observers.push_back(watch);
  env.open_link(other, params, 0, 0, 16'h0064, 48'h80_1234_5678_00, null, 0, null, other_target);
  other_erl = new(other.conn);
  other_watch = new();
  other.session.observers.push_back(other_watch);
  level = link.params.error_recovery_level;
  session_index = link.params.session;
  other_index = other.params.session;
  if (link.params.initial_r2t || link.params.first_burst_length < 2 * dataout_bytes)
    $fatal(1, "erl_itt_set_timing: the Data-Out samples need InitialR2T=No and a FirstBurstLength of several Data-Out");

  // Send Data-Out below the target's limit, which an initiator may do
  link.conn.target_mrdsl = dataout_bytes;
  monitor.watch(link.port, link.conn.header_digest, link.conn.data_digest);
  monitor.watch(other.port, other.conn.header_digest, other.conn.data_digest);
  $display("erl_itt_set_timing: sessions %0d and %0d, test set %0d and control set %0d of %0d, %0d test WRITEs of %0d bytes in Data-Out of %0d, ERL %0d, digests %0d",
           session_index, other_index, set, control_set, itt_set_table::sets(), tasks,
           link.params.first_burst_length, dataout_bytes, level, link.conn.header_digest);

  // Data-Out samples, control and test set in turn
  for (int unsigned sample = 0; sample < 2 * tasks; sample++) begin
    int unsigned kind = sample % 2;
    int unsigned since;
    int unsigned live;
    int unsigned placed = 0;
    bit [63:0] lba;
    bit [63:0] other_lba;
    bytes_t data;
    cw_tb_iscsi_task probe;
    cw_tb_iscsi_task read;
    longint unsigned worst = 0;
    longint unsigned doorbell;
    longint unsigned figure;
    repeat (gap) @(posedge clk);
    since = monitor.ends.size();
    live = itt_set_table::live(env, kind == 1 ? set : control_set);
    lba = kind == 1 ? held_lba + 64'(sample) * 64'h10 : free_lba + 64'(sample) * 64'h10;
    other_lba = 64'h4_0000 + 64'(sample) * 64'h10;
    data = cw_top_env::pattern_data(link.params.first_burst_length, 700 + sample);
    if (kind == 1) link.session.next_itt = itt_set_table::itt_in(session_index, set, test_number++);
    else link.session.next_itt = itt_set_table::itt_in(session_index, control_set, control_number++);
    other.session.next_itt = itt_set_table::itt_outside(other_index, set, control_set,
                                                        other_number);
    probe = link.session.write(link.conn, 0, lba, data);
    read = other.session.read(other.conn, 0, other_lba, 8);

    // Each Data-Out of the WRITE to the AW that places it
    itt_set_doorbell(env, hold, monitor, lba, "the WRITE", doorbell);
    foreach (monitor.ends[i]) begin
      longint unsigned aw;
      if (i < since || monitor.ends[i].port != link.port ||
          monitor.ends[i].opcode != ISCSI_DATA_OUT || monitor.ends[i].itt != probe.itt)
        continue;
      aw = monitor.placement(monitor.ends[i].cycle, monitor.ends[i].offset);
      if (aw == 0 || aw > doorbell)
        $fatal(1, "erl_itt_set_timing: sample %0d: no placement of the Data-Out at offset %0d",
               sample, monitor.ends[i].offset);
      lookup[kind].add(aw - monitor.ends[i].cycle, live);
      if (aw - monitor.ends[i].cycle > worst) worst = aw - monitor.ends[i].cycle;
      placed++;
    end
    if (placed == 0 || placed != probe.data_out_pdus)
      $fatal(1, "erl_itt_set_timing: sample %0d: %0d Data-Out placed of %0d sent", sample, placed,
             probe.data_out_pdus);
    itt_set_command(env, hold, monitor, since, other, read, "the other session's READ", figure);
    beside[kind].add(figure, live);
    other.session.wait_done(read);
    if (kind == 0) link.session.wait_done(probe);
    else begin
      probes.push_back(probe);
      probe_data.push_back(data);
    end
    $display("erl_itt_set_timing: Data-Out sample %0d, %s with %0d live tasks: %0d Data-Out placed, worst %0d cycles after their last byte; other session's command %0d cycles to its doorbell",
             sample, kinds[kind], live, placed, worst, figure);
  end

  // SNACK samples at ERL 1 and 2
  if (level > 0) begin
    // READs that the backend holds, three in the control set and a run in the test set
    for (int unsigned k = 0; k < 3 + snack_run; k++) begin
      int unsigned kind = k < 3 ? 0 : 1;
      bit [63:0] lba = held_lba + 64'h10_0000 + 64'(k) * 64'h10;
      longint unsigned doorbell;
      if (kind == 1) link.session.next_itt = itt_set_table::itt_in(session_index, set, test_number++);
      else link.session.next_itt = itt_set_table::itt_in(session_index, control_set, control_number++);
      holders[kind].push_back(link.session.read(link.conn, 0, lba, 8));
      itt_set_doorbell(env, hold, monitor, lba, "a held READ", doorbell);
    end
    for (int unsigned sample = 0; sample < 2 * snack_samples; sample++) begin
      int unsigned kind = sample % 2;
      int unsigned since;
      int unsigned live;
      bit [63:0] lba = free_lba + 64'h8000 + 64'(sample) * 64'h10;
      bit [63:0] other_lba = 64'h5_0000 + 64'(sample) * 64'h10;
      cw_tb_iscsi_task read;
      cw_tb_iscsi_task other_read;
      longint unsigned figure;
      longint unsigned other_figure;
      repeat (gap) @(posedge clk);
      since = monitor.ends.size();
      live = itt_set_table::live(env, kind == 1 ? set : control_set);
      for (int unsigned k = 0; k < snack_run; k++) begin
        cw_tb_iscsi_task holder = holders[kind][k%holders[kind].size()];
        link.session.snack(link.conn, 4'd2, holder.itt, ISCSI_RESERVED_TAG, 0, 0, 0);
      end
      link.session.next_itt = itt_set_table::itt_outside(session_index, set, control_set,
                                                         outside_number);
      read = link.session.read(link.conn, 0, lba, 8);
      other.session.next_itt = itt_set_table::itt_outside(other_index, set, control_set,
                                                          other_number);
      other_read = other.session.read(other.conn, 0, other_lba, 8);
      itt_set_command(env, hold, monitor, since, link, read, "the READ behind the SNACKs", figure);
      itt_set_command(env, hold, monitor, since, other, other_read, "the other session's READ",
                      other_figure);
      behind[kind].add(figure, live);
      beside[kind].add(other_figure, live);
      link.session.wait_done(read);
      other.session.wait_done(other_read);
      $display("erl_itt_set_timing: SNACK sample %0d, %s with %0d live tasks: READ behind %0d DataACK SNACKs %0d cycles to its doorbell, other session's command %0d cycles",
               sample, kinds[kind], live, snack_run, figure, other_figure);
    end
  end

  // Let the held tasks end and check them
  $display("erl_itt_set_timing: releasing %0d held backend commands", hold.held.size());
  hold.release_all();
  foreach (probes[i]) begin
    erl_wait(env, erl, probes[i], 2000000, "held WRITE");
    if (probes[i].status != 0)
      $fatal(1, "erl_itt_set_timing: WRITE ITT 0x%08x status 0x%02x", probes[i].itt,
             probes[i].status);
    begin
      bytes_t stored = env.backend.read_flash(env.layout.lun_namespace, probes[i].lba,
                                              probes[i].length);
      if (stored != probe_data[i])
        $fatal(1, "erl_itt_set_timing: WRITE ITT 0x%08x left other data in flash", probes[i].itt);
    end
  end
  for (int k = 0; k < 2; k++)
    for (int i = 0; i < holders[k].size(); i++) begin
      erl_wait(env, erl, holders[k][i], 2000000, "held READ");
      erl_expect_read(env, holders[k][i], "held READ");
    end
  if (monitor.gaps != 0)
    $fatal(1, "erl_itt_set_timing: %0d holes in the watched byte streams", monitor.gaps);

  // Figures against the budget and against the control set
  foreach (lookup[k]) begin
    $display("erl_itt_set_timing: %s", lookup[k].summary());
    $display("erl_itt_set_timing: %s", beside[k].summary());
    if (level > 0) $display("erl_itt_set_timing: %s", behind[k].summary());
  end
  for (int unsigned low = 0; low <= tasks + snack_run + 4; low += 4) begin
    string line = lookup[1].by_occupancy(low, low + 3);
    if (line != "") $display("erl_itt_set_timing: %s", line);
    line = beside[1].by_occupancy(low, low + 3);
    if (line != "") $display("erl_itt_set_timing: %s", line);
  end
  foreach (beside[k]) begin
    if (beside[k].worst() > 80)
      misses.push_back($sformatf("a Command PDU of the other session, %s, took %0d cycles to its doorbell, budget 80",
                                 kinds[k], beside[k].worst()));
    if (level > 0 && behind[k].worst() > 80)
      misses.push_back($sformatf("a Command PDU behind DataACK SNACKs, %s, took %0d cycles to its doorbell, budget 80",
                                 kinds[k], behind[k].worst()));
  end
  if (lookup[0].values.size() == 0 || lookup[1].values.size() == 0)
    misses.push_back("no Data-Out placement was measured in one of the sets");
  if (lookup[1].worst() > lookup[0].worst() + longint'(slack))
    misses.push_back($sformatf("a Data-Out of the test set was placed %0d cycles after its last byte, against at most %0d in the control set",
                               lookup[1].worst(), lookup[0].worst()));
  if (beside[1].worst() > beside[0].worst() + longint'(slack))
    misses.push_back($sformatf("a Command PDU of the other session took %0d cycles beside lookups of the test set, against at most %0d beside the control set",
                               beside[1].worst(), beside[0].worst()));
  if (level > 0 && behind[1].worst() > behind[0].worst() + longint'(slack))
    misses.push_back($sformatf("a Command PDU behind SNACKs of the test set took %0d cycles, against at most %0d behind SNACKs of the control set",
                               behind[1].worst(), behind[0].worst()));
  if (misses.size() > 0) begin
    foreach (misses[i]) $display("erl_itt_set_timing: ERROR %s", misses[i]);
    $fatal(1, "erl_itt_set_timing: %0d timing checks failed", misses.size());
  end
  other.session.wait_idle();
  other_erl.final_check();
  erl_finish(env, erl);
endtask
