// Logins against a full exception queue

// Track how long each initiator connection has had data that the block has not acknowledged.
// One-byte segments are left out, because a zero-window probe may go unacknowledged for good.
class login_stall_watch;
  longint unsigned bound;
  longint unsigned longest;
  int unsigned longest_port;
  bit [31:0] data_end[int unsigned];
  bit [31:0] acked[int unsigned];
  bit waiting[int unsigned];
  longint unsigned since[int unsigned];

  function new(longint unsigned limit);
    bound = limit;
  endfunction

  static function bit after(bit [31:0] a, bit [31:0] b);
    return a != b && 32'(a - b) < 32'h8000_0000;
  endfunction

  local function void update(int unsigned port);
    bit open = data_end.exists(port) && (!acked.exists(port) || after(data_end[port], acked[port]));
    if (open && !waiting[port]) since[port] = cw_tb_time::cycle;
    waiting[port] = open;
  endfunction

  function void seen(cw_tb_frame frame, bit from_block);
    cw_tb_segment segment = new();
    int unsigned port;
    if (frame.error || segment.parse(frame.data) != PARSE_OK) return;
    port = 32'(from_block ? segment.dst_port : segment.src_port);
    if (!waiting.exists(port)) waiting[port] = 0;

    // Data end from the initiator
    if (!from_block && segment.payload.size() > 1) begin
      bit [31:0] last = segment.seq + 32'(segment.payload.size());
      if (!data_end.exists(port) || after(last, data_end[port])) data_end[port] = last;
    end

    // ACK progress from the block
    if (from_block && segment.has(TCP_ACK) && (!acked.exists(port) || after(segment.ack, acked[port])))
    begin
      acked[port] = segment.ack;
      since[port] = cw_tb_time::cycle;
    end
    update(port);
  endfunction

  function void check(string label);
    foreach (waiting[port]) begin
      longint unsigned waited;
      if (!waiting[port]) continue;
      waited = cw_tb_time::cycle - since[port];
      if (waited > longest) begin
        longest = waited;
        longest_port = port;
      end
      if (waited > bound)
        cw_tb_report::fail(label, $sformatf(
                           "port %0d: no ACK progress for %0d cycles with data outstanding (bound %0d)",
                           port, waited, bound));
    end
  endfunction
endclass

// Pass frames on and show each to the watch
class login_stall_tap extends cw_tb_frame_sink;
  cw_tb_frame_sink sink;
  login_stall_watch watch;
  bit from_block;

  function new(login_stall_watch owner, bit direction);
    watch = owner;
    from_block = direction;
  endfunction

  virtual function void put(cw_tb_frame frame);
    watch.seen(frame, from_block);
    if (sink != null) sink.put(frame);
  endfunction
endclass

// Hold the final login of one connection for some cycles, popping nothing, and hand over the
// deferred connections meanwhile
class login_queue_hook extends cw_top_fw_login_hook;
  cw_top_fw fw;
  int unsigned conn_index;
  longint unsigned delay;
  bit fired;
  longint unsigned popped_at;
  longint unsigned released_at;
  int unsigned handed_over;
  int unsigned queued;

  virtual task before_update(cw_top_fw_conn conn);
    longint unsigned deadline;
    if (fired || conn.index != conn_index) return;
    fired = 1;
    popped_at = cw_tb_time::cycle;
    deadline = popped_at + delay;
    $display("multi_login_queue: final login of connection %0d popped at cycle %0d, held for %0d cycles",
             conn.index, popped_at, delay);

    // Hand over every deferred connection
    fw.defer_handover = 0;
    while (fw.deferred.size() > 0) begin
      cw_top_fw_conn next = fw.deferred.pop_front();
      cw_tb_segment ack = fw.deferred_acks.pop_front();
      fw.hand_over(next, ack);
      handed_over++;
    end
    $display("multi_login_queue: %0d connections handed over by cycle %0d", handed_over,
             cw_tb_time::cycle);

    // Wait out the delay
    while (cw_tb_time::cycle < deadline) @(posedge fw.apb.vif.clk);
    fw.queued_exceptions(queued);
    released_at = cw_tb_time::cycle;
    $display("multi_login_queue: configuration of connection %0d written at cycle %0d with %0d records queued",
             conn.index, released_at, queued);
  endtask
endclass

// State of the READ and WRITE load on the first connection
bit login_load_stop;
int unsigned login_load_issued;
int unsigned login_load_finished;
longint unsigned login_load_longest;
int unsigned login_jobs_done;
cw_top_link login_jobs[$];
cw_top_link login_job_leaders[$];

// READs and WRITEs at a fixed depth, each checked against the flash model as it completes
task automatic login_load(cw_top_env env, cw_top_link link, int unsigned depth,
                          int unsigned write_percent, longint unsigned gap_bound);
  cw_tb_rng rng = new(env.seed * 31 + 7);
  cw_tb_iscsi_task open[$];
  longint unsigned last_progress = cw_tb_time::cycle;
  while (!login_load_stop || open.size() > 0) begin
    // Issue up to the depth
    while (!login_load_stop && open.size() < depth) begin
      int unsigned blocks;
      bit [63:0] lba;
      blocks = rng.range(1, 16);
      lba = 64'h10_0000 + 64'(login_load_issued) * 64'd16;
      if (open.size() == 0) last_progress = cw_tb_time::cycle;
      if (rng.range(1, 100) <= write_percent) begin
        bytes_t data = cw_top_env::pattern_data(blocks << env.layout.lun_block_shift,
                                                login_load_issued);
        open.push_back(link.session.write(link.conn, 0, lba, data));
      end else open.push_back(link.session.read(link.conn, 0, lba, blocks));
      login_load_issued++;
    end

    // Check what completed
    for (int i = 0; i < open.size();) begin
      if (open[i].done) begin
        bytes_t stored = env.backend.read_flash(env.layout.lun_namespace, open[i].lba,
                                                open[i].blocks << env.layout.lun_block_shift);
        if (open[i].status != 0)
          $fatal(1, "multi_login_queue: ITT 0x%08x ended with status 0x%02x", open[i].itt,
                 open[i].status);
        if (open[i].is_read && open[i].read_data != stored)
          $fatal(1, "multi_login_queue: READ of LBA %0d returned other data than the flash holds",
                 open[i].lba);
        if (open[i].is_write && open[i].write_data != stored)
          $fatal(1, "multi_login_queue: WRITE of LBA %0d left other data in flash", open[i].lba);
        login_load_finished++;
        last_progress = cw_tb_time::cycle;
        open.delete(i);
      end else i++;
    end

    // Bound the time without a completion
    if (open.size() > 0 && cw_tb_time::cycle - last_progress > login_load_longest)
      login_load_longest = cw_tb_time::cycle - last_progress;
    if (open.size() > 0 && cw_tb_time::cycle - last_progress > gap_bound)
      $fatal(1, "multi_login_queue: no command of the loaded session completed for %0d cycles (bound %0d), %0d open",
             cw_tb_time::cycle - last_progress, gap_bound, open.size());
    @(posedge clk);
  end
endtask

// Check the stall watch every thousand cycles
task automatic login_stall_checks(login_stall_watch watch);
  forever begin
    repeat (1000) @(posedge clk);
    watch.check("multi_login_queue");
  end
endtask

// Wait for the handover if it is still to come, then log in
task automatic login_worker(cw_top_env env);
  cw_top_link link = login_jobs.pop_front();
  cw_top_link leader = login_job_leaders.pop_front();
  env.fw.wait_port_handed_over(32'(link.port), link.index, 4000000);
  env.finish_link(link, leader);
  login_jobs_done++;
endtask

// One READ on a connection, checked against the flash model
task automatic login_read_worker(cw_top_env env);
  cw_top_link link = login_jobs.pop_front();
  env.read_check(link, 64'h80_0000 + 64'(link.index) * 64'd64, 8);
  login_jobs_done++;
endtask

// One session runs READs and WRITEs while every other connection index logs in. The second
// connection leads a session of its own or joins the loaded one. With a delay,
// firmware holds the final login of a second connection that long and hands the others over
// meanwhile, so their Login Requests fill the exception queue before the CONN_UPDATE.
task automatic scenario_login_queue();
  cw_top_env env;
  cw_tb_iscsi_params params;
  login_queue_hook hook;
  login_stall_watch stalls;
  login_stall_tap inbound;
  login_stall_tap outbound;
  cw_top_link first;
  cw_top_link second;
  cw_top_link others[$];
  cw_top_link leaders[$];
  longint unsigned delay = 30000;
  int unsigned write_percent = 50;
  int unsigned joined = 0;
  int unsigned depth = 8;
  longint unsigned command_bound = 10000;
  longint unsigned stall_bound = 100000;
  longint unsigned login_bound = 2000000;
  longint unsigned logins_started;
  longint unsigned logins_ended;
  int unsigned finished_before;
  int unsigned leader_count = 0;
  bit [31:0] store_full;

  void'($value$plusargs("delay=%d", delay));
  void'($value$plusargs("write_percent=%d", write_percent));
  void'($value$plusargs("joined=%d", joined));
  env = new("multi_login_queue", rx_if, tx_if, axi_if, apb_if);
  params = new();
  apply_params(env, params);
  env.tcp_cfg.rto_min = 1000000;
  stalls = new(stall_bound);
  inbound = new(stalls, 0);
  outbound = new(stalls, 1);
  inbound.sink = env.mac_rx;
  env.network.i2t.sink = inbound;
  outbound.sink = env.acks.outbound;
  env.mac_tx.sink = outbound;
  $display("multi_login_queue: seed %0d, %0d connections, delay %0d cycles, %0d%% WRITEs at depth %0d, second connection %s",
           env.seed, ConnCount, delay, write_percent, depth,
           joined != 0 ? "in the loaded session" : "leads its own session");
  $display("multi_login_queue: bounds %0d cycles for a command, %0d without ACK progress or a completion, %0d for the logins",
           command_bound, stall_bound, login_bound);

  env.start();
  dump_at(env);
  reset_block(16, 1);
  env.fw.init();
  env.fw.command_bound = command_bound;
  fork
    login_stall_checks(stalls);
  join_none

  // Loaded session
  env.open_link(first, params);
  fork
    login_load(env, first, depth, write_percent, stall_bound);
  join_none
  while (login_load_finished < 2 * depth) @(posedge clk);
  $display("multi_login_queue: load running on connection %0d, %0d commands done", first.index,
           login_load_finished);

  // Second connection, handed over now and logged in later
  second = new();
  if (joined != 0) env.start_link(second, params, 0, 0, 16'h0064, 48'h80_1234_5678_00, first);
  else env.start_link(second, params);
  if (delay != 0) begin
    hook = new();
    hook.fw = env.fw;
    hook.conn_index = second.index;
    hook.delay = delay;
    env.fw.login_hook = hook;
    env.fw.defer_handover = 1;
  end

  // Every other connection index: two followers of the second session, then pairs
  for (int unsigned c = 0; c < ConnCount - 2; c++) begin
    cw_top_link link;
    cw_top_link leader;
    link = new();
    if (c < 2) leader = second;
    else if (c % 2 == 0) leader = null;
    else leader = others[c-1];
    env.start_link(link, params, 0, 0, 16'h0064, 48'h80_1234_5678_00, leader, 0, null, null,
                   delay == 0);
    if (delay != 0)
      for (int waited = 0; env.fw.deferred.size() < c + 1; waited++) begin
        if (waited > 400000) $fatal(1, "multi_login_queue: handshake of port %0d not seen", link.port);
        @(posedge clk);
      end
    others.push_back(link);
    leaders.push_back(leader);
    if (leader == null) leader_count++;
  end
  $display("multi_login_queue: %0d more connections past their handshake, %0d of them lead a session, %s",
           others.size(), leader_count, delay != 0 ? "handover deferred" : "handed over");

  // Start every login at once
  logins_started = cw_tb_time::cycle;
  finished_before = login_load_finished;
  login_jobs_done = 0;
  login_jobs.push_back(second);
  login_job_leaders.push_back(joined != 0 ? first : null);
  foreach (others[i]) begin
    login_jobs.push_back(others[i]);
    login_job_leaders.push_back(leaders[i]);
  end
  for (int unsigned i = 0; i <= others.size(); i++) begin
    fork
      login_worker(env);
    join_none
  end
  while (login_jobs_done < others.size() + 1) begin
    if (cw_tb_time::cycle - logins_started > login_bound)
      $fatal(1, "multi_login_queue: %0d of %0d logins complete after %0d cycles (bound %0d)",
             login_jobs_done, others.size() + 1, cw_tb_time::cycle - logins_started, login_bound);
    @(posedge clk);
  end
  logins_ended = cw_tb_time::cycle;
  if (hook != null) begin
    if (!hook.fired) $fatal(1, "multi_login_queue: the final login of connection %0d was not held",
                            second.index);
    $display("multi_login_queue: at the configuration %0d records were queued and %0d of %0d leading Login Requests waited",
             hook.queued, leader_count - hook.queued, leader_count);
    if (hook.queued == 0 || hook.queued >= leader_count)
      $fatal(1, "multi_login_queue: the exception queue held %0d records at the configuration, so no request waited behind it",
             hook.queued);
  end
  $display("multi_login_queue: %0d logins complete in %0d cycles, %0d commands of the loaded session done meanwhile",
           others.size() + 1, logins_ended - logins_started, login_load_finished - finished_before);

  // One READ on every new connection while the load goes on
  login_jobs_done = 0;
  login_jobs.delete();
  login_jobs.push_back(second);
  foreach (others[i]) login_jobs.push_back(others[i]);
  for (int unsigned i = 0; i <= others.size(); i++) begin
    fork
      login_read_worker(env);
    join_none
  end
  while (login_jobs_done < others.size() + 1) @(posedge clk);
  finished_before = login_load_finished;
  while (login_load_finished < finished_before + 2 * depth) @(posedge clk);
  login_load_stop = 1;
  first.session.wait_idle();
  $display("multi_login_queue: %0d commands of the loaded session checked, longest wait for a completion %0d cycles",
           login_load_finished, login_load_longest);
  $display("multi_login_queue: longest command wait %0d cycles, longest wait for ACK progress %0d cycles (port %0d)",
           env.fw.command_longest, stalls.longest, stalls.longest_port);

  // No frame may be lost to the frame store on a clean link
  env.apb.read(RegStatBase + 16'(4 * DROP_STORE_FULL), store_full);
  print_drops(env);
  if (store_full != 0)
    $fatal(1, "multi_login_queue: %0d frames dropped as DROP_STORE_FULL on a clean link", store_full);
  env.finish();
endtask

// Print every nonzero drop counter
task automatic print_drops(cw_top_env env);
  bit [31:0] value;
  for (int reason = 0; reason < DropReasonCount; reason++) begin
    drop_reason_e kind = drop_reason_e'(reason);
    env.apb.read(RegStatBase + 16'(4 * reason), value);
    if (value != 0) $display("multi_login_queue: %0d frames dropped as %s", value, kind.name());
  end
endtask
