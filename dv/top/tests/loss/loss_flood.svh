// Request floods through loss, reordering and sequence wrap

localparam int unsigned FloodPingArea = 16384;

typedef enum {
  FloodAnswer,
  FloodRefuse,
  FloodEither
} flood_outcome_e;

// One ping and what the model of the ping area expects of it
class flood_item;
  bit [31:0] itt;
  int unsigned length;
  int unsigned order;
  bytes_t header;
  flood_outcome_e expected;
  bit answered;
  bit refused;
endclass

// Models the ping area of every connection from the PDUs on the wire, as the rate runs of the
// multi bench do, and checks that every ping and Text request is answered exactly once. A ping with
// data holds the area until an ExpStatSN above the StatSN of its echo has been sent, and every ping
// with data that meets a held area must be refused with reason 0x06.
class flood_watch extends cw_tb_iscsi_observer;
  cw_top_env env;
  flood_item items[string];
  string problems[$];
  int unsigned answers;
  int unsigned refusals;
  int unsigned out_of_order;
  int unsigned pings_sent;
  int unsigned texts_sent;
  int unsigned texts_answered;
  cw_tb_iscsi_task texts[string];

  // Text data sent, by session and ITT, for the check of what firmware finds in DRAM
  int unsigned session_of[string];
  bytes_t text_data[string];

  // Pings sent and the latest answered, in sending order, per connection
  int unsigned sent_count[string];
  int last_answered[string];

  // ExpStatSN last sent, and the ping whose data holds the area
  bit [31:0] exp_sent[string];
  bit holder_valid[string];
  string holder_key[string];
  bit holder_known[string];
  bit [31:0] holder_stat_sn[string];

  function new(cw_top_env environment);
    env = environment;
  endfunction

  static function string key(string connection, bit [31:0] itt);
    return $sformatf("%s/%08x", connection, itt);
  endfunction

  function void problem(string text);
    if (problems.size() < 20) $display("loss_flood: %s", text);
    problems.push_back(text);
  endfunction

  function void expect_text(cw_top_link link, cw_tb_iscsi_task entry);
    texts[key(link.conn.name, entry.itt)] = entry;
    texts_sent++;
  endfunction

  virtual function void sent(string connection, cw_tb_iscsi_pdu pdu);
    flood_item item;
    bit busy;
    exp_sent[connection] = pdu.word(28);
    if (pdu.opcode() == ISCSI_TEXT_REQ)
      text_data[$sformatf("%0d/%08x", session_of[connection], pdu.itt())] = pdu.data;
    if (!pdu.immediate() || pdu.itt() == ISCSI_RESERVED_TAG || pdu.opcode() != ISCSI_NOP_OUT)
      return;
    item = new();
    item.itt = pdu.itt();
    item.length = pdu.data.size();
    item.header = pdu.bhs;
    if (!sent_count.exists(connection)) begin
      sent_count[connection] = 0;
      last_answered[connection] = -1;
    end
    item.order = sent_count[connection]++;
    pings_sent++;
    if (item.length > FloodPingArea) item.expected = FloodEither;
    else if (item.length == 0) item.expected = FloodAnswer;
    else begin
      busy = holder_valid.exists(connection) && holder_valid[connection] &&
          (!holder_known[connection] ||
           !cw_tb_util::seq_lt(holder_stat_sn[connection], exp_sent[connection]));
      item.expected = busy ? FloodRefuse : FloodAnswer;
      if (!busy) begin
        holder_valid[connection] = 1;
        holder_key[connection] = key(connection, item.itt);
        holder_known[connection] = 0;
      end
    end
    items[key(connection, item.itt)] = item;
  endfunction

  // Count answers that overtook the answer of an earlier ping. Echoes come from task and Rejects
  // from erl, and RFC 7143 sets no order among the answers to immediate requests, so this is a
  // figure and not a check.
  local function void in_order(string connection, flood_item item);
    if (int'(item.order) < last_answered[connection]) out_of_order++;
    else last_answered[connection] = item.order;
  endfunction

  virtual function void received(string connection, cw_tb_iscsi_pdu pdu);
    flood_item item;
    string name;
    bit [31:0] itt;
    bytes_t header;

    // Echo of a ping
    if (pdu.opcode() == ISCSI_NOP_IN && pdu.itt() != ISCSI_RESERVED_TAG) begin
      name = key(connection, pdu.itt());
      if (!items.exists(name)) begin
        problem($sformatf("NOP-In for ITT 0x%08x on %s, which sent no such ping", pdu.itt(),
                          connection));
        return;
      end
      item = items[name];
      if (item.answered || item.refused) problem($sformatf("second answer to ping %s", name));
      if (item.expected == FloodRefuse)
        problem($sformatf("ping %s of %0d bytes answered while the ping area was busy", name,
                          item.length));
      in_order(connection, item);
      item.answered = 1;
      answers++;
      void'(env.placement.release_echo(env.dram, pdu.data));
      if (holder_valid.exists(connection) && holder_valid[connection] &&
          holder_key[connection] == name) begin
        holder_known[connection] = 1;
        holder_stat_sn[connection] = pdu.stat_sn();
      end
      return;
    end

    // Answer to a Text request
    if (pdu.opcode() == ISCSI_TEXT_RSP) begin
      name = key(connection, pdu.itt());
      if (!texts.exists(name)) begin
        problem($sformatf("Text Response for ITT 0x%08x on %s, which sent no such request",
                          pdu.itt(), connection));
        return;
      end
      if (texts[name].done) problem($sformatf("second Text Response for %s", name));
      if (!pdu.final_bit() || pdu.bhs[1][6])
        problem($sformatf("Text Response for %s with F %0d and C %0d", name, pdu.final_bit(),
                          pdu.bhs[1][6]));
      texts[name].done = 1;
      texts_answered++;
      return;
    end
    if (pdu.opcode() != ISCSI_REJECT) return;

    // Reject, which must be reason 0x06 for a ping of the run and carry its header
    if (pdu.data.size() < ISCSI_BHS_BYTES) begin
      problem({"Reject without the rejected header: ", pdu.summary()});
      return;
    end
    itt = cw_tb_util::get32(pdu.data, 16);
    name = key(connection, itt);
    if (pdu.bhs[2] != REJECT_IMMEDIATE) begin
      problem($sformatf("Reject reason 0x%02x for ITT 0x%08x on %s", pdu.bhs[2], itt, connection));
      return;
    end
    if (!items.exists(name)) begin
      problem($sformatf("Reject 0x06 for ITT 0x%08x on %s, no ping of the run", itt, connection));
      return;
    end
    item = items[name];
    for (int i = 0; i < ISCSI_BHS_BYTES; i++) header.push_back(pdu.data[i]);
    if (header != item.header) problem($sformatf("Reject 0x06 for %s carries another header", name));
    if (item.answered || item.refused) problem($sformatf("Reject 0x06 for %s after its answer", name));
    if (item.expected == FloodAnswer)
      problem($sformatf("ping %s of %0d bytes refused with 0x06 while the ping area was free", name,
                        item.length));
    in_order(connection, item);
    item.refused = 1;
    refusals++;

    // Nothing more is owed for a refused ping
    foreach (env.links[i])
    if (env.links[i].conn.name == connection) env.links[i].session.pings.delete(itt);
  endfunction

  // Pings and Text requests still owed an answer. A second answer is a problem of its own, so
  // the counts are enough while the run waits, and the final list names what is missing.
  function int unsigned unsettled();
    int unsigned owed = pings_sent + texts_sent;
    int unsigned given = answers + refusals + texts_answered;
    return owed > given ? owed - given : 0;
  endfunction

  function void list_unsettled();
    foreach (items[name])
    if (!items[name].answered && !items[name].refused)
      problem($sformatf("ping %s of %0d bytes neither answered nor refused", name, items[name].length));
    foreach (texts[name]) if (!texts[name].done) problem($sformatf("Text request %s not answered", name));
  endfunction
endclass

// Compares the data of each Text request that firmware finds in DRAM with the data sent
class flood_text_check extends cw_top_fw_listener;
  flood_watch watch;
  cw_tb_dram dram;
  int unsigned checked;

  function new(flood_watch observer, cw_tb_dram memory);
    watch = observer;
    dram  = memory;
  endfunction

  virtual function void request(exception_record_t record, cw_tb_iscsi_pdu pdu);
    string name;
    if (record.kind != EXC_TEXT) return;
    name = $sformatf("%0d/%08x", record.session, pdu.itt());
    if (!watch.text_data.exists(name)) begin
      watch.problem($sformatf("firmware got a Text request %s that was never sent", name));
      return;
    end
    if (dram.read_bytes(record.data_addr, record.data_len) != watch.text_data[name])
      watch.problem($sformatf("Text request %s: firmware finds %0d bytes that differ from the %0d sent",
                              name, record.data_len, watch.text_data[name].size()));
    checked++;
  endfunction
endclass

// Right edge of the window the block advertises on each watched connection. The window field is
// the window shifted right, so the edge may fall back by less than one unit of the scale as the
// ACK moves (RFC 7323, section 2.4). Only a step back by a whole unit or more is a shrink.
class flood_edge extends cw_tb_frame_sink;
  cw_tb_frame_sink sink;
  int unsigned shift[bit [15:0]];
  bit [31:0] right_edge[bit [15:0]];
  bit edge_seen[bit [15:0]];
  int unsigned least_window[bit [15:0]];
  int unsigned zero_windows[bit [15:0]];
  int unsigned retracted;
  int unsigned segments;
  string problems[$];

  function void watch(cw_top_link link);
    shift[link.port] = link.tcp.snd_shift;
    edge_seen[link.port] = 0;
    least_window[link.port] = 32'hffff_ffff;
    zero_windows[link.port] = 0;
  endfunction

  virtual function void put(cw_tb_frame frame);
    cw_tb_segment segment = new();
    if (!frame.error && segment.parse(frame.data) == PARSE_OK && segment.has(TCP_ACK) &&
        shift.exists(segment.dst_port)) begin
      bit [15:0] port = segment.dst_port;
      int unsigned window = int'(segment.window) << shift[port];
      bit [31:0] advertised = segment.ack + window;
      bit [31:0] unit = 32'd1 << shift[port];
      segments++;
      if (window < least_window[port]) least_window[port] = window;
      if (window == 0) zero_windows[port]++;
      if (edge_seen[port] && cw_tb_util::seq_lt(advertised, right_edge[port])) begin
        retracted++;
        if (right_edge[port] - advertised >= unit) begin
          if (problems.size() < 20)
            $display("loss_flood: right edge of port %0d moved left from %0d to %0d at cycle %0d: %s",
                     port, right_edge[port], advertised, cw_tb_time::cycle, segment.summary());
          problems.push_back($sformatf(
                             "right edge of port %0d moved left from %0d to %0d (RFC 9293, section 3.8.6.2.2)",
                             port, right_edge[port], advertised));
        end
      end else right_edge[port] = advertised;
      edge_seen[port] = 1;
    end
    if (sink != null) sink.put(frame);
  endfunction
endclass

// Settings and counts shared by the workers
cw_top_env flood_env;
flood_watch flood_checks;
string flood_mode;
longint unsigned flood_seed;
int unsigned flood_steps;
int unsigned flood_backlog;
cw_top_link flood_queue[$];
cw_tb_iscsi_task flood_open[int unsigned][$];
cw_tb_iscsi_task flood_finished[$];
int unsigned flood_workers_done;
int unsigned flood_bursts;
bit flood_monitor_on;
longint unsigned flood_refused;

function automatic cw_tb_iscsi_task flood_ping(cw_top_link link, int unsigned length,
                                               int unsigned salt);
  bytes_t data = cw_top_env::pattern_data(length, salt);
  return link.session.ping(link.conn, data, 1);
endfunction

// Text Request in the command window, with a vendor key that pads its data
function automatic cw_tb_iscsi_task flood_text(cw_top_link link, cw_tb_rng rng);
  cw_tb_iscsi_pdu pdu = new(ISCSI_TEXT_REQ);
  cw_tb_iscsi_task entry = new();
  string keys[$];
  string pad = "";
  int unsigned length = rng.range(1, 900);
  for (int unsigned k = 0; k < length; k++) pad = $sformatf("%s%c", pad, 8'(97 + (k + length) % 26));
  keys.push_back("SendTargets=All");
  keys.push_back({"X-com.example.pad=", pad});
  entry.itt = link.session.allocate_itt();
  pdu.set_final(1);
  pdu.set_lun(0);
  pdu.set_word(16, entry.itt);
  pdu.set_word(20, ISCSI_RESERVED_TAG);
  pdu.data = cw_tb_iscsi_pdu::encode_keys(keys);
  flood_checks.expect_text(link, entry);
  link.session.submit(link.conn, pdu, entry);
  return entry;
endfunction

// Each connection and step writes a range of its own, so no two commands meet
function automatic cw_tb_iscsi_task flood_write(cw_top_link link, int unsigned step,
                                                int unsigned blocks);
  bit [63:0] lba = 64'h100000 + 64'(link.index) * 64'h40000 + 64'(step) * 128;
  bytes_t data = cw_top_env::pattern_data(512 * blocks, step * 13 + link.index);
  return link.session.write(link.conn, 0, lba, data);
endfunction

function automatic cw_tb_iscsi_task flood_read(cw_top_link link, cw_tb_rng rng,
                                               int unsigned blocks);
  bit [63:0] lba = 64'h400000 + 64'(link.index) * 64'h10000 + 64'(rng.range(0, 255)) * 128;
  return link.session.read(link.conn, 0, lba, blocks);
endfunction

// Check the data of a finished READ or WRITE against the flash model
function automatic void flood_check_task(cw_tb_iscsi_task entry);
  bytes_t flash;
  if (!entry.is_read && !entry.is_write) return;
  if (entry.status != 0)
    flood_checks.problem($sformatf("ITT 0x%08x on %s ended with status 0x%02x", entry.itt,
                                   entry.conn_name, entry.status));
  flash = flood_env.backend.read_flash(flood_env.layout.lun_namespace, entry.lba, entry.length);
  if (entry.is_read && entry.read_data != flash)
    flood_checks.problem($sformatf("READ ITT 0x%08x on %s returned other data than the flash holds",
                                   entry.itt, entry.conn_name));
  if (entry.is_write && entry.write_data != flash)
    flood_checks.problem($sformatf("WRITE ITT 0x%08x on %s left other data in flash", entry.itt,
                                   entry.conn_name));
endfunction

// Answers and completions so far, which must keep moving while any is owed
function automatic int unsigned flood_progress();
  return flood_checks.answers + flood_checks.refusals + flood_checks.texts_answered +
      flood_finished.size();
endfunction

// Fail a run in which nothing is answered or completed for flood_stall_cycles while requests are
// owed, with the contexts of every connection, long before the cycle watchdog
longint unsigned flood_stall_cycles = 400000;

task automatic flood_stalled();
  int unsigned counts[DropReasonCount];
  foreach (flood_env.links[i]) begin
    cw_tb_tcp_conn tcp = flood_env.links[i].tcp;
    $display("loss_flood: initiator %0d: snd_una %0d snd_nxt %0d send_end %0d snd_wnd %0d cwnd %0d rcv_nxt %0d, %0d timeouts, %0d probes, %0d segments received, %0d out of window",
             flood_env.links[i].index, tcp.snd_una, tcp.snd_nxt, tcp.send_end(), tcp.snd_wnd,
             tcp.cwnd, tcp.rcv_nxt, tcp.timeouts, tcp.window_probes, tcp.segments_received,
             tcp.out_of_window);
    flood_env.fw.dump_conn(flood_env.links[i].index);
  end
  read_drop_counters(flood_env, counts);
  for (int reason = 0; reason < DropReasonCount; reason++) begin
    drop_reason_e kind = drop_reason_e'(reason);
    if (counts[reason] != 0) $display("loss_flood: %0d frames dropped with %s", counts[reason], kind.name());
  end
  $fatal(1, "loss_flood: %0d requests owed, no answer and no completion for %0d cycles",
         flood_checks.unsettled(), flood_stall_cycles);
endtask

// Count the cycles in which the block refused a beat the MAC offered, watch for a stall and report
// progress
task automatic flood_monitor();
  longint unsigned next_report = cw_tb_time::cycle + 200000;
  int unsigned last_progress = flood_progress();
  longint unsigned moved_at = cw_tb_time::cycle;
  forever begin
    @(posedge clk);
    if (flood_monitor_on && rx_if.tvalid && !rx_if.tready) flood_refused++;
    if (flood_progress() != last_progress) begin
      last_progress = flood_progress();
      moved_at = cw_tb_time::cycle;
    end else if (flood_checks.unsettled() > 0 && cw_tb_time::cycle > moved_at + flood_stall_cycles)
      flood_stalled();
    if (cw_tb_time::cycle >= next_report) begin
      next_report += 200000;
      $display("loss_flood: cycle %0d, %0d pings sent, %0d answered, %0d refused, %0d commands done, MAC queue %0d frames",
               cw_tb_time::cycle, flood_checks.pings_sent, flood_checks.answers,
               flood_checks.refusals, flood_finished.size(), flood_env.mac_rx.backlog());
      $fflush();
    end
  end
endtask

// Hold the session's output a little ahead of the initiator's sender
task automatic flood_pace(cw_top_link link);
  while (link.tcp.send_end() - link.tcp.snd_nxt > flood_backlog) @(posedge clk);
endtask

// A flood of pings, most without data, with a WRITE among them now and then
task automatic flood_pings(cw_top_link link, cw_tb_rng rng, int unsigned count,
                           int unsigned data_percent, int unsigned write_every);
  for (int unsigned k = 0; k < count; k++) begin
    flood_pace(link);
    if (rng.range(1, 100) <= data_percent) void'(flood_ping(link, rng.range(1, 1024), k * 3 + 1));
    else void'(flood_ping(link, 0, k));
    if (write_every != 0 && k % write_every == write_every - 1)
      flood_open[link.index].push_back(flood_write(link, 1000 + k / write_every, rng.range(1, 32)));
  end
  flood_bursts++;
endtask

// Retire the finished commands of a connection
function automatic void flood_retire(int unsigned index);
  for (int k = 0; k < flood_open[index].size();) begin
    if (flood_open[index][k].done) begin
      flood_finished.push_back(flood_open[index][k]);
      flood_open[index].delete(k);
    end else k++;
  end
endfunction

// Wait while more than depth commands of a connection are open
task automatic flood_reap(int unsigned index, int unsigned depth);
  flood_retire(index);
  while (flood_open[index].size() > depth) begin
    @(posedge clk);
    flood_retire(index);
  end
endtask

// Random traffic of one connection, with short floods among it
task automatic flood_random_worker();
  cw_top_link link = flood_queue.pop_front();
  cw_tb_rng rng = new(flood_seed * 7919 + 64'(link.index));
  int unsigned draw;
  for (int unsigned step = 0; step < flood_steps; step++) begin
    draw = rng.range(1, 100);
    flood_pace(link);
    if (draw <= 6) flood_pings(link, rng, rng.range(50, 400), 5, 0);
    else if (draw <= 30) void'(flood_ping(link, 0, step * 7 + link.index));
    else if (draw <= 50) void'(flood_ping(link, rng.range(1, 1024), step * 7 + link.index));
    else if (draw <= 60) void'(flood_text(link, rng));
    else if (draw <= 80) flood_open[link.index].push_back(flood_write(link, step, rng.range(1, 32)));
    else flood_open[link.index].push_back(flood_read(link, rng, rng.range(1, 32)));
    flood_reap(link.index, 4);
  end
  flood_reap(link.index, 0);
  flood_workers_done++;
endtask

// READs and WRITEs of one connection beside the flood
task automatic flood_command_worker();
  cw_top_link link = flood_queue.pop_front();
  cw_tb_rng rng = new(flood_seed * 6007 + 64'(link.index));
  for (int unsigned step = 0; step < flood_steps; step++) begin
    if (rng.range(1, 100) <= 50)
      flood_open[link.index].push_back(flood_write(link, step, rng.range(1, 128)));
    else flood_open[link.index].push_back(flood_read(link, rng, rng.range(1, 128)));
    flood_reap(link.index, 4);
  end
  flood_reap(link.index, 0);
  flood_workers_done++;
endtask

// One long flood on one connection
task automatic flood_long_worker(int unsigned count, int unsigned data_percent);
  cw_top_link link = flood_queue.pop_front();
  cw_tb_rng rng = new(flood_seed * 4099 + 64'(link.index));
  flood_pings(link, rng, count, data_percent, 400);
  flood_reap(link.index, 0);
  flood_workers_done++;
endtask

// Check the SACK blocks and ACKs of one connection. The sender rules of the loss bench time the
// initiator's ACKs where they leave the network, and while eight initiators flood one port the MAC
// receive queue holds them for hundreds of microseconds, so those rules are not applied here.
function automatic void flood_receiver(loss_probe probe, cw_top_link link);
  loss_receiver_check receiver = new(
      $sformatf("receiver %0d", link.port), link.port, link.tcp.ts_enabled
  );
  probe.receivers.push_back(receiver);
  probe.sent.receivers.push_back(receiver);
  probe.arrived.receivers.push_back(receiver);
endfunction

// An odd number's inverse modulo 2^32, by Newton steps
function automatic bit [31:0] flood_inverse(bit [31:0] value);
  bit [31:0] inverse = value;
  repeat (5) inverse = inverse * (32'd2 - value * inverse);
  return inverse;
endfunction

// Ping floods through the network's impairments. The mode picks the traffic:
//   reorder  one connection floods while another runs commands, frames reordered and duplicated
//   loss     one connection floods while two run commands, frames lost in both directions
//   random   random requests with short floods on every connection
//   wrap     as reorder on a clean link, from an initiator ISS just below 2^32
task automatic scenario_flood();
  cw_top_env env;
  cw_tb_iscsi_params params;
  cw_top_link links[$];
  loss_probe probe;
  flood_edge edges;
  flood_text_check text_check;
  int unsigned connections = 2;
  int unsigned pings = 4000;
  int unsigned data_percent = 10;
  int unsigned below_wrap = 40000;
  int unsigned counts_before[DropReasonCount];
  int unsigned counts[DropReasonCount];
  int unsigned drops[DropReasonCount];
  int unsigned header_drops;
  int unsigned retransmitted = 0;
  int unsigned timeouts = 0;
  int unsigned probes = 0;
  int unsigned paws_drops = 0;
  int unsigned written = 0;
  int unsigned read = 0;
  int unsigned zero_windows = 0;
  longint unsigned started;
  bit clean;
  bit [31:0] first_seq;
  bit [15:0] wrap_port;
  bit [31:0] wrap_rest;
  string problems[$];

  flood_mode = "reorder";
  flood_steps = 16;
  void'($value$plusargs("flood=%s", flood_mode));
  void'($value$plusargs("connections=%d", connections));
  void'($value$plusargs("pings=%d", pings));
  void'($value$plusargs("data_percent=%d", data_percent));
  void'($value$plusargs("steps=%d", flood_steps));
  void'($value$plusargs("below_wrap=%d", below_wrap));
  void'($value$plusargs("stall=%d", flood_stall_cycles));
  flood_backlog = 16000;
  env = new("loss_flood", rx_if, tx_if, axi_if, apb_if);
  flood_env = env;
  flood_seed = env.seed;
  env.board.allow_reject = 1;
  env.acks.defer_failures = 1;
  env.pcap_options.push_back("--walk-iscsi");
  env.pcap_options.push_back("--allow-message 'Reply header not zero'");

  // The block closes the window of a flooding connection on purpose, and tshark takes the
  // initiator's window probes for keepalives
  env.pcap_options.push_back("--allow-zero-window");
  env.pcap_options.push_back("--allow tcp.analysis.keep_alive");
  env.pcap_options.push_back("--allow tcp.analysis.keep_alive_ack");

  // Frames wait in the MAC receive queue while the block holds the flood back, so the initiator's
  // timeout is raised as in the rate runs. The loss run keeps a shorter one to recover in time.
  env.tcp_cfg.rto_min = flood_mode == "loss" ? 200000 : 1000000;
  params = new();
  params.initial_r2t = 0;
  params.first_burst_length = 16384;
  params.max_burst_length = 65536;
  env.policy.first_burst_length = 16384;
  env.policy.max_burst_length = 65536;
  apply_params(env, params);
  loss_options(env);
  clean = env.network.i2t.drop_ppm + env.network.i2t.reorder_ppm + env.network.i2t.duplicate_ppm +
      env.network.i2t.corrupt_ppm + env.network.t2i.drop_ppm + env.network.t2i.reorder_ppm +
      env.network.t2i.duplicate_ppm == 0;
  probe = new(env);
  edges = new();
  edges.sink = env.mac_tx.sink;
  env.mac_tx.sink = edges;
  flood_checks = new(env);
  text_check = new(flood_checks, env.dram);
  env.fw.listeners.push_back(text_check);
  $display(
      "loss_flood: seed %0d, mode %s, %0d connections, %0d pings a flood (%0d%% with data), %0d steps, digests %0d, clean link %0d",
      env.seed, flood_mode, connections, pings, data_percent, flood_steps, env.policy.digests,
      clean);

  // Bring the block up and log every connection in
  env.start();
  dump_at(env);
  reset_block(16, 1);
  env.fw.init();
  for (int unsigned c = 0; c < connections; c++) begin
    cw_top_link link;

    // Set the host's connection count so the first initiator ISS lies just below 2^32. The count
    // only varies the ISS. Its factor is twice an odd number, so every even offset can be reached.
    if (flood_mode == "wrap" && c == 0) begin
      wrap_port = 16'(40001 + env.connects);
      wrap_rest = 32'(-longint'(below_wrap)) - 32'(wrap_port) * 32'h0101_0101 - 32'h1000_0000;
      wrap_rest[0] = 1'b0;
      env.host.connections_opened = (wrap_rest >> 1) * flood_inverse(32'h1e37_79b9);
    end
    env.open_link(link, params);

    // The scoreboard knows tasks by ITT alone, so each session takes its own range
    link.session.next_itt = 32'(c + 1) << 16;
    link.session.observers.push_back(flood_checks);
    flood_checks.session_of[link.conn.name] = link.params.session;
    flood_receiver(probe, link);
    edges.watch(link);
    links.push_back(link);
  end
  first_seq = links[0].tcp.snd_nxt;
  if (flood_mode == "wrap")
    $display("loss_flood: flood starts at initiator sequence 0x%08x, %0d bytes below the wrap",
             first_seq, 32'(0) - first_seq);
  fork
    probe.run();
  join_none

  // Start every connection with a READ
  foreach (links[i]) env.read_check(links[i], 64'h400 + 64'(i) * 16, 8);
  read_drop_counters(env, counts_before);
  foreach (links[i]) begin
    retransmitted -= links[i].tcp.retransmitted_segments;
    timeouts -= links[i].tcp.timeouts;
    probes -= links[i].tcp.window_probes;
    paws_drops -= links[i].tcp.paws_drops;
  end

  // Run the traffic with frames back to back
  while (!env.mac_rx.idle()) @(posedge clk);
  env.mac_rx.min_gap = 0;
  fork
    flood_monitor();
  join_none
  flood_monitor_on = 1;
  started = cw_tb_time::cycle;
  flood_workers_done = 0;
  foreach (links[i]) flood_queue.push_back(links[i]);
  foreach (links[i]) begin
    if (flood_mode == "random")
      fork
        flood_random_worker();
      join_none
    else if (i == 0)
      fork
        flood_long_worker(pings, data_percent);
      join_none
    else
      fork
        flood_command_worker();
      join_none
  end
  while (flood_workers_done < links.size()) @(posedge clk);

  // Wait for the answers still owed, well within the watchdog
  for (int waited = 0; flood_checks.unsettled() > 0; waited++) begin
    if (waited > 3000000) begin
      problems.push_back($sformatf("%0d pings or Text requests unanswered 3,000,000 cycles after the traffic",
                                   flood_checks.unsettled()));
      break;
    end
    @(posedge clk);
  end
  env.mac_rx.min_gap = 3;
  flood_monitor_on = 0;
  $display("loss_flood: traffic ended after %0d cycles", cw_tb_time::cycle - started);
  repeat (20000) @(posedge clk);

  // Counters, answers and data
  read_drop_counters(env, counts);
  foreach (links[i]) begin
    retransmitted += links[i].tcp.retransmitted_segments;
    timeouts += links[i].tcp.timeouts;
    probes += links[i].tcp.window_probes;
    paws_drops += links[i].tcp.paws_drops;
    zero_windows += edges.zero_windows[links[i].port];
    $display("loss_flood: connection %0d: least window %0d, %0d zero windows, %0d probes, %0d segments sent again, %0d timeouts",
             links[i].index, edges.least_window[links[i].port], edges.zero_windows[links[i].port],
             links[i].tcp.window_probes, links[i].tcp.retransmitted_segments,
             links[i].tcp.timeouts);
  end
  for (int reason = 0; reason < DropReasonCount; reason++)
    drops[reason] = counts[reason] - counts_before[reason];
  foreach (flood_finished[k]) begin
    flood_check_task(flood_finished[k]);
    if (flood_finished[k].is_write) written++;
    else if (flood_finished[k].is_read) read++;
  end
  probe.report();
  $display("loss_flood: %0d floods, %0d pings: %0d answered, %0d refused with 0x06, %0d answered after a later ping's answer; %0d Text requests, %0d answered, %0d checked in DRAM; %0d WRITEs and %0d READs checked",
           flood_bursts, flood_checks.pings_sent, flood_checks.answers, flood_checks.refusals,
           flood_checks.out_of_order, flood_checks.texts_sent, flood_checks.texts_answered,
           text_check.checked, written, read);
  $display("loss_flood: %0d segments of the block watched, %0d retracted their right edge by less than a scale unit, tready low in %0d cycles",
           edges.segments, edges.retracted, flood_refused);
  header_drops = drops[DROP_MAC_ERROR] + drops[DROP_IP_CHECKSUM] + drops[DROP_TCP_CHECKSUM] +
      drops[DROP_RUNT] + drops[DROP_OVERSIZE] + drops[DROP_FRAGMENT] + drops[DROP_BAD_HEADER];
  for (int reason = 0; reason < DropReasonCount; reason++) begin
    drop_reason_e kind = drop_reason_e'(reason);
    if (drops[reason] != 0) $display("loss_flood: %0d frames dropped with %s", drops[reason], kind.name());
  end

  // The block drops only what the network spoiled: corrupted frames on their checksum, and
  // duplicates, reordered copies, retransmissions and closed-window probes below or outside the window
  if (header_drops != env.network.i2t.corrupted)
    problems.push_back($sformatf("%0d frames corrupted on the way in, %0d dropped on a checksum or header",
                                 env.network.i2t.corrupted, header_drops));
  if (drops[DROP_STORE_FULL] != 0)
    problems.push_back($sformatf("%0d frames dropped as DROP_STORE_FULL", drops[DROP_STORE_FULL]));
  if (drops[DROP_FW_RING_FULL] != 0)
    problems.push_back($sformatf("%0d frames dropped as DROP_FW_RING_FULL", drops[DROP_FW_RING_FULL]));
  if (drops[DROP_OOO_LIMIT] != 0)
    problems.push_back($sformatf("%0d frames dropped as DROP_OOO_LIMIT", drops[DROP_OOO_LIMIT]));
  if (clean) begin
    if (drops[DROP_PAWS] != 0)
      problems.push_back($sformatf("%0d frames dropped as DROP_PAWS on a clean link", drops[DROP_PAWS]));
    if (drops[DROP_OUT_OF_WINDOW] > probes)
      problems.push_back($sformatf("%0d frames dropped as DROP_OUT_OF_WINDOW on a clean link, %0d window probes",
                                   drops[DROP_OUT_OF_WINDOW], probes));
    if (retransmitted != 0 || timeouts != 0)
      problems.push_back($sformatf("the initiator sent %0d segments again after %0d timeouts on a clean link",
                                   retransmitted, timeouts));
  end else if (drops[DROP_PAWS] + drops[DROP_OUT_OF_WINDOW] >
               env.network.i2t.duplicated + env.network.i2t.reordered + retransmitted + probes)
    problems.push_back($sformatf("%0d frames dropped on PAWS or the window, more than the %0d duplicated, %0d reordered, %0d sent again and %0d probes",
                                 drops[DROP_PAWS] + drops[DROP_OUT_OF_WINDOW],
                                 env.network.i2t.duplicated, env.network.i2t.reordered,
                                 retransmitted, probes));
  if (flood_refused != 0)
    problems.push_back($sformatf("tready low in %0d cycles while the MAC offered a beat", flood_refused));
  if (paws_drops != 0)
    problems.push_back($sformatf("the initiator dropped %0d segments on PAWS", paws_drops));

  // Every request answered as the models say, and the window never shrank
  flood_checks.list_unsettled();
  foreach (flood_checks.problems[i]) problems.push_back(flood_checks.problems[i]);
  foreach (edges.problems[i]) problems.push_back(edges.problems[i]);
  foreach (env.acks.failures[i]) problems.push_back(env.acks.failures[i]);

  // The run must have reached what it is about
  if (flood_checks.answers == 0 || flood_mode != "random" && flood_checks.pings_sent < pings)
    problems.push_back($sformatf("only %0d pings sent and %0d answered", flood_checks.pings_sent,
                                 flood_checks.answers));
  if (written == 0) problems.push_back("no WRITE was checked");
  if (flood_mode == "random" && (flood_checks.texts_sent == 0 || flood_checks.refusals == 0))
    problems.push_back("no Text request sent or no ping refused");
  if (text_check.checked != flood_checks.texts_sent)
    problems.push_back($sformatf("firmware checked %0d of %0d Text requests", text_check.checked,
                                 flood_checks.texts_sent));
  if (flood_mode == "reorder" && (env.network.i2t.reordered == 0 || env.network.i2t.duplicated == 0))
    problems.push_back("the network reordered or duplicated nothing");
  if (flood_mode == "loss" && (env.network.i2t.dropped == 0 || env.network.t2i.dropped == 0))
    problems.push_back("the network lost nothing in one direction");
  if (flood_mode == "wrap" && !cw_tb_util::seq_lt(first_seq, 32'(0)) ||
      flood_mode == "wrap" && cw_tb_util::seq_lt(links[0].tcp.snd_nxt, 32'(0 + 65536 * 2)))
    problems.push_back($sformatf("the flood ran from 0x%08x to 0x%08x, not across the wrap and two areas",
                                 first_seq, links[0].tcp.snd_nxt));
  foreach (problems[i]) if (i < 20) $display("loss_flood: %s", problems[i]);
  if (problems.size() > 0)
    $fatal(1, "loss_flood: %0d problems, the first: %s", problems.size(), problems[0]);

  // Every connection still serves a READ
  foreach (links[i]) env.read_check(links[i], 64'h800 + 64'(i) * 16, 8);
  env.finish();
endtask
