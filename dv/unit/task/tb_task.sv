// Task unit testbench

// The models index and count with plain integers and share bookkeeping between processes
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off MULTIDRIVENPROC

module tb_task;
  import cw_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset, run options
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int unsigned seed = 1;
  int unsigned commands_per_phase = 300;
  int unsigned cycle_limit = 400000;
  int unsigned reset_phases = 1;
  int unsigned stall_percent = 25;
  int unsigned digest_percent = 5;
  longint unsigned cycle = 0;

  int unsigned session_count = 4;
  string scenario = "random";
  localparam int unsigned BlockShift = 9;
  localparam logic [39:0] TaskBase = 40'h10_0000_0000;
  localparam logic [4:0] TaskShift = 5'd16;
  localparam logic [39:0] ControlBase = 40'h20_0000_0000;
  localparam logic [39:0] SqBase = 40'h30_0000_0000;
  localparam logic [39:0] SqDoorbell = 40'h30_1000_0008;
  localparam logic [39:0] CqBase = 40'h40_0000_0000;
  localparam logic [39:0] SenseBase = 40'h50_0000_0000;
  localparam int unsigned SqShift = 5;
  localparam int unsigned CqShift = 5;

  // ---------------------------------------------------------------------------
  // Interfaces and the unit
  // ---------------------------------------------------------------------------
  cw_cfg_if cfg_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(hdr_req_t)
  ) hdr_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(hdr_rsp_t)
  ) hdr_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(pdu_end_t)
  ) pdu_end (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(tx_work_t)
  ) tx_work (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(tx_prefetch_t)
  ) tx_prefetch (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(tx_done_t)
  ) tx_done (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(fw_request_t)
  ) fw_request (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(fw_completion_t)
  ) fw_completion (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(logic [15:0])
  ) cq_doorbell (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(recover_t)
  ) recover (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(sess_setup_t)
  ) sess_setup (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(sess_seq_t),
      .Depth(SessCount)
  ) sess_seq (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(task_cmd_t),
      .Depth(TaskCount)
  ) task_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(sess_cfg_t),
      .Depth(SessCount)
  ) sess_cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(task_tx_t),
      .Depth(TaskCount)
  ) task_tx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_dma_rd_if dma_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_dma_wr_if dma_wr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_level_if #(
      .T(logic [15:0])
  ) sq_tail (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_level_if #(
      .T(logic [15:0])
  ) cq_head (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_level_if #(
      .T(time_base_t)
  ) time_base (
      .clk  (clk),
      .rst_n(rst_n)
  );
  logic busy;

  // Gate the unit's clock as the top level does, on busy and the valid of every input, in the
  // scenarios that set gate_clock. free_clk stays on the bench clock.
  bit          gate_clock = 1'b0;
  logic        dut_clk;
  logic        dut_enable;
  int unsigned gated_cycles = 0;

  assign dut_enable = !gate_clock || busy || hdr_req.valid || pdu_end.valid || tx_done.valid ||
      fw_completion.valid || cq_doorbell.valid || recover.valid || sess_setup.valid ||
      sess_seq.rsp_valid || task_cmd.rsp_valid || sess_cfg.rsp_valid || task_tx.rsp_valid ||
      dma_rd.rsp_valid || dma_wr.done_valid || !rst_n;

  cw_clock_gate u_gate (
      .clk        (clk),
      .enable     (dut_enable),
      .test_enable(1'b0),
      .gated_clk  (dut_clk)
  );

  always @(posedge clk) if (!dut_enable) gated_cycles++;

  // One microsecond a cycle, faster where a scenario waits for Time2Retain
  int unsigned time_step = 1;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_base.data <= '0;
    end else begin
      time_base.data.now_us <= time_base.data.now_us + time_us_t'(time_step);
    end
  end

  cw_task dut (
      .clk          (dut_clk),
      .free_clk     (clk),
      .rst_n        (rst_n),
      .cfg          (cfg_bus),
      .time_base    (time_base),
      .busy         (busy),
      .sq_tail      (sq_tail),
      .cq_head      (cq_head),
      .hdr_req      (hdr_req),
      .hdr_rsp      (hdr_rsp),
      .pdu_end      (pdu_end),
      .tx_work      (tx_work),
      .tx_prefetch  (tx_prefetch),
      .tx_done      (tx_done),
      .fw_request   (fw_request),
      .fw_completion(fw_completion),
      .cq_doorbell  (cq_doorbell),
      .recover      (recover),
      .sess_setup   (sess_setup),
      .sess_seq     (sess_seq),
      .task_cmd     (task_cmd),
      .sess_cfg     (sess_cfg),
      .task_tx      (task_tx),
      .dma_rd       (dma_rd),
      .dma_wr       (dma_wr)
  );

  function automatic void fail(string message);
    $display("[%0d] FAIL: %s", cycle, message);
    $fatal(1, "TEST FAILED");
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) fail("cycle watchdog expired");
  end

  // ---------------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------------
  typedef enum int {
    CMD_READ,
    CMD_WRITE,
    CMD_TEXT,
    CMD_PING,
    CMD_OTHER,
    CMD_TMF,
    CMD_LOGOUT
  } cmd_kind_e;

  typedef struct {
    int unsigned id;
    cmd_kind_e kind;
    int unsigned session;
    int unsigned conn;
    logic [31:0] cmd_sn;
    logic [31:0] itt;
    bit immediate;
    int unsigned task_index;
    int unsigned blocks;
    logic [31:0] lba;
    int unsigned xfer;
    int unsigned immediate_len;
    int unsigned unsol_end;
    int unsigned next_r2t;
    int unsigned outstanding;
    int unsigned sent;
    bit submitted;
    bit released;
    bit backend_done;
    bit finished;
    logic [7:0] expect_status;
    longint unsigned retry_after;
    bit waiting;
    bit resend;
    logic [31:0] resend_sn;
    int unsigned resend_offset;
    logic [31:0] stat_sn;
    bit credited;
    // ExpStatSN of an immediate ping, the newest StatSN handed out unless exp_given is set
    bit exp_given;
    logic [31:0] exp_stat_sn;
  } command_t;

  typedef struct {
    bit initial_r2t;
    bit immediate_data;
    int unsigned first_burst;
    int unsigned max_burst;
    int unsigned max_outstanding;
    int unsigned quota;
    logic [31:0] initial_cmd_sn;
    logic [15:0] tsih;
  } session_param_t;

  command_t commands[int unsigned];
  int unsigned live_task[int unsigned];
  int unsigned pool[$];
  session_param_t params[SessCount];
  logic [31:0] next_cmd_sn[SessCount];
  logic [31:0] last_backend_sn[SessCount];
  bit backend_seen[SessCount];
  logic [31:0] last_fw_sn[SessCount];
  bit fw_seen[SessCount];
  logic [31:0] last_release_sn[SessCount];
  bit release_seen[SessCount];
  logic [31:0] last_nop_sn[SessCount];
  bit nop_seen[SessCount];
  int unsigned release_count = 0;
  sess_seq_t seq_image[SessCount];
  bit seq_valid[SessCount];
  task_cmd_t task_image[TaskCount];
  sess_cfg_t cfg_store[SessCount];
  int unsigned next_id = 0;
  int unsigned created = 0;
  int unsigned finished = 0;
  int unsigned r2t_count = 0;
  int unsigned nop_window_count = 0;
  int unsigned nop_expstatsn_count = 0;
  // Cycles the header in flight has waited for its answer
  int unsigned header_waited = 0;

  // Ping area model of each connection, and the immediate pings whose echo is due in order
  bit ping_busy[ConnCount];
  bit ping_echoed[ConnCount];
  logic [31:0] ping_echo_sn[ConnCount];
  longint unsigned ping_echo_cycle[ConnCount];
  longint unsigned ping_freed_cycle[ConnCount];
  int unsigned ping_echo_due[$];
  int ping_owner[ConnCount];
  int unsigned ping_report_id[logic [31:0]];
  bit hold_ping_reports = 1'b0;
  int unsigned stale_report_count = 0;
  int unsigned ping_area_count = 0;
  int unsigned ping_refused_count = 0;
  int unsigned buffer_echo_count = 0;
  int unsigned last_ping;
  // ExpStatSN pings seen, with their connection and cycle
  typedef struct {
    int unsigned     conn;
    longint unsigned cycle;
  } ping_t;
  ping_t pings[$];
  int unsigned discard_count = 0;
  int unsigned early_count = 0;
  int unsigned stale_cqe_count = 0;
  int unsigned collected_count = 0;
  logic [15:0] epoch = 16'd1;
  logic backend_ready = 1'b1;
  logic backend_enable = 1'b1;
  int unsigned pause_percent = 0;
  longint unsigned enable_changed = 0;
  int unsigned pause_count = 0;
  int unsigned resumed_count = 0;
  bit pause_resumed = 1'b0;
  bit dma_wr_held = 1'b0;

  // Level 2 scenario: acknowledgements held back, StatSNs handed out, task_tx reads answered
  bit hold_acked = 1'b0;
  logic [31:0] stat_counter = 32'd1000;
  bit task_tx_allowed = 1'b0;
  task_tx_t task_tx_entry = '0;
  int unsigned task_tx_reads = 0;
  int unsigned resend_count = 0;
  // Data SNACK answers: the replay work the next SNACK expects, and the replays seen
  bit replay_expected = 1'b0;
  int unsigned replay_id;
  logic [31:0] replay_sn;
  int unsigned replay_run;
  int unsigned replay_count = 0;

  typedef struct {
    int unsigned id;
    int unsigned offset;
    int unsigned length;
    bit solicited;
    bit last_of_burst;
  } data_out_t;
  data_out_t data_queue[$];

  // Directed WRITE runs: R2Ts and statuses are logged for the scenario, and every byte placed
  bit directed = 1'b0;
  // Hold tx_work not ready, to fill the engine's work queue
  bit work_hold = 1'b0;
  bit trace = 1'b0;
  tx_work_t r2t_log[$];
  tx_work_t status_log[$];
  bit byte_placed[int unsigned][int unsigned];

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  // Read every register as zero from reset until the set-up is written
  bit config_written = 1'b1;
  cw_cfg_t config_value;
  always_comb begin
    config_value = '0;
    config_value.epoch = epoch;
    config_value.backend_ready = backend_ready;
    config_value.backend_enable = backend_enable;
    config_value.default_quota = DefaultQuota;
    config_value.task_buffer_base = TaskBase;
    config_value.task_buffer_shift = TaskShift;
    config_value.control_base = ControlBase;
    config_value.backend_sq_base = SqBase;
    config_value.backend_sq_shift = 4'(SqShift);
    config_value.backend_sq_doorbell = SqDoorbell;
    config_value.backend_cq_base = CqBase;
    config_value.backend_cq_shift = 4'(CqShift);
    config_value.sense_base = SenseBase;
    config_value.lun_valid = 16'h0003;
    config_value.lun_block_shift[0] = 4'(BlockShift);
    config_value.lun_block_shift[1] = 4'd12;
    config_value.lun_namespace[0] = 16'd7;
    if (!config_written) config_value = '0;
  end
  assign cfg_bus.cfg = config_value;
  logic init_done = 1'b0;
  assign cfg_bus.init_done = init_done;

  // ---------------------------------------------------------------------------
  // Context model: session configuration reads, mirror writes
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned index;
    longint unsigned due;
  } ctx_read_t;
  ctx_read_t cfg_reads[$];

  // ---------------------------------------------------------------------------
  // Directed ordering scenarios
  // ---------------------------------------------------------------------------
  function automatic int unsigned new_command(int unsigned s, cmd_kind_e kind, logic [31:0] cmd_sn);
    command_t command;
    session_param_t p;
    p = params[s];
    command = '{kind: CMD_READ, expect_status: ScsiGood, default: 0};
    command.id = next_id++;
    command.kind = kind;
    command.session = s;
    command.conn = s * 4 + $urandom % 4;
    command.itt = 32'(command.id) ^ 32'h5A00_0000;
    command.cmd_sn = cmd_sn;
    command.blocks = 1 + $urandom % 16;
    command.lba = $urandom;
    if (kind == CMD_PING) command.immediate_len = $urandom % 100;
    if (kind == CMD_WRITE) begin
      command.xfer = command.blocks << BlockShift;
      command.immediate_len = p.immediate_data ? $urandom % (command.xfer + 1) : 0;
      if (command.immediate_len > p.first_burst) command.immediate_len = p.first_burst;
      command.unsol_end = p.initial_r2t ? command.immediate_len :
          (p.first_burst < command.xfer ? p.first_burst : command.xfer);
      command.next_r2t = command.unsol_end;
    end
    commands[command.id] = command;
    created++;
    return command.id;
  endfunction

  // Write a session configuration as firmware does, and wait until the session runs under its
  // TSIH (or has stopped) in the sequence mirror
  task automatic configure(int unsigned s);
    int unsigned waited;
    sess_setup.valid <= 1'b1;
    sess_setup.data  <= '{session: sess_t'(s), cfg: cfg_store[s]};
    do @(posedge clk); while (!(sess_setup.valid && sess_setup.ready));
    sess_setup.valid <= 1'b0;
    waited = 0;
    while (!(seq_valid[s] && seq_image[s].valid == cfg_store[s].valid &&
             (!cfg_store[s].valid || seq_image[s].tsih == cfg_store[s].tsih))) begin
      @(posedge clk);
      if (++waited > 2000) fail($sformatf("session %0d not set up after its configuration", s));
    end
  endtask

  // Start a new instance of the session with another quota and initial CmdSN
  task automatic set_quota(int unsigned s, int unsigned quota, logic [31:0] initial_cmd_sn);
    params[s].quota = quota;
    params[s].initial_cmd_sn = initial_cmd_sn;
    params[s].tsih = params[s].tsih + 16'd1000;
    cfg_store[s].quota = 9'(quota);
    cfg_store[s].initial_cmd_sn = initial_cmd_sn;
    cfg_store[s].tsih = params[s].tsih;
    cfg_store[s].valid = 1'b1;
    next_cmd_sn[s] = initial_cmd_sn;
    // A new instance starts its own CmdSN order
    backend_seen[s] = 1'b0;
    fw_seen[s] = 1'b0;
    release_seen[s] = 1'b0;
    nop_seen[s] = 1'b0;
    configure(s);
  endtask

  // A request the model places outside the window must be dropped
  task automatic send_probe(int unsigned s, logic [31:0] cmd_sn, string what);
    command_t command;
    hdr_rsp_t response;
    command = '{kind: CMD_READ, expect_status: ScsiGood, default: 0};
    command.session = s;
    command.conn = s * 4 + $urandom % 4;
    command.blocks = 1;
    command.itt = 32'h7700_0000 + next_id++;
    command.cmd_sn = cmd_sn;
    send_hdr(command_hdr(command), response);
    if (response.verdict != HDR_DISCARD) begin
      fail($sformatf("session %0d: %s (CmdSN %0h) answered %0d", s, what, cmd_sn, response.verdict));
    end
    discard_count++;
  endtask

  task automatic send_list(int unsigned ids[$]);
    foreach (ids[index]) begin
      while (data_queue.size() != 0 && chance(50)) send_data_out();
      send_command(ids[index]);
    end
  endtask

  task automatic wait_finished(string what);
    longint unsigned idle;
    idle = 0;
    while (!(finished == created && live_task.size() == 0 && data_queue.size() == 0)) begin
      if (data_queue.size() != 0) begin
        send_data_out();
        idle = 0;
      end else begin
        @(posedge clk);
        if (++idle > 20000) begin
          fail($sformatf("%s: %0d of %0d finished, %0d live", what, finished, created,
                         live_task.size()));
        end
      end
    end
  endtask

  function automatic void shuffle(ref int unsigned ids[$]);
    for (int index = ids.size() - 1; index > 0; index--) begin
      int unsigned other;
      int unsigned keep;
      other = $urandom % (index + 1);
      keep = ids[index];
      ids[index] = ids[other];
      ids[other] = keep;
    end
  endfunction

  // Fill a 64-slot window that spans the CmdSN wrap from four connections, holding back the
  // ExpCmdSN request until every other slot is taken
  task automatic run_wrap();
    int unsigned s;
    s = 1;
    reset_unit(0);
    set_quota(s, 64, 32'hFFFF_FFFF - 32 - $urandom % 16);
    for (int round = 0; round < 3; round++) begin
      int unsigned ids[$];
      int unsigned head;
      logic [31:0] exp;
      exp = next_cmd_sn[s];
      for (int unsigned k = 0; k < 64; k++) begin
        ids.push_back(new_command(s, chance(70) ? CMD_READ : CMD_WRITE, exp + k));
      end
      next_cmd_sn[s] = exp + 64;
      head = ids.pop_front();
      shuffle(ids);
      send_list(ids);
      send_probe(s, exp + 64, "one past MaxCmdSN with a full window");
      send_probe(s, exp + 1 + $urandom % 63, "a duplicate CmdSN");
      send_probe(s, exp - 1, "a CmdSN below ExpCmdSN");
      repeat (100) @(posedge clk);
      foreach (ids[index]) if (commands[ids[index]].submitted) fail("delivered past a missing CmdSN");
      ids.delete();
      ids.push_back(head);
      send_list(ids);
      wait_finished("wrap round");
      check_windows_full(SessCount'(1) << s);
      $display("[%0d] wrap round %0d: CmdSN %0h to %0h delivered in order", cycle, round, exp,
               exp + 63);
    end
  endtask

  // Mix non-immediate Text, NOP-Out, Task Management and Logout requests with SCSI commands of
  // four sessions, each sent in random order over its four connections
  task automatic run_ordered();
    cmd_kind_e kinds[7] = '{CMD_READ, CMD_WRITE, CMD_TEXT, CMD_PING, CMD_TMF, CMD_LOGOUT, CMD_OTHER};
    int unsigned expected_releases;
    reset_unit(0);
    for (int unsigned s = 0; s < session_count; s++) begin
      set_quota(s, 16, s == 2 ? 32'hFFFF_FFF8 : $urandom);
    end
    expected_releases = 0;
    for (int round = 0; round < 6; round++) begin
      int unsigned ids[$];
      for (int unsigned s = 0; s < session_count; s++) begin
        logic [31:0] exp;
        exp = next_cmd_sn[s];
        for (int unsigned k = 0; k < 16; k++) begin
          ids.push_back(new_command(s, kinds[$urandom%7], exp + k));
        end
        next_cmd_sn[s] = exp + 16;
      end
      expected_releases += ids.size();
      shuffle(ids);
      send_list(ids);
      wait_finished("ordered round");
      check_windows_full(SessCount'(4'hF));
    end
    if (release_count != expected_releases) begin
      fail($sformatf("%0d releases seen, expected %0d", release_count, expected_releases));
    end
    $display("[%0d] ordered: %0d requests released in CmdSN order per session", cycle,
             release_count);
  endtask

  // Idle sessions hold entries behind a missing CmdSN or keep their windows open while one
  // session runs, with the quotas of all 32 sessions summing to 256
  task automatic run_idle();
    int unsigned busy_session;
    int unsigned total;
    int unsigned heads[$];
    session_count = SessCount;
    reset_unit(0);
    busy_session = $urandom % SessCount;
    total = 0;
    for (int unsigned s = 0; s < SessCount; s++) begin
      if (s == busy_session) continue;
      set_quota(s, 4 + $urandom % 5, $urandom);
      total += params[s].quota;
    end
    set_quota(busy_session, TaskCount - total, $urandom);
    $display("[%0d] idle: session %0d runs with quota %0d, the other quotas sum to %0d", cycle,
             busy_session, TaskCount - total, total);

    // Half the idle sessions take all their window but the ExpCmdSN slot, and the others run
    // one command and then only keep their window open
    for (int unsigned s = 0; s < SessCount; s++) begin
      int unsigned ids[$];
      logic [31:0] exp;
      if (s == busy_session) continue;
      exp = next_cmd_sn[s];
      if (s % 2 == 0) begin
        heads.push_back(new_command(s, CMD_READ, exp));
        for (int unsigned k = 1; k < params[s].quota; k++) begin
          ids.push_back(new_command(s, chance(50) ? CMD_READ : CMD_TEXT, exp + k));
        end
        next_cmd_sn[s] = exp + params[s].quota;
        shuffle(ids);
      end else begin
        ids.push_back(new_command(s, CMD_READ, exp));
        next_cmd_sn[s] = exp + 1;
      end
      send_list(ids);
    end

    // The running session keeps its whole window
    for (int round = 0; round < 4; round++) begin
      int unsigned ids[$];
      int unsigned window;
      logic [31:0] exp;
      window = params[busy_session].quota > 64 ? 64 : params[busy_session].quota;
      exp = next_cmd_sn[busy_session];
      for (int unsigned k = 0; k < window; k++) begin
        ids.push_back(new_command(busy_session, chance(60) ? CMD_READ : CMD_WRITE, exp + k));
      end
      next_cmd_sn[busy_session] = exp + window;
      shuffle(ids);
      send_list(ids);
      while (data_queue.size() != 0) send_data_out();
      // Wait until every entry of the round is free again, so the whole window is open
      while (ids.size() != 0) begin
        if (commands[ids[0]].finished && !live_task.exists(commands[ids[0]].task_index)) begin
          void'(ids.pop_front());
        end else if (data_queue.size() != 0) begin
          send_data_out();
        end else begin
          @(posedge clk);
        end
      end
      repeat (200) @(posedge clk);
      $display("[%0d] idle: round %0d of session %0d done", cycle, round, busy_session);
    end

    // Release the idle sessions
    send_list(heads);
    wait_finished("idle release");
    check_windows_full('1);
    $display("[%0d] idle: %0d commands finished", cycle, finished);
  endtask

  initial begin
    sess_setup.valid = 1'b0;
    sess_cfg.req_ready = 1'b0;
    sess_cfg.rsp_valid = 1'b0;
    sess_seq.req_ready = 1'b0;
    task_cmd.req_ready = 1'b0;
    task_tx.req_ready  = 1'b1;
    task_tx.rsp_valid  = 1'b0;
    task_tx.rsp_data   = '0;
    sess_seq.rsp_valid = 1'b0;
    sess_seq.rsp_data  = '0;
    task_cmd.rsp_valid = 1'b0;
    task_cmd.rsp_data  = '0;
  end

  // Commands whose ITT is not the one new_command gives them, by session and ITT
  int unsigned itt_owner[logic [63:0]];

  function automatic int unsigned image_owner(task_cmd_t image);
    logic [63:0] key;
    key = {32'(image.session), image.itt};
    if (itt_owner.exists(key)) return itt_owner[key];
    return image.itt ^ 32'h5A00_0000;
  endfunction

  // Once a WRITE has all its data, its image must match the transfer the initiator saw
  function automatic void check_collected(task_cmd_t image);
    int unsigned id;
    id = image_owner(image);
    if (!commands.exists(id) || commands[id].itt != image.itt || commands[id].kind != CMD_WRITE)
      return;
    if (!(image.state inside {TASK_DRAINING, TASK_SUBMITTED, TASK_SENDING, TASK_STATUS_SENT}))
      return;
    // A WRITE that ends with CHECK CONDITION is not submitted and need not hold all its data
    if (commands[id].expect_status != ScsiGood) return;
    // A waiting WRITE that Time2Retain ends leaves the ring through draining without its data
    if (commands[id].waiting && image.state == TASK_DRAINING && !image.waiting &&
        int'(image.data_placed) < commands[id].xfer)
      return;
    if (int'(image.data_placed) != commands[id].sent || commands[id].sent != commands[id].xfer) begin
      fail($sformatf(
           "command %0d image placed %0d bytes, sent %0d of %0d",
           id,
           image.data_placed,
           commands[id].sent,
           commands[id].xfer
           ));
    end
    if (!directed && int'(image.r2t_offset) != commands[id].next_r2t) begin
      fail($sformatf(
           "command %0d image R2T offset %0d, expected %0d",
           id,
           image.r2t_offset,
           commands[id].next_r2t
           ));
    end
    if (!directed && int'(image.r2t_outstanding) != commands[id].outstanding) begin
      fail($sformatf(
           "command %0d image holds %0d R2Ts outstanding, expected %0d",
           id,
           image.r2t_outstanding,
           commands[id].outstanding
           ));
    end
    collected_count++;
  endfunction

  // The first move of a task past the ring (to the backend, firmware or a reply) is its release.
  // Releases of one session's non-immediate requests must follow CmdSN, whatever their kind.
  function automatic void check_release(task_cmd_t image);
    int unsigned id;
    int unsigned s;
    id = image_owner(image);
    if (!commands.exists(id) || commands[id].itt != image.itt) return;
    if (!(image.state inside {TASK_SUBMITTED, TASK_FIRMWARE, TASK_SENDING})) return;
    if (commands[id].released || commands[id].immediate) return;
    commands[id].released = 1'b1;
    s = commands[id].session;
    if (image.cmd_sn != commands[id].cmd_sn || int'(image.session) != s) begin
      fail($sformatf("command %0d released with CmdSN %0h session %0d", id, image.cmd_sn,
                     image.session));
    end
    if (release_seen[s] && $signed(commands[id].cmd_sn - last_release_sn[s]) <= 0) begin
      fail($sformatf("session %0d released CmdSN %0h after %0h", s, commands[id].cmd_sn,
                     last_release_sn[s]));
    end
    release_seen[s] = 1'b1;
    last_release_sn[s] = commands[id].cmd_sn;
    release_count++;
  endfunction

  always @(posedge clk) begin
    if (sess_cfg.req_valid && sess_cfg.req_ready) begin
      if (sess_cfg.req_write) fail("task wrote the session configuration");
      cfg_reads.push_back('{index: sess_cfg.req_index, due: cycle + 1 + $urandom % 4});
    end
    if (cfg_reads.size() != 0 && cfg_reads[0].due <= cycle) begin
      sess_cfg.rsp_valid <= 1'b1;
      sess_cfg.rsp_data  <= cfg_store[cfg_reads[0].index];
      void'(cfg_reads.pop_front());
    end else begin
      sess_cfg.rsp_valid <= 1'b0;
    end
    sess_cfg.req_ready <= !chance(stall_percent);

    if (sess_seq.req_valid && sess_seq.req_ready) begin
      if (!sess_seq.req_write) fail("session sequence read on the owner port");
      seq_image[sess_seq.req_index] <= sess_seq.req_data;
      seq_valid[sess_seq.req_index] <= 1'b1;
      // Immediate requests may hold up to two entries per connection beyond the quota, because
      // RFC 7143 section 4.2.2.1 has a target take one immediate Task Management request and one
      // other immediate request on every connection at any time
      if (sess_seq.req_data.valid && sess_seq.req_index < session_count &&
          int'(sess_seq.req_data.window_reserved) + int'(sess_seq.req_data.entries_held) >
          int'(params[sess_seq.req_index].quota) + 2 * ConnPerSess) begin
        fail($sformatf(
             "session %0d holds %0d slots and %0d entries above quota %0d and the immediate reserve",
             sess_seq.req_index,
             sess_seq.req_data.window_reserved,
             sess_seq.req_data.entries_held,
             params[sess_seq.req_index].quota
             ));
      end
      if (sess_seq.req_data.valid && sess_seq.req_data.max_cmd_sn + 1 -
          sess_seq.req_data.exp_cmd_sn != 32'(sess_seq.req_data.window_reserved)) begin
        fail("MaxCmdSN and the open window disagree");
      end
    end
    sess_seq.req_ready <= !chance(stall_percent);

    if (task_cmd.req_valid && task_cmd.req_ready) begin
      if (!task_cmd.req_write) fail("task command read on the owner port");
      task_image[task_cmd.req_index] <= task_cmd.req_data;
      if (trace) begin
        $display("[%0d] task %0d image: ITT %0h state %0d placed %0d R2T offset %0d R2TSN %0d window %0d",
                 cycle, task_cmd.req_index, task_cmd.req_data.itt, task_cmd.req_data.state,
                 task_cmd.req_data.data_placed, task_cmd.req_data.r2t_offset,
                 task_cmd.req_data.r2t_sn, task_cmd.req_data.r2t_outstanding);
      end
      check_collected(task_cmd.req_data);
      check_release(task_cmd.req_data);
    end
    task_cmd.req_ready <= !chance(stall_percent);
    task_tx.rsp_valid <= 1'b0;
    if (task_tx.req_valid && task_tx.req_ready) begin
      if (!task_tx_allowed) fail("unexpected task transmit read");
      if (task_tx.req_write) fail("task wrote a task transmit entry");
      task_tx.rsp_valid <= 1'b1;
      task_tx.rsp_data  <= task_tx_entry;
      task_tx_reads++;
    end
  end

  // Mirror order of the answers
  hdr_req_t    watched_header;
  int unsigned mirror_checks = 0;

  // Return the image a reader sees in this cycle, a write accepted in it included
  function automatic task_cmd_t mirrored(task_t index);
    if (task_cmd.req_valid && task_cmd.req_ready && task_cmd.req_index == index)
      return task_cmd.req_data;
    return task_image[index];
  endfunction

  function automatic void check_mirrored(task_t index, string what, logic [31:0] itt,
                                         bit check_state, task_state_e state);
    task_cmd_t image;
    image = mirrored(index);
    if (image.itt != itt || (check_state && image.state != state)) begin
      fail($sformatf("%s for task %0d left before its mirror: image ITT %0h state %0d, expected ITT %0h%s",
                     what, index, image.itt, image.state, itt,
                     check_state ? $sformatf(" state %0d", state) : ""));
    end
    mirror_checks++;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (hdr_req.valid && hdr_req.ready) watched_header <= hdr_req.data;

      // Check that an entry is written before its answer
      if (hdr_rsp.valid && hdr_rsp.ready &&
          watched_header.kind inside {HDR_COMMAND, HDR_NON_SCSI} &&
          watched_header.bhs[5:0] != 6'h03 &&
          hdr_rsp.data.verdict inside {HDR_ACCEPT, HDR_TO_FIRMWARE, HDR_TASK_SET_FULL}) begin
        check_mirrored(hdr_rsp.data.task_index, "header answer", watched_header.itt, 1'b0,
                       TASK_FREE);
        if (mirrored(hdr_rsp.data.task_index).state == TASK_FREE)
          fail($sformatf("header answer names task %0d, whose image is free",
                         hdr_rsp.data.task_index));
      end

      // Check that an R2T is counted in the image before pdutx can read it
      if (tx_work.valid && tx_work.ready && tx_work.data.kind inside {TXW_R2T, TXW_RECOVERY_R2T})
      begin
        logic [15:0] ahead;
        check_mirrored(tx_work.data.task_index, "R2T", tx_work.data.itt, 1'b0, TASK_FREE);
        ahead = mirrored(tx_work.data.task_index).r2t_sn - 16'(tx_work.data.sn);
        if (ahead == 0 || ahead[15])
          fail($sformatf("R2T %0d of task %0d left while its image holds R2TSN %0d",
                         tx_work.data.sn, tx_work.data.task_index,
                         mirrored(tx_work.data.task_index).r2t_sn));
      end

      // Check that a reply leaves only once its task is mirrored as sending
      if (tx_work.valid && tx_work.ready && tx_work.data.kind inside {TXW_DATA_IN, TXW_STATUS})
        check_mirrored(tx_work.data.task_index, "reply", tx_work.data.itt, 1'b1, TASK_SENDING);

      // Check that a firmware request leaves only once its task is mirrored as with firmware
      if (fw_request.valid && fw_request.ready && fw_request.data.kind != EXC_LOGIN &&
          live_task.exists(fw_request.data.task_index))
        check_mirrored(fw_request.data.task_index, "firmware request",
                       commands[live_task[fw_request.data.task_index]].itt, 1'b1, TASK_FIRMWARE);
    end
  end

  // ---------------------------------------------------------------------------
  // DRAM and DMA model
  // ---------------------------------------------------------------------------
  logic [7:0] memory[logic [39:0]];

  function automatic logic [7:0] mem_read(logic [39:0] address);
    return memory.exists(address) ? memory[address] : 8'h00;
  endfunction

  typedef struct {
    dma_req_t req;
    int unsigned beats;
    int unsigned received;
  } write_job_t;
  write_job_t write_jobs[$];
  typedef struct {
    longint unsigned due;
    bit error;
    logic [39:0] addr;
  } write_done_t;
  write_done_t write_dones[$];
  longint unsigned last_done_due = 0;
  logic [31:0] sq_tail_seen = 0;
  bit sq_tail_update = 0;

  initial begin
    dma_wr.req_ready = 1'b0;
    dma_wr.data_ready = 1'b0;
    dma_wr.done_valid = 1'b0;
    dma_wr.done = '0;
    dma_rd.req_ready = 1'b0;
    dma_rd.rsp_valid = 1'b0;
    dma_rd.rsp = '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_jobs.delete();
      write_dones.delete();
      dma_wr.done_valid <= 1'b0;
    end else begin
      if (dma_wr.req_valid && dma_wr.req_ready) begin
        // An entry may be requested only in the cycle after the backend was disabled, when
        // its request was already made
        if (dma_wr.req.addr != SqDoorbell && dma_wr.req.addr >= SqBase &&
            dma_wr.req.addr < SqBase + 40'(64 << SqShift)) begin
          if (!backend_enable && cycle > enable_changed + 2 && !dma_wr_held) begin
            fail("submission entry written while the backend is disabled");
          end
          if (backend_enable && pause_resumed && cycle <= enable_changed + 8) begin
            resumed_count++;
            pause_resumed = 1'b0;
          end
        end
        write_jobs.push_back('{req: dma_wr.req,
                             beats: (int'(dma_wr.req.addr[3:0]) + int'(dma_wr.req.len) + 15) / 16,
                             received: 0});
      end
      if (dma_wr.data_valid && dma_wr.data_ready) begin
        logic [39:0] base;
        if (write_jobs.size() == 0) fail("write data before its request");
        base = {write_jobs[0].req.addr[39:4], 4'h0} + 40'(16 * write_jobs[0].received);
        for (int lane = 0; lane < 16; lane++) begin
          logic [39:0] address;
          address = base + 40'(lane);
          if (dma_wr.data.strb[lane]) begin
            if (address < write_jobs[0].req.addr ||
                address >= write_jobs[0].req.addr + 40'(write_jobs[0].req.len)) begin
              fail("write strobe outside the request");
            end
            memory[address] = dma_wr.data.data[8*lane+:8];
          end
        end
        write_jobs[0].received++;
        if (dma_wr.data.last != (write_jobs[0].received == write_jobs[0].beats)) begin
          fail("write last flag on the wrong beat");
        end
        if (dma_wr.data.last) begin
          longint unsigned due;
          due = cycle + 16 + $urandom % 12;
          if (due <= last_done_due) due = last_done_due + 1;
          last_done_due = due;
          write_dones.push_back('{due: due, error: 1'b0, addr: write_jobs[0].req.addr});
          void'(write_jobs.pop_front());
        end
      end
      if (write_dones.size() != 0 && write_dones[0].due <= cycle) begin
        dma_wr.done_valid <= 1'b1;
        dma_wr.done <= '{tag: '0, error: write_dones[0].error};
        if (write_dones[0].addr == SqDoorbell) begin
          sq_tail_seen = {
            mem_read(SqDoorbell + 3),
            mem_read(SqDoorbell + 2),
            mem_read(SqDoorbell + 1),
            mem_read(SqDoorbell)
          };
          sq_tail_update = 1'b1;
        end
        void'(write_dones.pop_front());
      end else begin
        dma_wr.done_valid <= 1'b0;
      end
    end
    dma_wr.req_ready  <= !chance(stall_percent);
    dma_wr.data_ready <= !chance(stall_percent);
  end

  // A request that was valid when the backend was disabled may still be taken
  always @(posedge clk) begin
    if (!rst_n || !dma_wr.req_valid || dma_wr.req_ready) begin
      dma_wr_held <= 1'b0;
    end else if (backend_enable || cycle <= enable_changed + 2) begin
      dma_wr_held <= 1'b1;
    end
  end

  // Disable the backend for random spans of up to 2,000 cycles
  always @(posedge clk) begin
    if (pause_percent != 0 && rst_n && cycle > enable_changed + 200 &&
        $urandom % 1000 < pause_percent) begin
      backend_enable <= !backend_enable;
      enable_changed <= cycle;
      if (backend_enable) begin
        pause_count++;
      end else begin
        pause_resumed = 1'b1;
      end
    end else if (!backend_enable && cycle > enable_changed + 2000) begin
      backend_enable <= 1'b1;
      enable_changed <= cycle;
      pause_resumed = 1'b1;
    end
  end

  typedef struct {
    dma_req_t req;
    longint unsigned due;
    int unsigned sent;
  } read_job_t;
  read_job_t read_jobs[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      read_jobs.delete();
      dma_rd.rsp_valid <= 1'b0;
    end else begin
      if (dma_rd.req_valid && dma_rd.req_ready) begin
        read_jobs.push_back('{req: dma_rd.req, due: cycle + 32, sent: 0});
      end
      if (dma_rd.rsp_valid && !dma_rd.rsp_ready) begin
        // hold the beat
      end else if (read_jobs.size() != 0 && read_jobs[0].due <= cycle && !chance(
              stall_percent
          )) begin
        logic [39:0] base;
        int unsigned beats;
        beats = (int'(read_jobs[0].req.addr[3:0]) + int'(read_jobs[0].req.len) + 15) / 16;
        base  = {read_jobs[0].req.addr[39:4], 4'h0} + 40'(16 * read_jobs[0].sent);
        dma_rd.rsp_valid <= 1'b1;
        for (int lane = 0; lane < 16; lane++) begin
          dma_rd.rsp.data[8*lane+:8] <= mem_read(base + 40'(lane));
        end
        dma_rd.rsp.error <= 1'b0;
        dma_rd.rsp.tag   <= read_jobs[0].req.tag;
        dma_rd.rsp.last  <= read_jobs[0].sent + 1 == beats;
        read_jobs[0].sent++;
        if (read_jobs[0].sent == beats) void'(read_jobs.pop_front());
      end else begin
        dma_rd.rsp_valid <= 1'b0;
      end
    end
    dma_rd.req_ready <= !chance(stall_percent);
  end

  // ---------------------------------------------------------------------------
  // Backend model: reads submission entries after the doorbell, completes later
  // ---------------------------------------------------------------------------
  int unsigned sq_head_model = 0;
  int unsigned cq_tail_model = 0;
  typedef struct {
    longint unsigned due;
    backend_tag_t tag;
    int unsigned id;
  } backend_job_t;
  backend_job_t backend_jobs[$];

  initial begin
    cq_doorbell.valid = 1'b0;
    cq_doorbell.data  = '0;
  end

  // Ring the doorbell for entries a scenario wrote itself
  bit ring_request = 1'b0;
  // Hold the completions back while set
  bit backend_hold = 1'b0;

  task automatic write_cqe(backend_cqe_t entry);
    logic [39:0] address;
    address = CqBase + 40'(cq_tail_model * 16);
    for (int index = 0; index < 16; index++) begin
      memory[address+40'(index)] = entry[8*index+:8];
    end
    cq_tail_model = (cq_tail_model + 1) % (1 << CqShift);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      backend_jobs.delete();
      cq_doorbell.valid <= 1'b0;
    end else begin
      if (cq_doorbell.valid && cq_doorbell.ready) cq_doorbell.valid <= 1'b0;
      if (sq_tail_update) begin
        sq_tail_update = 1'b0;
        while (sq_head_model != sq_tail_seen) begin
          backend_sqe_t entry;
          int unsigned  id;
          for (int index = 0; index < 64; index++) begin
            entry[8*index+:8] = mem_read(SqBase + 40'(sq_head_model * 64 + index));
          end
          sq_head_model = (sq_head_model + 1) % (1 << SqShift);
          if (entry.tag.epoch != epoch) fail("submission entry with a stale epoch");
          if (!live_task.exists(entry.tag.task_index)) fail("submission for a free task");
          id = live_task[entry.tag.task_index];
          if (commands[id].submitted) fail("command submitted twice");
          commands[id].submitted = 1'b1;
          if (entry.opcode != (commands[id].kind == CMD_READ ? BE_OP_READ : BE_OP_WRITE)) begin
            fail("wrong backend opcode");
          end
          if (entry.lba != 64'(commands[id].lba) || entry.blocks != 16'(commands[id].blocks) ||
              entry.byte_count != 32'(commands[id].blocks << BlockShift) ||
              entry.buffer_addr != TaskBase + (40'(entry.tag.task_index) << TaskShift) ||
              entry.namespace_id != 16'd7) begin
            fail("submission entry fields differ from the command");
          end
          if (commands[id].kind == CMD_WRITE && commands[id].sent != commands[id].xfer) begin
            fail($sformatf(
                 "WRITE submitted with %0d of %0d bytes", commands[id].sent, commands[id].xfer));
          end
          if (!commands[id].immediate) begin
            if (backend_seen[commands[id].session] && $signed(
                    commands[id].cmd_sn - last_backend_sn[commands[id].session]
                ) <= 0) begin
              fail($sformatf(
                   "session %0d CmdSN %0d reached the backend after %0d",
                   commands[id].session,
                   commands[id].cmd_sn,
                   last_backend_sn[commands[id].session]
                   ));
            end
            backend_seen[commands[id].session] = 1'b1;
            last_backend_sn[commands[id].session] = commands[id].cmd_sn;
          end
          backend_jobs.push_back('{due: cycle + 20 + $urandom % 200, tag: entry.tag, id: id});
        end
      end
      if (backend_jobs.size() != 0 && backend_jobs[0].due <= cycle && !cq_doorbell.valid &&
          !backend_hold) begin
        backend_cqe_t cqe;
        if (chance(10)) begin
          // A stale completion from an earlier epoch must be dropped
          cqe = '0;
          cqe.tag = backend_jobs[0].tag;
          cqe.tag.epoch = epoch + 16'd7;
          cqe.status = ScsiCheckCondition;
          write_cqe(cqe);
          stale_cqe_count++;
        end
        cqe = '0;
        cqe.tag = backend_jobs[0].tag;
        cqe.status = ScsiGood;
        cqe.sq_head = 16'(sq_head_model);
        write_cqe(cqe);
        commands[backend_jobs[0].id].backend_done = 1'b1;
        void'(backend_jobs.pop_front());
        cq_doorbell.valid <= 1'b1;
        cq_doorbell.data  <= 16'(cq_tail_model);
      end else if (ring_request && !cq_doorbell.valid) begin
        ring_request = 1'b0;
        cq_doorbell.valid <= 1'b1;
        cq_doorbell.data  <= 16'(cq_tail_model);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // pdutx and firmware models
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned due;
    tx_done_t done;
  } done_job_t;
  done_job_t done_jobs[$];
  // Reports of ping echoes kept back while the scenario drops their connection
  done_job_t held_reports[$];
  typedef struct {
    longint unsigned due;
    fw_completion_t  done;
  } fw_job_t;
  fw_job_t fw_jobs[$];
  // Firmware pops no request, or sends no completion, while these are set
  bit fw_hold = 1'b0;
  bit fw_done_hold = 1'b0;

  initial begin
    tx_work.ready = 1'b0;
    tx_prefetch.ready = 1'b0;
    fw_request.ready = 1'b0;
    tx_done.valid = 1'b0;
    tx_done.data = '0;
    fw_completion.valid = 1'b0;
    fw_completion.data = '0;
    recover.valid = 1'b0;
    recover.data = '0;
  end

  function automatic int unsigned id_of(task_t index, string what);
    if (!live_task.exists(index)) fail($sformatf("%s names free task %0d", what, index));
    return live_task[index];
  endfunction

  task automatic finish_command(int unsigned id);
    if (commands[id].finished) fail("command finished twice");
    commands[id].finished = 1'b1;
    finished++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      done_jobs.delete();
      fw_jobs.delete();
      tx_done.valid <= 1'b0;
      fw_completion.valid <= 1'b0;
    end else begin
      if (tx_work.valid && tx_work.ready) begin
        tx_work_t work;
        int unsigned id;
        work = tx_work.data;
        case (work.kind)
          TXW_NOP_WINDOW: nop_window_count++;
          TXW_NOP_EXPSTATSN: begin
            nop_expstatsn_count++;
            pings.push_back('{conn: int'(work.conn), cycle: cycle});
          end
          TXW_R2T, TXW_RECOVERY_R2T: if (directed) begin
            void'(id_of(work.task_index, "R2T"));
            r2t_log.push_back(work);
          end else begin
            int unsigned expect_length;
            session_param_t p;
            id = id_of(work.task_index, "R2T");
            if (work.kind != TXW_R2T) fail("recovery R2T in a run without losses");
            p = params[commands[id].session];
            if (commands[id].waiting) fail("R2T for a task that waits for reassignment");
            if (work.conn != conn_t'(commands[id].conn)) fail("R2T on another connection");
            expect_length = commands[id].xfer - commands[id].next_r2t;
            if (expect_length > p.max_burst) expect_length = p.max_burst;
            if (commands[id].kind != CMD_WRITE) fail("R2T for a command without data out");
            if (int'(work.offset) != commands[id].next_r2t) begin
              fail($sformatf("R2T offset %0d, expected %0d", work.offset, commands[id].next_r2t));
            end
            if (int'(work.length) != expect_length || expect_length == 0) begin
              fail($sformatf("R2T length %0d, expected %0d", work.length, expect_length));
            end
            if (commands[id].outstanding >= p.max_outstanding) fail("MaxOutstandingR2T exceeded");
            if (work.itt != commands[id].itt) fail("R2T with the wrong ITT");
            commands[id].outstanding++;
            commands[id].next_r2t += expect_length;
            r2t_count++;
            for (
                int offset = int'(work.offset);
                offset < int'(work.offset) + expect_length;
                offset += 1024
            ) begin
              int unsigned length;
              length = int'(work.offset) + expect_length - offset;
              if (length > 1024) length = 1024;
              data_queue.push_back(
                  '{id: id, offset: offset, length: length, solicited: 1'b1,
                  last_of_burst: offset + length == int'(work.offset) + expect_length});
            end
          end
          TXW_DATA_IN, TXW_STATUS: begin
            int unsigned expect_length;
            id = id_of(work.task_index, "completion");
            if (commands[id].waiting) fail("completion sent for a task that waits for reassignment");
            if (work.conn != conn_t'(commands[id].conn)) fail("completion on another connection");
            if (work.status != commands[id].expect_status) begin
              fail($sformatf("status %0h, expected %0h", work.status, commands[id].expect_status));
            end
            if (commands[id].kind == CMD_READ || commands[id].kind == CMD_WRITE) begin
              if (commands[id].expect_status == ScsiGood && !commands[id].backend_done) begin
                fail("completion before the backend finished");
              end
            end
            if (commands[id].kind == CMD_READ && work.kind != TXW_DATA_IN)
              fail("READ without Data-In");
            if (commands[id].kind == CMD_READ) begin
              expect_length = commands[id].blocks << BlockShift;
              if (commands[id].resend) begin
                // Data-In again from the restart point of a reassignment
                if (work.sn != commands[id].resend_sn ||
                    int'(work.offset) != commands[id].resend_offset) begin
                  fail($sformatf("resent Data-In from DataSN %0d offset %0d, expected %0d and %0d",
                                 work.sn, work.offset, commands[id].resend_sn,
                                 commands[id].resend_offset));
                end
                expect_length -= commands[id].resend_offset;
              end
              // A restart inside the data walks from the rebase point, any other start does not
              if (work.reason[DataInRestartBit] != (commands[id].resend &&
                                                   commands[id].resend_sn != 0 &&
                                                   expect_length != 0)) begin
                fail($sformatf("Data-In restart mark %0d from DataSN %0d",
                               work.reason[DataInRestartBit], work.sn));
              end
              if (int'(work.length) != expect_length) fail("Data-In length differs");
              if (work.data_addr != TaskBase + (40'(work.task_index) << TaskShift)) begin
                fail("Data-In address differs");
              end
            end
            if (commands[id].resend) begin
              commands[id].resend = 1'b0;
              resend_count++;
            end else begin
              finish_command(id);
            end
            if (directed) status_log.push_back(work);
            commands[id].stat_sn = stat_counter;
            done_jobs.push_back(
                '{due: cycle + 5 + $urandom % 30,
                done: '{kind: TXDONE_CREDIT, task_index: work.task_index, stat_sn: stat_counter}});
            if (!hold_acked) begin
              done_jobs.push_back(
                  '{due: cycle + 40 + $urandom % 100,
                  done: '{kind: TXDONE_ACKED, task_index: work.task_index, stat_sn: stat_counter}});
            end
            stat_counter++;
          end
          TXW_NOP_REPLY: begin
            id = id_of(work.task_index, "NOP reply");
            if (commands[id].kind != CMD_PING || work.itt != commands[id].itt ||
                work.data_addr != TaskBase + (40'(work.task_index) << TaskShift) ||
                int'(work.length) != commands[id].immediate_len)
              fail("bad NOP reply");
            if (commands[id].immediate) buffer_echo_count++;
            if (!commands[id].immediate) begin
              int unsigned s;
              s = commands[id].session;
              if (nop_seen[s] && $signed(commands[id].cmd_sn - last_nop_sn[s]) <= 0) begin
                fail("NOP-In replies out of CmdSN order");
              end
              nop_seen[s] = 1'b1;
              last_nop_sn[s] = commands[id].cmd_sn;
            end
            finish_command(id);
            // A ping reply carries a StatSN, so pdutx reports it like a status
            commands[id].stat_sn = stat_counter;
            done_jobs.push_back(
                '{due: cycle + 5 + $urandom % 30,
                done: '{kind: TXDONE_CREDIT, task_index: work.task_index, stat_sn: stat_counter}});
            done_jobs.push_back(
                '{due: cycle + 40 + $urandom % 100,
                done: '{kind: TXDONE_ACKED, task_index: work.task_index, stat_sn: stat_counter}});
            stat_counter++;
          end
          TXW_PING_ECHO: begin
            if (ping_echo_due.size() == 0) fail("ping echo without a ping");
            id = ping_echo_due.pop_front();
            if (work.conn != conn_t'(commands[id].conn) || work.itt != commands[id].itt ||
                int'(work.length) != commands[id].immediate_len ||
                (work.length != '0 && work.data_addr != ping_area_addr(commands[id].conn))) begin
              fail($sformatf("ping echo on connection %0d ITT %h length %0d at %h", work.conn,
                             work.itt, work.length, work.data_addr));
            end
            if (work.length != '0 && conn_t'(work.task_index) != work.conn) begin
              fail($sformatf("ping echo on connection %0d with task index %0d", work.conn,
                             work.task_index));
            end
            finish_command(id);
            commands[id].stat_sn = stat_counter;
            // Only the echo of a ping with data reports its StatSN, with the echo's task index
            if (work.length != '0) begin
              done_job_t report;
              report = '{due: cycle + 5 + $urandom % 30,
                         done: '{kind: TXDONE_PING, task_index: work.task_index, stat_sn: stat_counter}};
              ping_report_id[stat_counter] = id;
              if (hold_ping_reports) held_reports.push_back(report);
              else done_jobs.push_back(report);
            end
            stat_counter++;
          end
          TXW_DATA_RESEND: begin
            // The READ has left the live table once its status was acknowledged by TCP
            id = replay_id;
            if (!replay_expected || work.task_index != task_t'(commands[id].task_index)) begin
              fail("Data-In replay without a SNACK for it");
            end
            if (work.conn != conn_t'(commands[id].conn) || work.sn != replay_sn ||
                int'(work.residual) != replay_run || work.reason[ReplayRdataBit] ||
                work.reason[ReplayOffsetGivenBit] || work.itt != commands[id].itt) begin
              fail($sformatf("Data-In replay from DataSN %0d run %0d on connection %0d",
                             work.sn, work.residual, work.conn));
            end
            replay_expected = 1'b0;
            replay_count++;
          end
          default: fail($sformatf("unexpected transmit work kind %0d", work.kind));
        endcase
      end
      tx_work.ready <= !work_hold && !chance(stall_percent);

      if (tx_prefetch.valid && tx_prefetch.ready) begin
        int unsigned id;
        id = id_of(tx_prefetch.data.task_index, "prefetch");
        if (commands[id].kind != CMD_READ) fail("prefetch for a command other than READ");
      end
      tx_prefetch.ready <= !chance(stall_percent);

      if (fw_request.valid && fw_request.ready && fw_request.data.kind == EXC_LOGIN) begin
        login_requests.push_back(fw_request.data);
      end else if (fw_request.valid && fw_request.ready) begin
        int unsigned id;
        id = id_of(fw_request.data.task_index, "firmware request");
        if (commands[id].kind == CMD_TEXT && fw_request.data.kind != EXC_TEXT)
          fail("bad text request");
        if (commands[id].kind == CMD_TMF && fw_request.data.kind != EXC_TMF)
          fail("bad task management request");
        if (commands[id].kind == CMD_LOGOUT && fw_request.data.kind != EXC_LOGOUT)
          fail("bad logout request");
        if (commands[id].kind == CMD_OTHER && fw_request.data.kind != EXC_SCSI_CMD) begin
          fail("bad firmware command kind");
        end
        if (!commands[id].immediate) begin
          int unsigned s;
          s = commands[id].session;
          if (fw_seen[s] && $signed(commands[id].cmd_sn - last_fw_sn[s]) <= 0) begin
            fail("firmware requests out of CmdSN order");
          end
          fw_seen[s] = 1'b1;
          last_fw_sn[s] = commands[id].cmd_sn;
        end
        fw_jobs.push_back('{due: cycle + 10 + $urandom % 50,
                          done: '{
                              task_index: fw_request.data.task_index,
                              status: ScsiGood,
                              sense_len: '0,
                              residual: '0
                          }
                          });
      end
      fw_request.ready <= !fw_hold && !chance(stall_percent);

      // Send completions and releases in their due order
      if (tx_done.valid && tx_done.ready) tx_done.valid <= 1'b0;
      if ((!tx_done.valid || tx_done.ready) && done_jobs.size() != 0 && done_jobs[0].due <= cycle) begin
        if (done_jobs[0].done.kind == TXDONE_PING) begin
          int unsigned conn;
          conn = conn_t'(done_jobs[0].done.task_index);
          if (ping_busy[conn] && ping_owner[conn] == int'(ping_report_id[done_jobs[0].done.stat_sn])) begin
            ping_echoed[conn] = 1'b1;
            ping_echo_sn[conn] = done_jobs[0].done.stat_sn;
            ping_echo_cycle[conn] = cycle;
          end else begin
            stale_report_count++;
          end
        end else if (done_jobs[0].done.kind == TXDONE_ACKED) begin
          live_task.delete(done_jobs[0].done.task_index);
        end else if (done_jobs[0].done.kind == TXDONE_CREDIT &&
                     live_task.exists(done_jobs[0].done.task_index)) begin
          commands[live_task[done_jobs[0].done.task_index]].credited = 1'b1;
        end
        tx_done.valid <= 1'b1;
        tx_done.data  <= done_jobs[0].done;
        void'(done_jobs.pop_front());
      end

      if (fw_completion.valid && fw_completion.ready) fw_completion.valid <= 1'b0;
      if ((!fw_completion.valid || fw_completion.ready) && fw_jobs.size() != 0 &&
          fw_jobs[0].due <= cycle && !fw_done_hold) begin
        int unsigned id;
        id = id_of(fw_jobs[0].done.task_index, "firmware completion");
        if (commands[id].kind inside {CMD_TEXT, CMD_TMF, CMD_LOGOUT}) begin
          finish_command(id);
          live_task.delete(fw_jobs[0].done.task_index);
        end
        fw_completion.valid <= 1'b1;
        fw_completion.data  <= fw_jobs[0].done;
        void'(fw_jobs.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Initiator and pdurx model
  // ---------------------------------------------------------------------------
  initial begin
    hdr_req.valid = 1'b0;
    hdr_req.data  = '0;
    hdr_rsp.ready = 1'b0;
    pdu_end.valid = 1'b0;
    pdu_end.data  = '0;
  end

  // Login Requests: the login slot of their connection, and no entry or session change
  fw_request_t login_requests        [        $];
  bit          login_window = 1'b0;
  int unsigned login_side_writes = 0;

  always @(posedge clk) begin
    if (login_window && task_cmd.req_valid && task_cmd.req_ready) login_side_writes++;
    if (login_window && sess_seq.req_valid && sess_seq.req_ready) login_side_writes++;
  end

  function automatic hdr_req_t login_hdr(int unsigned conn, int unsigned session,
                                         int unsigned length);
    hdr_req_t request;
    request = '0;
    request.kind = HDR_NON_SCSI;
    request.conn = conn_t'(conn);
    request.session = sess_t'(session);
    request.immediate = 1'b1;
    request.cmd_sn = $urandom;
    request.itt = $urandom;
    request.ttt = ReservedTag;
    request.bhs[7:0] = 8'h43;
    request.bhs[15:8] = 8'h81;
    request.bhs[8*5+:8] = 8'(length >> 16);
    request.bhs[8*6+:8] = 8'(length >> 8);
    request.bhs[8*7+:8] = 8'(length);
    request.bhs[8*24+:32] = {<<8{request.cmd_sn}};
    return request;
  endfunction

  // Send one Login Request with its end, and check the answer against the login slot
  task automatic send_login(int unsigned conn, int unsigned session, int unsigned length,
                            bit commit);
    hdr_rsp_t    response;
    pdu_end_t    message;
    logic [39:0] slot_addr;
    int unsigned waited;
    slot_addr = ControlBase + (40'(conn) << 15);
    send_hdr(login_hdr(conn, session, length), response);
    if (response.verdict != HDR_ACCEPT) fail($sformatf("login answered %0d", response.verdict));
    if (response.data_addr != slot_addr + 64 || response.data_limit != offset_t'(8192)) begin
      fail($sformatf(
           "login placed at %h limit %0d, expected data at %h limit 8192",
           response.data_addr,
           response.data_limit,
           slot_addr + 64
           ));
    end
    message = '0;
    message.kind = HDR_NON_SCSI;
    message.conn = conn_t'(conn);
    message.task_index = response.task_index;
    message.commit = commit;
    message.final_flag = 1'b1;
    message.length = offset_t'(length);
    message.data_sn = 32'(OP_LOGIN_REQ);
    send_end(message);
    waited = 0;
    while (commit && login_requests.size() == 0) begin
      @(posedge clk);
      if (++waited > 2000) fail("no EXC_LOGIN request after a committed login");
    end
    if (!commit) begin
      repeat (300) @(posedge clk);
      if (login_requests.size() != 0) fail("firmware request for a login that failed its digest");
      return;
    end
    if (login_requests[0].conn != conn_t'(conn) || login_requests[0].session != sess_t'(session) ||
        login_requests[0].record_addr != slot_addr || login_requests[0].data_addr != slot_addr + 64 ||
        login_requests[0].data_len != length) begin
      fail($sformatf(
           "EXC_LOGIN request %p, expected conn %0d session %0d slot %h length %0d",
           login_requests[0],
           conn,
           session,
           slot_addr,
           length
           ));
    end
    void'(login_requests.pop_front());
  endtask

  task automatic login_cases();
    login_window = 1'b1;
    while (busy) @(posedge clk);
    if (cfg_store[10].valid) fail("session 10 should not be configured");
    send_login(40, 10, 300, 1'b1);
    send_login(40, 10, 120, 1'b0);
    send_login(40, 10, 512, 1'b1);
    send_login(41, 10, 0, 1'b1);
    send_login(42, 0, 64, 1'b1);
    repeat (50) @(posedge clk);
    login_window = 1'b0;
    if (login_side_writes != 0) begin
      fail($sformatf("%0d task or session writes during logins", login_side_writes));
    end
    $display("[%0d] logins: 4 sent to firmware, 1 dropped after a digest error", cycle);
  endtask

  task automatic send_hdr(hdr_req_t request, output hdr_rsp_t response);
    push_hdr(request);
    take_rsp(response);
    if (response.conn != request.conn) fail("header response for another connection");
  endtask

  // Tell whether an answer hands out an entry, as pdurx does for task_valid
  function automatic logic names_entry(hdr_rsp_t response);
    return response.verdict inside {HDR_ACCEPT, HDR_TO_FIRMWARE, HDR_TASK_SET_FULL};
  endfunction

  task automatic send_end(pdu_end_t message);
    pdu_end.valid <= 1'b1;
    pdu_end.data  <= message;
    do @(posedge clk); while (!(pdu_end.valid && pdu_end.ready));
    pdu_end.valid <= 1'b0;
  endtask

  function automatic logic [BhsWidth-1:0] build_bhs(command_t command);
    logic [BhsWidth-1:0] bhs;
    logic [7:0] opcode;
    logic [7:0] flags;
    int unsigned edtl;
    bhs   = '0;
    flags = 8'h80;
    edtl  = 0;
    case (command.kind)
      CMD_READ: begin
        opcode = 8'h01;
        flags = 8'hC0;
        edtl = command.blocks << BlockShift;
        bhs[8*32+:8] = ScsiRead10;
      end
      CMD_WRITE: begin
        opcode = 8'h01;
        flags = 8'hA0;
        edtl = command.blocks << BlockShift;
        bhs[8*32+:8] = ScsiWrite10;
      end
      CMD_OTHER: opcode = 8'h01;
      CMD_TEXT:  opcode = 8'h04;
      CMD_TMF: begin
        opcode = 8'h02;
        flags  = 8'h81;
      end
      CMD_LOGOUT: opcode = 8'h06;
      default:   opcode = 8'h00;
    endcase
    if (command.immediate) opcode = opcode | 8'h40;
    bhs[7:0] = opcode;
    bhs[15:8] = flags;
    bhs[8*5+:8] = 8'(command.immediate_len >> 16);
    bhs[8*6+:8] = 8'(command.immediate_len >> 8);
    bhs[8*7+:8] = 8'(command.immediate_len);
    for (int index = 0; index < 4; index++) begin
      bhs[8*(16+index)+:8] = command.itt[8*(3-index)+:8];
      bhs[8*(20+index)+:8] = 8'(edtl >> (8 * (3 - index)));
      bhs[8*(24+index)+:8] = command.cmd_sn[8*(3-index)+:8];
      bhs[8*(34+index)+:8] = command.lba[8*(3-index)+:8];
    end
    if (command.kind == CMD_PING) begin
      for (int index = 0; index < 4; index++) begin
        bhs[8*(28+index)+:8] = command.exp_stat_sn[8*(3-index)+:8];
      end
    end
    bhs[8*39+:8] = 8'(command.blocks >> 8);
    bhs[8*40+:8] = 8'(command.blocks);
    return bhs;
  endfunction

  function automatic hdr_req_t command_hdr(command_t command);
    hdr_req_t request;
    request = '0;
    request.kind = (command.kind == CMD_READ || command.kind == CMD_WRITE ||
                    command.kind == CMD_OTHER) ? HDR_COMMAND : HDR_NON_SCSI;
    request.conn = conn_t'(command.conn);
    request.session = sess_t'(command.session);
    request.immediate = command.immediate;
    request.cmd_sn = command.cmd_sn;
    request.itt = command.itt;
    request.ttt = ReservedTag;
    request.bhs = build_bhs(command);
    return request;
  endfunction

  function automatic logic [31:0] window_max(int unsigned s);
    if (seq_valid[s] && seq_image[s].valid) return seq_image[s].max_cmd_sn;
    return params[s].initial_cmd_sn + params[s].quota - 1;
  endfunction

  function automatic int unsigned pool_count(int unsigned s);
    int unsigned count;
    count = 0;
    foreach (pool[index]) if (commands[pool[index]].session == s) count++;
    return count;
  endfunction

  // Create commands while the window the initiator has seen allows
  task automatic create_commands(int unsigned limit);
    for (int unsigned s = 0; s < session_count; s++) begin
      while (created < limit && pool_count(
          s
      ) < 6 && $signed(
          next_cmd_sn[s] - window_max(s)
      ) <= 0) begin
        command_t command;
        int unsigned pick;
        session_param_t p;
        p = params[s];
        command = '{kind: CMD_READ, expect_status: ScsiGood, default: 0};
        command.id = next_id++;
        command.session = s;
        command.conn = s * 4 + $urandom % 4;
        command.itt = 32'(command.id) ^ 32'h5A00_0000;
        command.expect_status = ScsiGood;
        pick = $urandom % 100;
        command.kind = pick < 40 ? CMD_READ : pick < 80 ? CMD_WRITE : pick < 88 ? CMD_TEXT :
            pick < 94 ? CMD_PING : CMD_OTHER;
        command.blocks = 1 + $urandom % 24;
        command.lba = $urandom;
        if (command.kind == CMD_PING) begin
          command.immediate = 1'b1;
          command.cmd_sn = next_cmd_sn[s];
          command.immediate_len = $urandom % 200;
        end else begin
          command.cmd_sn = next_cmd_sn[s];
          next_cmd_sn[s]++;
        end
        if (command.kind == CMD_WRITE) begin
          command.xfer = command.blocks << BlockShift;
          command.immediate_len = p.immediate_data ? $urandom % (command.xfer + 1) : 0;
          if (command.immediate_len > p.first_burst) command.immediate_len = p.first_burst;
          command.unsol_end = p.initial_r2t ? command.immediate_len :
              (p.first_burst < command.xfer ? p.first_burst : command.xfer);
          command.next_r2t = command.unsol_end;
          command.sent = 0;
        end
        commands[command.id] = command;
        pool.push_back(command.id);
        created++;
      end
    end
  endtask

  task automatic send_command(int unsigned id);
    hdr_rsp_t response;
    hdr_verdict_e expected;
    data_out_t unsolicited[$];
    data_out_t early_item;
    hdr_rsp_t early_response;
    bit early;
    if (commands[id].kind == CMD_PING && commands[id].immediate &&
        commands[id].immediate_len <= PingAreaBytes) begin
      send_area_ping(id);
      return;
    end
    send_hdr(command_hdr(commands[id]), response);
    expected = commands[id].kind == CMD_OTHER ? HDR_TO_FIRMWARE : HDR_ACCEPT;
    if (commands[id].kind == CMD_PING && response.verdict == HDR_TOO_MANY_IMMEDIATE) begin
      // an immediate request that finds no entry to borrow is rejected
      commands[id].finished = 1'b1;
      finished++;
      discard_count++;
      return;
    end
    if (response.verdict != expected) begin
      fail($sformatf(
           "command %0d CmdSN %0d session %0d: verdict %0d, expected %0d",
           id,
           commands[id].cmd_sn,
           commands[id].session,
           response.verdict,
           expected
           ));
    end
    if (live_task.exists(response.task_index)) begin
      fail($sformatf("task %0d allocated twice", response.task_index));
    end
    live_task[response.task_index] = id;
    commands[id].task_index = response.task_index;
    if (commands[id].kind == CMD_READ || commands[id].kind == CMD_WRITE) begin
      if (response.data_addr != TaskBase + (40'(response.task_index) << TaskShift)) begin
        fail("command buffer address differs");
      end
    end

    // Report the end of the PDU, sometimes as a data digest error
    if (chance(digest_percent) && !commands[id].immediate) begin
      live_task.delete(response.task_index);
      // The retry follows the Reject round trip, long after the release
      commands[id].retry_after = cycle + 300;
      send_end('{kind: command_hdr(commands[id]).kind, conn: conn_t'(commands[id].conn),
               task_index: response.task_index, task_valid: names_entry(response), commit: 1'b0,
               final_flag: 1'b1, exp_stat_sn: '0, offset: '0, length: '0, data_sn: '0, ping: 1'b0, itt: '0});
      pool.push_back(id);
      return;
    end
    unsolicited.delete();
    if (commands[id].kind == CMD_WRITE) begin
      for (
          int offset = commands[id].immediate_len;
          offset < int'(commands[id].unsol_end);
          offset += 1024
      ) begin
        int unsigned length;
        length = commands[id].unsol_end - offset;
        if (length > 1024) length = 1024;
        unsolicited.push_back('{id: id, offset: offset, length: length, solicited: 1'b0,
                              last_of_burst: 1'b0});
      end
    end

    // Sometimes let the first unsolicited Data-Out header overtake the end of its command, as
    // it does when the immediate data writes are still in flight
    early = !directed && unsolicited.size() != 0 && chance(50);
    if (early) begin
      early_item = unsolicited.pop_front();
      send_data_out_header(early_item, early_response);
      early_count++;
    end
    send_end('{kind: command_hdr(commands[id]).kind, conn: conn_t'(commands[id].conn),
             task_index: response.task_index, task_valid: names_entry(response), commit: 1'b1,
             final_flag: 1'b1, exp_stat_sn: '0, offset: '0, length: offset_t'(commands[id].immediate_len), data_sn: '0, ping: 1'b0, itt: '0});
    if (commands[id].kind == CMD_WRITE) commands[id].sent = commands[id].immediate_len;
    if (early) send_data_out_end(early_item, early_response);
    foreach (unsolicited[i]) data_queue.push_back(unsolicited[i]);
  endtask

  function automatic logic [39:0] ping_area_addr(int unsigned conn);
    return ControlBase + (40'(conn) << 15) + 40'(PingAreaBytes);
  endfunction

  // An immediate ping of up to 16 KiB takes no entry. One with data takes the ping area of its
  // connection, which stays busy until ExpStatSN passes the StatSN of its echo.
  task automatic send_area_ping(int unsigned id);
    hdr_rsp_t response;
    int unsigned conn;
    logic [31:0] distance;
    bit area_free;
    bit unsure;
    conn = commands[id].conn;
    if (!commands[id].exp_given) commands[id].exp_stat_sn = stat_counter;
    distance = commands[id].exp_stat_sn - ping_echo_sn[conn];
    area_free = !ping_busy[conn] ||
        (ping_echoed[conn] && !distance[31] && distance != '0);
    send_hdr(command_hdr(commands[id]), response);
    // The report may also have reached the engine while the header was on its way. An echo's
    // StatSN reported shortly before the answer, or the end of a ping whose data failed its
    // digest, may reach the engine after this header, so either verdict is taken then.
    distance = commands[id].exp_stat_sn - ping_echo_sn[conn];
    area_free = area_free || (ping_echoed[conn] && !distance[31] && distance != '0);
    unsure = area_free && ((ping_busy[conn] && ping_echoed[conn] &&
                            cycle - ping_echo_cycle[conn] < 200) ||
                           cycle - ping_freed_cycle[conn] < 200);
    if (response.verdict == HDR_TOO_MANY_IMMEDIATE && commands[id].immediate_len != 0 &&
        (!area_free || unsure)) begin
      commands[id].finished = 1'b1;
      finished++;
      discard_count++;
      ping_refused_count++;
      return;
    end
    if (response.verdict != HDR_PING) begin
      fail($sformatf({"ping %0d of %0d bytes on connection %0d: verdict %0d, area busy %0d",
                      " echoed %0d StatSN %0d, ExpStatSN %0d"}, id, commands[id].immediate_len,
                     conn, response.verdict, ping_busy[conn], ping_echoed[conn],
                     ping_echo_sn[conn], commands[id].exp_stat_sn));
    end
    if (commands[id].immediate_len != 0 &&
        (response.data_addr != ping_area_addr(conn) ||
         int'(response.data_limit) != PingAreaBytes)) begin
      fail($sformatf("ping area %h limit %0d on connection %0d", response.data_addr,
                     response.data_limit, conn));
    end
    ping_area_count++;
    if (commands[id].immediate_len != 0) begin
      ping_busy[conn] = 1'b1;
      ping_echoed[conn] = 1'b0;
      ping_owner[conn] = int'(id);
    end

    // A data digest error frees the area and sends no echo
    if (commands[id].immediate_len != 0 && chance(digest_percent)) begin
      send_end('{kind: HDR_NON_SCSI, conn: conn_t'(conn), task_index: response.task_index,
               task_valid: 1'b0, commit: 1'b0, final_flag: 1'b1,
               exp_stat_sn: commands[id].exp_stat_sn, offset: '0,
               length: offset_t'(commands[id].immediate_len), data_sn: 32'(OP_NOP_OUT), ping: 1'b1, itt: commands[id].itt});
      ping_busy[conn] = 1'b0;
      ping_owner[conn] = -1;
      ping_freed_cycle[conn] = cycle;
      commands[id].finished = 1'b1;
      finished++;
      return;
    end
    ping_echo_due.push_back(id);
    send_end('{kind: HDR_NON_SCSI, conn: conn_t'(conn), task_index: response.task_index,
             task_valid: 1'b0, commit: 1'b1, final_flag: 1'b1,
             exp_stat_sn: commands[id].exp_stat_sn, offset: '0,
             length: offset_t'(commands[id].immediate_len), data_sn: 32'(OP_NOP_OUT), ping: 1'b1, itt: commands[id].itt});
  endtask

  task automatic send_data_out();
    data_out_t item;
    hdr_rsp_t  response;
    item = data_queue.pop_front();
    send_data_out_header(item, response);
    send_data_out_end(item, response);
  endtask

  // Send a Data-Out header and check its answer
  int unsigned itt_lookups = 0;

  task automatic send_data_out_header(data_out_t item, output hdr_rsp_t response);
    hdr_req_t request;
    int unsigned id;
    id = item.id;
    if (!item.solicited) itt_lookups++;
    request = '0;
    request.kind = HDR_DATA_OUT;
    request.conn = conn_t'(commands[id].conn);
    request.session = sess_t'(commands[id].session);
    request.itt = commands[id].itt;
    request.ttt = item.solicited ?
        {20'h0, task_image[commands[id].task_index].generation, task_t'(commands[id].task_index)} :
        ReservedTag;
    send_hdr(request, response);
    // Unsolicited Data-Out may reach only the end of the unsolicited part
    if (response.verdict != HDR_ACCEPT || response.task_index != task_t'(commands[id].task_index) ||
        int'(response.data_limit) != (item.solicited ? commands[id].xfer : commands[id].unsol_end)) begin
      fail($sformatf(
           "Data-Out for command %0d: verdict %0d task %0d limit %0d",
           id,
           response.verdict,
           response.task_index,
           response.data_limit
           ));
    end
  endtask

  // Count a Data-Out and report the end of its PDU
  task automatic send_data_out_end(data_out_t item, hdr_rsp_t response);
    int unsigned id;
    id = item.id;
    commands[id].sent += item.length;
    if (item.last_of_burst) commands[id].outstanding--;
    send_end('{kind: HDR_DATA_OUT, conn: conn_t'(commands[id].conn),
             task_index: response.task_index, task_valid: names_entry(response), commit: 1'b1,
             final_flag: item.last_of_burst, exp_stat_sn: '0, offset: offset_t'(item.offset),
             length: offset_t'(item.length), data_sn: '0, ping: 1'b0, itt: '0});
  endtask

  // Requests that must be dropped silently
  task automatic send_stray(int unsigned s);
    command_t command;
    hdr_rsp_t response;
    command = '{kind: CMD_READ, expect_status: ScsiGood, default: 0};
    command.kind = CMD_READ;
    command.session = s;
    command.conn = s * 4;
    command.blocks = 1;
    command.itt = 32'h7700_0000 + next_id++;
    if (seq_valid[s] && chance(50) && seq_image[s].exp_cmd_sn != params[s].initial_cmd_sn) begin
      command.cmd_sn = seq_image[s].exp_cmd_sn - 1;
    end else begin
      command.cmd_sn = window_max(s) + 100 + $urandom % 1000;
    end
    send_hdr(command_hdr(command), response);
    if (response.verdict != HDR_DISCARD) begin
      fail($sformatf("stray CmdSN %0d in session %0d was not discarded", command.cmd_sn, s));
    end
    discard_count++;
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  // Quota of every session at setup, random when 0, and unsolicited data allowed in all of them
  int unsigned setup_quota = 0;
  bit setup_unsolicited = 1'b0;

  task automatic setup_sessions(int unsigned phase);
    for (int unsigned s = 0; s < SessCount; s++) begin
      cfg_store[s] = '0;
      seq_valid[s] = 1'b0;
    end
    for (int unsigned s = 0; s < session_count; s++) begin
      session_param_t p;
      sess_cfg_t c;
      p.initial_r2t = setup_unsolicited ? 1'b0 : 1'($urandom % 2);
      p.immediate_data = $urandom % 2;
      p.first_burst = 512 * (1 + $urandom % 8);
      p.max_burst = 512 * (1 + $urandom % 8);
      p.max_outstanding = 1 + $urandom % 4;
      p.quota = setup_quota != 0 ? setup_quota : s == 0 ? 8 : 4 + $urandom % 9;
      p.initial_cmd_sn = s == 1 ? 32'hFFFF_FFF0 : $urandom;
      p.tsih = 16'(100 + s + 16 * phase);
      params[s] = p;
      c = '0;
      c.valid = 1'b1;
      c.tsih = p.tsih;
      c.erl = 2'd0;
      c.initial_r2t = p.initial_r2t;
      c.immediate_data = p.immediate_data;
      c.data_pdu_in_order = 1'b1;
      c.data_sequence_in_order = 1'b1;
      c.first_burst_len = pdu_len_t'(p.first_burst);
      c.max_burst_len = pdu_len_t'(p.max_burst);
      c.max_outstanding_r2t = 16'(p.max_outstanding);
      c.quota = s == 0 && setup_quota == 0 ? 9'd0 : 9'(p.quota);
      c.initial_cmd_sn = p.initial_cmd_sn;
      cfg_store[s] = c;
      next_cmd_sn[s] = p.initial_cmd_sn;
      backend_seen[s] = 1'b0;
      fw_seen[s] = 1'b0;
      release_seen[s] = 1'b0;
      nop_seen[s] = 1'b0;
      $display(
          "[%0d] session %0d: InitialR2T %0d ImmediateData %0d FirstBurst %0d MaxBurst %0d MaxOutstandingR2T %0d quota %0d CmdSN %0h",
          cycle, s, p.initial_r2t, p.immediate_data, p.first_burst, p.max_burst, p.max_outstanding,
          p.quota, p.initial_cmd_sn);
    end
  endtask

  task automatic clear_models();
    commands.delete();
    itt_owner.delete();
    live_task.delete();
    pool.delete();
    data_queue.delete();
    created = 0;
    finished = 0;
    sq_head_model = 0;
    cq_tail_model = 0;
    sq_tail_seen = 0;
    sq_tail_update = 1'b0;
    ping_echo_due.delete();
    held_reports.delete();
    ping_report_id.delete();
    foreach (ping_busy[conn]) begin
      ping_busy[conn] = 1'b0;
      ping_echoed[conn] = 1'b0;
      ping_freed_cycle[conn] = 0;
      ping_owner[conn] = -1;
    end
  endtask

  // Reset, and check that nothing is allocated before firmware confirms the backend has drained
  task automatic reset_unit(int unsigned phase);
    hdr_req_t early;
    rst_n <= 1'b0;
    init_done <= 1'b0;
    backend_ready <= 1'b0;
    repeat (5) @(posedge clk);
    clear_models();
    setup_sessions(phase);
    rst_n <= 1'b1;
    early = '0;
    early.kind = HDR_DATA_OUT;
    early.conn = '0;
    early.itt = 32'h1234_0000;
    early.ttt = ReservedTag;
    hdr_req.valid <= 1'b1;
    hdr_req.data  <= early;
    do @(posedge clk); while (!(hdr_req.valid && hdr_req.ready));
    hdr_req.valid <= 1'b0;
    hdr_rsp.ready <= 1'b1;
    repeat (300) begin
      @(posedge clk);
      if (hdr_rsp.valid) fail("header answered before allocation was enabled");
    end
    init_done <= 1'b1;
    epoch <= 16'(phase + 1);
    repeat (50) begin
      @(posedge clk);
      if (hdr_rsp.valid) fail("header answered before the backend was confirmed drained");
    end
    backend_ready <= 1'b1;
    forever begin
      @(posedge clk);
      if (hdr_rsp.valid && hdr_rsp.ready) break;
    end
    if (hdr_rsp.data.verdict != HDR_PROTOCOL_ERROR) fail("unknown ITT was not refused");
    hdr_rsp.ready <= 1'b0;
    for (int unsigned s = 0; s < session_count; s++) configure(s);
    $display("[%0d] phase %0d: reset done, allocation enabled with epoch %0d", cycle, phase,
             phase + 1);
  endtask

  task automatic run_phase(int unsigned phase, bit cut_short);
    int unsigned limit;
    longint unsigned idle;
    limit = cut_short ? commands_per_phase / 3 : commands_per_phase;
    idle  = 0;
    while (1) begin
      create_commands(limit);
      if (cut_short && created >= limit && data_queue.size() > 0) begin
        $display("[%0d] phase %0d: resetting with %0d commands in flight", cycle, phase,
                 created - finished);
        return;
      end
      if (data_queue.size() != 0 && (pool.size() == 0 || chance(60))) begin
        send_data_out();
        idle = 0;
      end else if (pool.size() != 0) begin
        int unsigned pick;
        int unsigned id;
        pick = $urandom % pool.size();
        id   = pool[pick];
        if (commands[id].retry_after > cycle) begin
          @(posedge clk);
          continue;
        end
        pool.delete(pick);
        send_command(id);
        idle = 0;
        if (chance(3)) send_stray($urandom % session_count);
      end else if (created >= limit && finished == created && live_task.size() == 0) begin
        break;
      end else begin
        @(posedge clk);
        idle++;
        if (idle > 20000)
          fail($sformatf(
               "no progress: %0d of %0d finished, %0d live", finished, created, live_task.size()));
      end
    end

    // Let the credits come home, then check every window is back to its quota
    check_windows_full();
    $display(
        "[%0d] phase %0d: %0d commands finished, %0d R2Ts, %0d discards, %0d stale completions, %0d window NOP-Ins",
        cycle, phase, finished, r2t_count, discard_count, stale_cqe_count, nop_window_count);
  endtask

  task automatic check_windows_full(logic [SessCount-1:0] which = '1);
    repeat (200) @(posedge clk);
    while (busy) @(posedge clk);
    for (int unsigned s = 0; s < session_count; s++) begin
      int unsigned full;
      if (!which[s]) continue;
      full = params[s].quota > 64 ? 64 : params[s].quota;
      if (!seq_valid[s]) fail($sformatf("session %0d never mirrored", s));
      if (seq_image[s].entries_held != 0) fail($sformatf("session %0d still holds entries", s));
      if (int'(seq_image[s].window_reserved) != full) begin
        fail($sformatf("session %0d window %0d, expected %0d", s, seq_image[s].window_reserved, full
             ));
      end
      if (seq_image[s].exp_cmd_sn != next_cmd_sn[s]) begin
        fail($sformatf(
             "session %0d ExpCmdSN %0h, expected %0h", s, seq_image[s].exp_cmd_sn, next_cmd_sn[s]));
      end
      if (seq_image[s].max_cmd_sn != next_cmd_sn[s] + 32'(full) - 1) begin
        fail($sformatf("session %0d MaxCmdSN %0h, expected %0h", s, seq_image[s].max_cmd_sn,
                       next_cmd_sn[s] + 32'(full) - 1));
      end
    end
  endtask


  // ---------------------------------------------------------------------------
  // Level 2: waiting tasks, reassignment, Time2Retain and the status acknowledgement
  // ---------------------------------------------------------------------------
  task automatic send_recover(recover_t message);
    recover.valid <= 1'b1;
    recover.data  <= message;
    do @(posedge clk); while (!(recover.valid && recover.ready));
    // Let the low valid settle before the next message, because Verilator can commit this
    // assignment after the next call's high one in the same time step
    recover.valid <= 1'b0;
    @(posedge clk);
  endtask

  // Report a data digest error over a range of a command's Data-Out, as erl does
  task automatic send_digest_error(int unsigned id, int unsigned offset, int unsigned length);
    recover_t message;
    message = '0;
    message.kind = RECOVER_DIGEST_ERROR;
    message.conn = '0;
    message.task_index = task_t'(commands[id].task_index);
    message.offset = offset_t'(offset);
    message.length = offset_t'(length);
    send_recover(message);
  endtask

  // Start commands of session 0 on one connection, send no Data-Out, and wait until every READ
  // has its Data-In and StatSN and every WRITE has an R2T
  task automatic start_on(int unsigned conn, int unsigned count, output int unsigned ids[$]);
    longint unsigned waited;
    ids.delete();
    for (int unsigned k = 0; k < count; k++) begin
      int unsigned id;
      id = new_command(0, k < count / 2 ? CMD_READ : CMD_WRITE, next_cmd_sn[0]);
      next_cmd_sn[0]++;
      commands[id].conn = conn;
      ids.push_back(id);
      send_command(id);
    end
    waited = 0;
    forever begin
      bit ready;
      ready = 1'b1;
      foreach (ids[index]) begin
        int unsigned id;
        id = ids[index];
        if (commands[id].kind == CMD_READ && !commands[id].credited) ready = 1'b0;
        if (commands[id].kind == CMD_WRITE && commands[id].outstanding == 0) ready = 1'b0;
      end
      if (ready) break;
      @(posedge clk);
      if (++waited > 50000) begin
        foreach (ids[index]) begin
          $display("command %0d kind %0d task %0d credited %0d outstanding %0d finished %0d submitted %0d state %0d",
                   ids[index], commands[ids[index]].kind, commands[ids[index]].task_index,
                   commands[ids[index]].credited, commands[ids[index]].outstanding,
                   commands[ids[index]].finished, commands[ids[index]].submitted,
                   task_image[commands[ids[index]].task_index].state);
        end
        fail("level 2 commands did not reach their first transmit work");
      end
    end
  endtask

  // Drop a connection and check that its tasks wait
  task automatic drop_conn(int unsigned conn, int unsigned ids[$]);
    recover_t message;
    message = '0;
    message.kind = RECOVER_CONN_DOWN;
    message.conn = conn_t'(conn);
    foreach (ids[index]) commands[ids[index]].waiting = 1'b1;
    data_queue.delete();
    send_recover(message);
    repeat (400) @(posedge clk);
    $display("[%0d] erl2: connection %0d dropped with %0d tasks", cycle, conn, ids.size());
    foreach (ids[index]) begin
      task_cmd_t image;
      image = task_image[commands[ids[index]].task_index];
      if (!image.waiting || image.state == TASK_FREE) begin
        fail($sformatf("command %0d does not wait after its connection dropped (state %0d)",
                       ids[index], image.state));
      end
    end
    // The acknowledgements of the old connection never come
    for (int index = done_jobs.size() - 1; index >= 0; index--) begin
      if (done_jobs[index].done.kind == TXDONE_ACKED) done_jobs.delete(index);
    end
  endtask

  // At level 2 an entry is freed once ExpStatSN passes its status, so send every StatSN handed out
  task automatic acknowledge_status(int unsigned conn);
    send_end('{kind: HDR_DATA_OUT, conn: conn_t'(conn), task_index: '0, task_valid: 1'b0, commit: 1'b0,
             final_flag: 1'b0, exp_stat_sn: stat_counter, offset: '0, length: '0, data_sn: '0, ping: 1'b0, itt: '0});
    repeat (600) @(posedge clk);
  endtask

  // Send a Data SNACK for a READ and check its verdict, and the replay work when it is served
  task automatic send_data_snack(int unsigned id, logic [15:0] beg_run, logic [15:0] run_length,
                                 bit served);
    hdr_req_t request;
    hdr_rsp_t response;
    int unsigned replays;
    request = '0;
    request.kind = HDR_SNACK;
    request.conn = conn_t'(commands[id].conn);
    request.session = sess_t'(commands[id].session);
    request.immediate = 1'b1;
    request.cmd_sn = {beg_run, run_length};
    request.itt = commands[id].itt;
    request.ttt = ReservedTag;
    replays = replay_count;
    replay_expected = served;
    replay_id = id;
    replay_sn = 32'(beg_run);
    replay_run = int'(run_length);
    send_hdr(request, response);
    if (response.verdict != (served ? HDR_DISCARD : HDR_PROTOCOL_ERROR)) begin
      fail($sformatf("Data SNACK from DataSN %0d answered %0d, expected %0s", beg_run,
                     response.verdict, served ? "a replay" : "a Reject"));
    end
    repeat (100) @(posedge clk);
    if (replay_count != replays + int'(served)) begin
      fail($sformatf("Data SNACK from DataSN %0d: %0d replays, expected %0d", beg_run,
                     replay_count - replays, int'(served)));
    end
    replay_expected = 1'b0;
  endtask

  // Reassign command of a task from one connection to another
  function automatic recover_t reassign_request(int unsigned task_index, int unsigned old_conn,
                                                int unsigned new_conn);
    recover_t message;
    message = '0;
    message.kind = RECOVER_REASSIGN;
    message.conn = conn_t'(old_conn);
    message.new_conn = conn_t'(new_conn);
    message.task_index = task_t'(task_index);
    return message;
  endfunction

  // One session at ERL 2 with one R2T of 1 KiB at a time and no immediate data
  task automatic start_erl2_session(int unsigned quota);
    session_count = 1;
    reset_unit(0);
    params[0].initial_r2t = 1'b1;
    params[0].immediate_data = 1'b0;
    params[0].first_burst = 1024;
    params[0].max_burst = 1024;
    params[0].max_outstanding = 1;
    cfg_store[0].erl = 2'd2;
    cfg_store[0].retain_seconds = 16'd1000;
    cfg_store[0].initial_r2t = 1'b1;
    cfg_store[0].immediate_data = 1'b0;
    cfg_store[0].first_burst_len = 1024;
    cfg_store[0].max_burst_len = 1024;
    cfg_store[0].max_outstanding_r2t = 16'd1;
    set_quota(0, quota, next_cmd_sn[0]);
  endtask

  task automatic run_erl2();
    int unsigned ids[$];
    int unsigned read_seen;
    int restarted_read;
    longint unsigned drop_cycle;
    start_erl2_session(16);

    // Reassignment: READs with their status sent, WRITEs collecting, one with part of its data
    hold_acked = 1'b1;
    start_on(0, 6, ids);
    $display("[%0d] erl2: three READs sent their status and three WRITEs have R2Ts", cycle);
    foreach (data_queue[index]) begin
      if (data_queue[index].id == ids[ids.size()-1]) begin
        data_out_t item;
        item = data_queue[index];
        data_queue.delete(index);
        data_queue.push_front(item);
        send_data_out();
        break;
      end
    end
    // Let the R2T that the data may have released go out before the drop
    repeat (300) @(posedge clk);
    drop_conn(0, ids);
    repeat (200) @(posedge clk);
    task_tx_allowed = 1'b1;
    task_tx_entry = '0;
    task_tx_entry.data_sn_base = 16'd0;
    task_tx_entry.next_data_sn = 16'd8;
    task_tx_entry.segment_len = offset_t'(512);
    task_tx_entry.rebase_offset = offset_t'(0);
    hold_acked = 1'b0;
    read_seen = 0;
    restarted_read = -1;
    foreach (ids[index]) begin
      int unsigned id;
      recover_t message;
      id = ids[index];
      message = reassign_request(commands[id].task_index, 0, 1);
      commands[id].conn = 1;
      commands[id].waiting = 1'b0;
      if (commands[id].kind == CMD_READ) begin
        // The second READ restarts at DataSN 1 from the rebase point, where pdutx steps up to
        // that DataSN, and the others from the start
        message.sn = read_seen == 1 && (commands[id].blocks << BlockShift) > 512 ? 32'd1 : 32'd0;
        commands[id].resend = 1'b1;
        commands[id].resend_sn = message.sn;
        commands[id].resend_offset = message.sn != 0 ? int'(task_tx_entry.rebase_offset) : 0;
        if (message.sn != 0) restarted_read = id;
        read_seen++;
      end else if (commands[id].finished) begin
        // A WRITE whose status went out on the old connection sends it again
        commands[id].resend = 1'b1;
      end else begin
        commands[id].next_r2t = commands[id].sent;
        commands[id].outstanding = 0;
      end
      send_recover(message);
    end
    $display("[%0d] erl2: reassign commands sent", cycle);
    // A reassignment for a task that does not wait changes nothing
    begin
      send_recover(reassign_request(commands[ids[0]].task_index, 0, 2));
    end
    wait_finished("reassigned commands");

    // Data SNACKs for the READ restarted at DataSN 1: ExpDataSN 1 acknowledged DataSN 0
    if (restarted_read < 0) fail("no READ was restarted inside its data");
    send_data_snack(restarted_read, 16'd0, 16'd1, 1'b0);
    send_data_snack(restarted_read, 16'd0, 16'd0, 1'b0);
    send_data_snack(restarted_read, 16'd1, 16'd1, 1'b1);
    $display("[%0d] erl2: Data SNACKs below the restart DataSN rejected, one above it served",
             cycle);
    acknowledge_status(1);
    foreach (ids[index]) begin
      if (commands[ids[index]].resend) fail($sformatf("command %0d was not sent again", ids[index]));
    end
    check_windows_full(SessCount'(1));
    $display("[%0d] erl2: %0d tasks reassigned from connection 0 to 1, %0d sent again, %0d rebase reads",
             cycle, ids.size(), resend_count, task_tx_reads);
    if (task_tx_reads == 0) fail("no reassignment read the rebase point");

    // Time2Retain: two seconds at 4096 us a cycle, so one unit is 256 cycles
    cfg_store[0].retain_seconds = 16'd2;
    time_step = 4096;
    hold_acked = 1'b1;
    start_on(2, 4, ids);
    drop_conn(2, ids);
    drop_cycle = cycle - 400;
    forever begin
      bit all_free;
      bit any_free;
      all_free = 1'b1;
      any_free = 1'b0;
      foreach (ids[index]) begin
        if (task_image[commands[ids[index]].task_index].state == TASK_FREE) any_free = 1'b1;
        else all_free = 1'b0;
      end
      if (any_free && cycle - drop_cycle < 2 * 256) begin
        fail($sformatf("a waiting task ended %0d cycles after its drop, before Time2Retain",
                       cycle - drop_cycle));
      end
      if (all_free) break;
      if (cycle - drop_cycle > 4 * 256 + 3000) fail("waiting tasks outlived Time2Retain");
      @(posedge clk);
    end
    $display("[%0d] erl2: waiting tasks ended %0d cycles after the drop (one unit is 256)", cycle,
             cycle - drop_cycle);
    foreach (ids[index]) begin
      if (!commands[ids[index]].finished) finish_command(ids[index]);
      live_task.delete(commands[ids[index]].task_index);
    end
    time_step = 1;
    hold_acked = 1'b0;
    wait_finished("Time2Retain");
    acknowledge_status(2);
    check_windows_full(SessCount'(1));

    // Status acknowledgement: the first two READs are acknowledged by the Login's ExpStatSN
    cfg_store[0].retain_seconds = 16'd1000;
    hold_acked = 1'b1;
    ids.delete();
    begin
      int unsigned reads[$];
      recover_t message;
      for (int unsigned k = 0; k < 3; k++) begin
        int unsigned id;
        id = new_command(0, CMD_READ, next_cmd_sn[0]);
        next_cmd_sn[0]++;
        commands[id].conn = 3;
        reads.push_back(id);
        send_command(id);
        while (!commands[id].credited) @(posedge clk);
      end
      drop_conn(3, reads);
      message = '0;
      message.kind = RECOVER_STATUS_ACK;
      message.conn = conn_t'(3);
      message.sn = commands[reads[1]].stat_sn + 32'd1;
      send_recover(message);
      repeat (400) @(posedge clk);
      for (int unsigned k = 0; k < 3; k++) begin
        bit is_free;
        is_free = task_image[commands[reads[k]].task_index].state == TASK_FREE;
        if (is_free != (k < 2)) fail($sformatf("acknowledged READ %0d free %0d", k, is_free));
      end
      message = '0;
      message.kind = RECOVER_TASK_ABORT;
      message.task_index = task_t'(commands[reads[2]].task_index);
      send_recover(message);
      repeat (100) @(posedge clk);
      if (task_image[commands[reads[2]].task_index].state != TASK_FREE) fail("aborted waiting READ not freed");
      foreach (reads[k]) live_task.delete(commands[reads[k]].task_index);
    end
    hold_acked = 1'b0;
    wait_finished("status acknowledgement");
    acknowledge_status(3);
    check_windows_full(SessCount'(1));
    $display("[%0d] erl2: acknowledged statuses freed, the last one aborted", cycle);

    // An immediate ping while the open window holds the whole quota takes no entry
    begin
      int unsigned id;
      int unsigned discards;
      discards = discard_count;
      id = new_command(0, CMD_PING, next_cmd_sn[0]);
      commands[id].immediate = 1'b1;
      commands[id].conn = 1;
      send_command(id);
      if (discard_count != discards) fail("an immediate ping beyond the quota was rejected");
      wait_finished("immediate ping");
      acknowledge_status(1);
      check_windows_full(SessCount'(1));
      $display("[%0d] erl2: an immediate ping beyond the quota was answered", cycle);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Firmware pops no request: every event goes on, logins of every connection included
  // ---------------------------------------------------------------------------
  localparam int unsigned FullBound = 3000;
  localparam int unsigned FirstLoginConn = 8;
  localparam int unsigned LoginCount = ConnCount - FirstLoginConn;

  // Wait until every command has left its reply, and its StatSN report has reached the image
  task automatic expect_answered(int unsigned ids[$], string what);
    longint unsigned start;
    start = cycle;
    forever begin
      bit done;
      done = 1'b1;
      foreach (ids[index]) begin
        int unsigned id;
        id = ids[index];
        if (!commands[id].finished || commands[id].resend ||
            task_image[commands[id].task_index].state != TASK_STATUS_SENT) begin
          done = 1'b0;
        end
      end
      if (done) break;
      if (cycle - start > FullBound) begin
        foreach (ids[index]) begin
          $display("command %0d kind %0d task %0d finished %0d resend %0d state %0d",
                   ids[index], commands[ids[index]].kind, commands[ids[index]].task_index,
                   commands[ids[index]].finished, commands[ids[index]].resend,
                   task_image[commands[ids[index]].task_index].state);
        end
        fail($sformatf("%s: not answered within %0d cycles while firmware pops no request", what,
                       FullBound));
      end
      @(posedge clk);
    end
    $display("[%0d] fw_held: %0s answered in %0d cycles", cycle, what, cycle - start);
  endtask

  // Send a Login Request whose request stays in the firmware queue
  task automatic queue_login(int unsigned conn);
    hdr_rsp_t response;
    pdu_end_t message;
    send_hdr(login_hdr(conn, 10, 64), response);
    if (response.verdict != HDR_ACCEPT) fail($sformatf("login answered %0d", response.verdict));
    message = '0;
    message.kind = HDR_NON_SCSI;
    message.conn = conn_t'(conn);
    message.task_index = response.task_index;
    message.commit = 1'b1;
    message.final_flag = 1'b1;
    message.length = offset_t'(64);
    message.data_sn = 32'(OP_LOGIN_REQ);
    send_end(message);
  endtask

  task automatic start_kind(int unsigned conn, cmd_kind_e kind, int unsigned count,
                            ref int unsigned ids[$]);
    for (int unsigned k = 0; k < count; k++) begin
      int unsigned id;
      id = new_command(0, kind, next_cmd_sn[0]);
      next_cmd_sn[0]++;
      commands[id].conn = conn;
      ids.push_back(id);
      send_command(id);
    end
  endtask

  task automatic run_fw_held();
    int unsigned moved[$];
    int unsigned held[$];
    int unsigned firmware[$];
    int unsigned reads[$];
    int unsigned late[$];
    int unsigned kept[$];
    longint unsigned start;
    start_erl2_session(32);

    // Firmware takes two SCSI commands and keeps their completions back
    fw_done_hold = 1'b1;
    start_kind(1, CMD_OTHER, 2, firmware);
    start = cycle;
    while (fw_jobs.size() != 2) begin
      @(posedge clk);
      if (cycle - start > FullBound) fail("firmware requests of the SCSI commands not sent");
    end

    // Tasks for the recovery commands: READs of connection 3 with their status sent, and
    // READs and WRITEs of connection 0. Every status stays unacknowledged until the end.
    hold_acked = 1'b1;
    start_kind(3, CMD_READ, 2, held);
    start = cycle;
    foreach (held[index]) begin
      while (!commands[held[index]].credited) begin
        @(posedge clk);
        if (cycle - start > FullBound) fail("READs of connection 3 not answered");
      end
    end

    // READs that reach the backend, whose completions are kept back, and WRITEs with an R2T
    backend_hold = 1'b1;
    start_kind(2, CMD_READ, 3, reads);
    start_kind(0, CMD_READ, 3, moved);
    start_kind(0, CMD_WRITE, 3, moved);
    start = cycle;
    foreach (reads[index]) begin
      while (!commands[reads[index]].submitted) begin
        @(posedge clk);
        if (cycle - start > FullBound) fail("READs not submitted");
      end
    end
    foreach (moved[index]) begin
      while (commands[moved[index]].kind == CMD_READ ? !commands[moved[index]].submitted :
             commands[moved[index]].outstanding == 0) begin
        @(posedge clk);
        if (cycle - start > FullBound) fail("commands of connection 0 not started");
      end
    end
    $display("[%0d] fw_held: 2 SCSI commands with firmware, 6 READs at the backend, 3 WRITEs with an R2T",
             cycle);

    // Login Requests on every other connection, which firmware does not pop
    fw_hold = 1'b1;
    for (int unsigned conn = FirstLoginConn; conn < ConnCount; conn++) queue_login(conn);
    repeat (50) @(posedge clk);
    if (!dut.fw_request_space || !fw_request.valid || login_requests.size() != 0) begin
      fail($sformatf("firmware request queue without room after %0d Login Requests", LoginCount));
    end
    $display("[%0d] fw_held: %0d Login Requests held for firmware", cycle, LoginCount);

    // Firmware completions
    fw_done_hold = 1'b0;
    expect_answered(firmware, "firmware completions");

    // Backend completions, and the StatSN reports of their Data-In
    backend_hold = 1'b0;
    expect_answered(reads, "backend completions");
    begin
      int unsigned read_ids[$];
      foreach (moved[index]) if (commands[moved[index]].kind == CMD_READ) read_ids.push_back(moved[index]);
      expect_answered(read_ids, "backend completions of connection 0");
    end

    // Connection down with retained statuses, released by the status acknowledgement and an abort
    drop_conn(3, held);
    begin
      recover_t message;
      int unsigned first;
      first = $signed(commands[held[0]].stat_sn - commands[held[1]].stat_sn) < 0 ? 0 : 1;
      message = '0;
      message.kind = RECOVER_STATUS_ACK;
      message.conn = conn_t'(3);
      message.sn = commands[held[first]].stat_sn + 32'd1;
      send_recover(message);
      message = '0;
      message.kind = RECOVER_TASK_ABORT;
      message.task_index = task_t'(commands[held[1-first]].task_index);
      send_recover(message);
      start = cycle;
      foreach (held[index]) begin
        while (task_image[commands[held[index]].task_index].state != TASK_FREE) begin
          @(posedge clk);
          if (cycle - start > FullBound) fail("waiting tasks not released while firmware pops no request");
        end
        live_task.delete(commands[held[index]].task_index);
      end
      $display("[%0d] fw_held: waiting tasks released in %0d cycles", cycle, cycle - start);
    end

    // Connection down, and reassignment of its tasks to connection 1
    drop_conn(0, moved);
    task_tx_allowed = 1'b1;
    task_tx_entry = '0;
    task_tx_entry.next_data_sn = 16'd8;
    task_tx_entry.segment_len = offset_t'(512);
    foreach (moved[index]) begin
      int unsigned id;
      recover_t message;
      id = moved[index];
      message = reassign_request(commands[id].task_index, 0, 1);
      commands[id].conn = 1;
      commands[id].waiting = 1'b0;
      if (commands[id].kind == CMD_READ) begin
        commands[id].resend = 1'b1;
        commands[id].resend_sn = '0;
        commands[id].resend_offset = 0;
      end else begin
        commands[id].next_r2t = commands[id].sent;
        commands[id].outstanding = 0;
      end
      send_recover(message);
    end
    begin
      int unsigned read_ids[$];
      foreach (moved[index]) if (commands[moved[index]].kind == CMD_READ) read_ids.push_back(moved[index]);
      expect_answered(read_ids, "reassigned READs");
    end
    start = cycle;
    foreach (moved[index]) begin
      while (commands[moved[index]].kind == CMD_WRITE && commands[moved[index]].outstanding == 0) begin
        @(posedge clk);
        if (cycle - start > FullBound) fail("reassigned WRITEs got no R2T while firmware pops no request");
      end
    end
    $display("[%0d] fw_held: reassigned WRITEs solicited again in %0d cycles", cycle,
             cycle - start);

    // A firmware SCSI command joins the queue, and none of the above was popped
    start_kind(1, CMD_OTHER, 1, late);
    repeat (200) @(posedge clk);
    if (login_requests.size() != 0 || !fw_request.valid) fail("firmware queue was popped");
    if (!dut.fw_request_space) fail("firmware request queue without room after a firmware command");
    if (commands[late[0]].finished) fail("firmware command answered before firmware popped it");

    // Firmware pops its queue: the logins, then the late command
    hold_acked = 1'b0;
    fw_hold = 1'b0;
    start = cycle;
    while (login_requests.size() != LoginCount) begin
      @(posedge clk);
      if (cycle - start > FullBound) fail("Login Requests not popped");
    end
    foreach (login_requests[index]) begin
      if (login_requests[index].kind != EXC_LOGIN ||
          login_requests[index].conn != conn_t'(FirstLoginConn + index)) begin
        fail($sformatf("login request %0d: %p", index, login_requests[index]));
      end
    end
    login_requests.delete();

    // Report the statuses kept back as acknowledged by TCP, then pass them with ExpStatSN
    foreach (firmware[index]) kept.push_back(firmware[index]);
    foreach (reads[index]) kept.push_back(reads[index]);
    foreach (moved[index]) if (commands[moved[index]].kind == CMD_READ) kept.push_back(moved[index]);
    foreach (kept[index]) begin
      done_jobs.push_back('{due: cycle, done: '{kind: TXDONE_ACKED,
                                               task_index: task_t'(commands[kept[index]].task_index),
                                               stat_sn: commands[kept[index]].stat_sn}});
    end
    repeat (100) @(posedge clk);
    acknowledge_status(1);
    acknowledge_status(2);
    foreach (kept[index]) begin
      if (task_image[commands[kept[index]].task_index].state != TASK_FREE) begin
        fail($sformatf("command %0d not freed by its acknowledgement", kept[index]));
      end
    end
    wait_finished("after the firmware queue drained");
    acknowledge_status(1);
    acknowledge_status(2);
    check_windows_full(SessCount'(1));
    $display("[%0d] fw_held: every command finished once firmware popped its queue", cycle);
  endtask

  // ---------------------------------------------------------------------------
  // Directed WRITE runs
  // ---------------------------------------------------------------------------
  function automatic void mark_placed(int unsigned id, int unsigned offset, int unsigned length);
    for (int unsigned index = offset; index < offset + length; index++) begin
      byte_placed[id][index] = 1'b1;
    end
    commands[id].sent = byte_placed[id].size();
  endfunction

  // One session on connection 0 with the keys of the run
  task automatic setup_directed(int unsigned erl, bit initial_r2t, bit immediate_data,
                                int unsigned first_burst, int unsigned max_burst,
                                int unsigned max_outstanding, bit pdu_in_order,
                                bit sequence_in_order);
    directed = 1'b1;
    session_count = 1;
    reset_unit(0);
    set_keys(erl, initial_r2t, immediate_data, first_burst, max_burst, max_outstanding,
             pdu_in_order, sequence_in_order);
    set_quota(0, 16, next_cmd_sn[0]);
  endtask

  // Change the keys for the commands that follow
  task automatic set_keys(int unsigned erl, bit initial_r2t, bit immediate_data,
                          int unsigned first_burst, int unsigned max_burst,
                          int unsigned max_outstanding, bit pdu_in_order, bit sequence_in_order);
    params[0].initial_r2t = initial_r2t;
    params[0].immediate_data = immediate_data;
    params[0].first_burst = first_burst;
    params[0].max_burst = max_burst;
    params[0].max_outstanding = max_outstanding;
    cfg_store[0].erl = 2'(erl);
    cfg_store[0].retain_seconds = 16'd1000;
    cfg_store[0].initial_r2t = initial_r2t;
    cfg_store[0].immediate_data = immediate_data;
    cfg_store[0].first_burst_len = pdu_len_t'(first_burst);
    cfg_store[0].max_burst_len = pdu_len_t'(max_burst);
    cfg_store[0].max_outstanding_r2t = 16'(max_outstanding);
    cfg_store[0].data_pdu_in_order = pdu_in_order;
    cfg_store[0].data_sequence_in_order = sequence_in_order;
    $display("[%0d] keys: ERL %0d InitialR2T %0d ImmediateData %0d FirstBurst %0d MaxBurst %0d MaxOutstandingR2T %0d DataPDUInOrder %0d DataSequenceInOrder %0d",
             cycle, erl, initial_r2t, immediate_data, first_burst, max_burst, max_outstanding,
             pdu_in_order, sequence_in_order);
  endtask

  // A WRITE of the given size on connection 0, not yet sent
  function automatic int unsigned make_write(int unsigned blocks, int unsigned immediate_len);
    int unsigned id;
    session_param_t p;
    p = params[0];
    id = new_command(0, CMD_WRITE, next_cmd_sn[0]);
    commands[id].conn = 0;
    commands[id].blocks = blocks;
    commands[id].xfer = blocks << BlockShift;
    commands[id].immediate_len = immediate_len;
    commands[id].unsol_end = p.initial_r2t ? immediate_len :
        (p.first_burst < commands[id].xfer ? p.first_burst : commands[id].xfer);
    commands[id].next_r2t = commands[id].unsol_end;
    commands[id].sent = 0;
    return id;
  endfunction

  // Send a WRITE the keys allow, with its immediate data, and no unsolicited Data-Out yet
  task automatic start_write(int unsigned id);
    next_cmd_sn[0]++;
    send_command(id);
    data_queue.delete();
    mark_placed(id, 0, commands[id].immediate_len);
  endtask

  // Send a Data-Out and its end the way pdurx would: a refused header or one past the data limit
  // places nothing and ends without commit
  task automatic data_out(int unsigned id, int unsigned offset, int unsigned length,
                          int unsigned data_sn, bit solicited, bit final_flag, bit good,
                          output hdr_rsp_t response);
    hdr_req_t request;
    bit placed;
    request = '0;
    request.kind = HDR_DATA_OUT;
    request.conn = conn_t'(commands[id].conn);
    request.session = sess_t'(commands[id].session);
    request.itt = commands[id].itt;
    request.ttt = solicited ?
        {20'h0, task_image[commands[id].task_index].generation, task_t'(commands[id].task_index)} :
        ReservedTag;
    send_hdr(request, response);
    placed = response.verdict == HDR_ACCEPT && offset + length <= int'(response.data_limit);
    // Acknowledge every status handed out, so ERL 1 and 2 entries leave the window
    send_end('{kind: HDR_DATA_OUT, conn: conn_t'(commands[id].conn),
             task_index: response.task_index, task_valid: names_entry(response),
             commit: placed && good, final_flag: final_flag, exp_stat_sn: stat_counter,
             offset: offset_t'(offset), length: offset_t'(length), data_sn: 32'(data_sn), ping: 1'b0, itt: '0});
    if (placed && good) mark_placed(id, offset, length);
    if (trace) begin
      $display("[%0d] command %0d Data-Out offset %0d length %0d DataSN %0d %s, verdict %0d limit %0d, %0d bytes placed",
               cycle, id, offset, length, data_sn, good ? "good" : "failed", response.verdict,
               response.data_limit, commands[id].sent);
    end
  endtask

  // Answer a range with 512-byte Data-Out PDUs in the given order of their DataSNs
  task automatic answer_range(int unsigned id, int unsigned start, int unsigned length,
                              int unsigned order[$]);
    hdr_rsp_t response;
    int unsigned count;
    count = (length + 511) / 512;
    foreach (order[index]) begin
      int unsigned offset;
      int unsigned size;
      offset = start + order[index] * 512;
      size = start + length - offset > 512 ? 512 : start + length - offset;
      data_out(id, offset, size, order[index], 1'b1, order[index] == count - 1, 1'b1, response);
      if (response.verdict != HDR_ACCEPT) fail("solicited Data-Out refused");
    end
  endtask

  function automatic void in_order_list(int unsigned count, ref int unsigned order[$]);
    order.delete();
    for (int unsigned index = 0; index < count; index++) order.push_back(index);
  endfunction

  task automatic answer_in_order(int unsigned id, int unsigned start, int unsigned length);
    int unsigned order[$];
    in_order_list((length + 511) / 512, order);
    answer_range(id, start, length, order);
  endtask

  task automatic expect_r2t(int unsigned id, tx_work_kind_e kind, int unsigned sn,
                            int unsigned offset, int unsigned length, string what);
    tx_work_t work;
    int unsigned waited;
    waited = 0;
    while (r2t_log.size() == 0) begin
      @(posedge clk);
      if (++waited > 5000) fail($sformatf("%s: no R2T", what));
    end
    work = r2t_log.pop_front();
    if (work.kind != kind || work.sn != sn || int'(work.offset) != offset ||
        int'(work.length) != length || work.task_index != task_t'(commands[id].task_index) ||
        work.itt != commands[id].itt) begin
      fail($sformatf("%s: R2T kind %0d R2TSN %0d offset %0d length %0d, expected %0d %0d %0d %0d",
                     what, work.kind, work.sn, work.offset, work.length, kind, sn, offset, length));
    end
  endtask

  // Nothing goes out for a while
  task automatic expect_quiet(int unsigned cycles, string what);
    repeat (cycles) @(posedge clk);
    if (r2t_log.size() != 0) begin
      fail($sformatf("%s: R2T kind %0d R2TSN %0d offset %0d length %0d", what, r2t_log[0].kind,
                     r2t_log[0].sn, r2t_log[0].offset, r2t_log[0].length));
    end
    if (status_log.size() != 0) fail($sformatf("%s: status %0h", what, status_log[0].status));
  endtask

  task automatic expect_status(int unsigned id, logic [7:0] status, int unsigned sense_len,
                               string what);
    tx_work_t work;
    int unsigned waited;
    waited = 0;
    while (status_log.size() == 0) begin
      @(posedge clk);
      if (++waited > 5000) fail($sformatf("%s: no status", what));
    end
    work = status_log.pop_front();
    if (work.task_index != task_t'(commands[id].task_index) || work.status != status ||
        int'(work.sense_len) != sense_len) begin
      fail($sformatf("%s: status %0h sense length %0d for task %0d, expected %0h %0d", what,
                     work.status, work.sense_len, work.task_index, status, sense_len));
    end
    if (r2t_log.size() != 0) fail($sformatf("%s: R2T left over", what));
  endtask

  task automatic send_r2t_snack(int unsigned id, int unsigned beg_run, int unsigned run_length,
                                hdr_verdict_e expected, string what);
    hdr_req_t request;
    hdr_rsp_t response;
    request = '0;
    request.kind = HDR_SNACK;
    request.conn = conn_t'(commands[id].conn);
    request.session = sess_t'(commands[id].session);
    request.immediate = 1'b1;
    request.itt = commands[id].itt;
    request.ttt = ReservedTag;
    request.cmd_sn = {16'(beg_run), 16'(run_length)};
    send_hdr(request, response);
    if (response.verdict != expected) begin
      fail($sformatf("%s: SNACK BegRun %0d RunLength %0d answered %0d, expected %0d", what,
                     beg_run, run_length, response.verdict, expected));
    end
  endtask

  // DataPDUInOrder=No: the PDUs of a burst arrive in any order, and only a complete burst
  // releases the next R2T. DataSequenceInOrder=No: bursts interleave. With both Yes, a skipped
  // PDU is asked for again on its own.
  task automatic run_dataout_order();
    int unsigned id;
    int unsigned order[$];
    int unsigned both[$];
    hdr_rsp_t response;
    setup_directed(1, 1'b1, 1'b0, 4096, 4096, 1, 1'b0, 1'b1);
    for (int unsigned round = 0; round < 4; round++) begin
      id = make_write(24, 0);
      start_write(id);
      for (int unsigned burst = 0; burst < 3; burst++) begin
        expect_r2t(id, TXW_R2T, burst, burst * 4096, 4096, "shuffled burst");
        in_order_list(8, order);
        shuffle(order);
        foreach (order[index]) begin
          int unsigned one[$];
          one.push_back(order[index]);
          answer_range(id, burst * 4096, 4096, one);
          if (index != 7) expect_quiet(40, "burst incomplete");
        end
        // A repeated PDU of a burst that has left is placed again and counted once
        if (burst == 1) begin
          data_out(id, 1024, 512, 2, 1'b1, 1'b0, 1'b1, response);
        end
      end
      expect_status(id, ScsiGood, 0, "shuffled WRITE");
      if (!commands[id].submitted) fail("shuffled WRITE not submitted");
    end
    $display("[%0d] dataout_order: four WRITEs with shuffled bursts completed", cycle);

    // Two bursts outstanding and interleaved
    set_keys(2, 1'b1, 1'b0, 4096, 4096, 2, 1'b0, 1'b0);
    for (int unsigned round = 0; round < 3; round++) begin
      id = make_write(32, 0);
      start_write(id);
      for (int unsigned pair = 0; pair < 2; pair++) begin
        expect_r2t(id, TXW_R2T, 2 * pair, 8192 * pair, 4096, "first of a pair");
        expect_r2t(id, TXW_R2T, 2 * pair + 1, 8192 * pair + 4096, 4096, "second of a pair");
        in_order_list(16, both);
        shuffle(both);
        foreach (both[index]) begin
          int unsigned one[$];
          one.push_back(both[index]);
          answer_range(id, 8192 * pair, 8192, one);
          // R2T 2 waits for R2T 0 to leave, whatever else has arrived
          if (pair == 0 && index != 15 && r2t_log.size() != 0) begin
            int unsigned done;
            done = 0;
            for (int unsigned k = 0; k <= index; k++) if (both[k] < 8) done++;
            if (done != 8) fail("R2T 2 sent before R2T 0 was complete");
            // The next pair's R2Ts are checked below
            while (r2t_log.size() != 0) void'(r2t_log.pop_back());
            r2t_log.delete();
          end
        end
        if (pair == 0) begin
          // Ask again for the R2Ts the pair released, in case they were taken above
          repeat (100) @(posedge clk);
          r2t_log.delete();
          send_r2t_snack(id, 2, 0, HDR_DISCARD, "resend of the second pair");
        end
      end
      expect_status(id, ScsiGood, 0, "interleaved WRITE");
    end
    $display("[%0d] dataout_order: three WRITEs with interleaved bursts completed", cycle);

    // Both keys Yes: a skipped PDU is a gap
    set_keys(1, 1'b1, 1'b0, 4096, 4096, 1, 1'b1, 1'b1);
    id = make_write(16, 0);
    start_write(id);
    expect_r2t(id, TXW_R2T, 0, 0, 4096, "in-order burst");
    order = '{0, 1, 2, 4, 5, 6, 7};
    answer_range(id, 0, 4096, order);
    expect_r2t(id, TXW_RECOVERY_R2T, 1, 1536, 512, "gap");
    expect_quiet(100, "burst with a gap");
    data_out(id, 1536, 512, 0, 1'b1, 1'b1, 1'b1, response);
    expect_r2t(id, TXW_R2T, 2, 4096, 4096, "burst after the gap");
    answer_in_order(id, 4096, 4096);
    expect_status(id, ScsiGood, 0, "WRITE with a gap");
    $display("[%0d] dataout_order: a skipped PDU was asked for again on its own", cycle);
  endtask

  // The R2TSN window at MaxOutstandingR2T 2 when R2T 1 is answered before R2T 0, and R2T SNACKs
  task automatic run_r2t_window();
    int unsigned id;
    setup_directed(1, 1'b1, 1'b0, 4096, 4096, 2, 1'b1, 1'b0);
    for (int unsigned erl = 1; erl <= 2; erl++) begin
      set_keys(erl, 1'b1, 1'b0, 4096, 4096, 2, 1'b1, 1'b0);
      id = make_write(32, 0);
      start_write(id);
      expect_r2t(id, TXW_R2T, 0, 0, 4096, "R2T 0");
      expect_r2t(id, TXW_R2T, 1, 4096, 4096, "R2T 1");
      answer_in_order(id, 4096, 4096);
      expect_quiet(300, "R2T 0 unanswered");
      send_r2t_snack(id, 0, 1, HDR_DISCARD, "SNACK for R2T 0");
      expect_r2t(id, TXW_R2T, 0, 0, 4096, "R2T 0 again");
      expect_quiet(100, "after the resend");
      answer_in_order(id, 0, 4096);
      expect_r2t(id, TXW_R2T, 2, 8192, 4096, "R2T 2");
      expect_r2t(id, TXW_R2T, 3, 12288, 4096, "R2T 3");
      send_r2t_snack(id, 2, 0, HDR_DISCARD, "SNACK for R2T 2 onward");
      expect_r2t(id, TXW_R2T, 2, 8192, 4096, "R2T 2 again");
      expect_r2t(id, TXW_R2T, 3, 12288, 4096, "R2T 3 again");
      send_r2t_snack(id, 1, 1, HDR_PROTOCOL_ERROR, "SNACK for R2T 1, which has left");
      send_r2t_snack(id, 3, 2, HDR_PROTOCOL_ERROR, "SNACK for R2T 3 and 4");
      answer_in_order(id, 12288, 4096);
      expect_quiet(100, "R2T 2 unanswered");
      send_r2t_snack(id, 2, 1, HDR_DISCARD, "SNACK for R2T 2 after R2T 3 arrived");
      expect_r2t(id, TXW_R2T, 2, 8192, 4096, "R2T 2 once more");
      answer_in_order(id, 8192, 4096);
      expect_status(id, ScsiGood, 0, "WRITE of the window run");
      $display("[%0d] r2t_window: ERL %0d WRITE completed", cycle, erl);
    end
  endtask

  // Unsolicited data that the keys forbid: the data limit refuses it, and nothing counts twice
  task automatic run_unsolicited();
    int unsigned id;
    int unsigned retry;
    hdr_rsp_t response;
    setup_directed(0, 1'b1, 1'b0, 4096, 4096, 1, 1'b1, 1'b1);

    // ImmediateData=No: a WRITE with immediate data is refused and sent again without it
    id = make_write(8, 512);
    send_hdr(command_hdr(commands[id]), response);
    if (response.verdict != HDR_ACCEPT || response.data_limit != '0) begin
      fail($sformatf("immediate data under ImmediateData=No: verdict %0d limit %0d",
                     response.verdict, response.data_limit));
    end
    send_end('{kind: HDR_COMMAND, conn: '0, task_index: response.task_index,
             task_valid: names_entry(response), commit: 1'b0, final_flag: 1'b1, exp_stat_sn: '0, offset: '0, length: '0, data_sn: '0, ping: 1'b0, itt: '0});
    commands[id].finished = 1'b1;
    finished++;
    retry = make_write(8, 0);
    commands[retry].cmd_sn = commands[id].cmd_sn;
    repeat (50) @(posedge clk);
    start_write(retry);
    expect_r2t(retry, TXW_R2T, 0, 0, 4096, "retry without immediate data");
    answer_in_order(retry, 0, 4096);
    expect_status(retry, ScsiGood, 0, "retry");

    // The same for a SCSI command with the W bit that goes to firmware
    begin
      hdr_req_t request;
      id = new_command(0, CMD_OTHER, next_cmd_sn[0]);
      commands[id].conn = 0;
      commands[id].immediate_len = 512;
      request = command_hdr(commands[id]);
      request.bhs[15:8] = 8'hA0;
      send_hdr(request, response);
      if (response.verdict != HDR_TO_FIRMWARE || response.data_limit != '0) begin
        fail($sformatf("immediate data of a firmware WRITE under ImmediateData=No: verdict %0d limit %0d",
                       response.verdict, response.data_limit));
      end
      send_end('{kind: HDR_COMMAND, conn: '0, task_index: response.task_index,
               task_valid: names_entry(response), commit: 1'b0, final_flag: 1'b1, exp_stat_sn: '0, offset: '0, length: '0, data_sn: '0, ping: 1'b0, itt: '0});
      commands[id].finished = 1'b1;
      finished++;
    end

    // InitialR2T=Yes: unsolicited Data-Out is refused
    id = make_write(8, 0);
    start_write(id);
    data_out(id, 0, 512, 0, 1'b0, 1'b0, 1'b1, response);
    if (response.verdict != HDR_PROTOCOL_ERROR) fail("unsolicited Data-Out under InitialR2T=Yes taken");
    expect_r2t(id, TXW_R2T, 0, 0, 4096, "R2T after a refused unsolicited Data-Out");
    answer_in_order(id, 0, 4096);
    expect_status(id, ScsiGood, 0, "WRITE after a refused unsolicited Data-Out");

    // ImmediateData=Yes, FirstBurstLength 1024: immediate data beyond it is refused
    set_keys(0, 1'b1, 1'b1, 1024, 4096, 1, 1'b1, 1'b1);
    id = make_write(8, 1536);
    send_hdr(command_hdr(commands[id]), response);
    if (response.verdict != HDR_ACCEPT || response.data_limit != '0) begin
      fail($sformatf("immediate data beyond FirstBurstLength: verdict %0d limit %0d",
                     response.verdict, response.data_limit));
    end
    send_end('{kind: HDR_COMMAND, conn: '0, task_index: response.task_index,
             task_valid: names_entry(response), commit: 1'b0, final_flag: 1'b1, exp_stat_sn: '0, offset: '0, length: '0, data_sn: '0, ping: 1'b0, itt: '0});
    commands[id].finished = 1'b1;
    finished++;
    retry = make_write(8, 1024);
    commands[retry].cmd_sn = commands[id].cmd_sn;
    repeat (50) @(posedge clk);
    start_write(retry);
    expect_r2t(retry, TXW_R2T, 0, 1024, 3072, "R2T after the immediate data");
    answer_in_order(retry, 1024, 3072);
    expect_status(retry, ScsiGood, 0, "WRITE with FirstBurstLength of immediate data");

    // InitialR2T=No: unsolicited Data-Out may not pass FirstBurstLength
    set_keys(0, 1'b0, 1'b1, 1024, 4096, 1, 1'b1, 1'b1);
    id = make_write(8, 512);
    start_write(id);
    data_out(id, 512, 1024, 0, 1'b0, 1'b1, 1'b1, response);
    if (response.verdict != HDR_ACCEPT || int'(response.data_limit) != 1024) begin
      fail($sformatf("unsolicited Data-Out past FirstBurstLength: verdict %0d limit %0d",
                     response.verdict, response.data_limit));
    end
    if (commands[id].sent != 512) fail("unsolicited Data-Out past FirstBurstLength placed");
    data_out(id, 512, 512, 0, 1'b0, 1'b1, 1'b1, response);
    if (commands[id].sent != 1024) fail("unsolicited Data-Out within FirstBurstLength refused");
    expect_r2t(id, TXW_R2T, 0, 1024, 3072, "R2T after the unsolicited part");
    answer_in_order(id, 1024, 3072);
    expect_status(id, ScsiGood, 0, "WRITE with unsolicited data");
    $display("[%0d] unsolicited: forbidden immediate and unsolicited data refused", cycle);
  endtask

  // ERL 0: a Data-Out with a data digest error in burst k stops the R2Ts, and the task ends
  // with CHECK CONDITION and sense data once the burst is answered
  task automatic run_digest_erl0();
    int unsigned id;
    hdr_rsp_t response;
    logic [7:0] expected_sense[20];
    setup_directed(0, 1'b1, 1'b0, 1024, 1024, 1, 1'b1, 1'b1);
    expected_sense = '{8'h00, 8'h12, 8'h70, 8'h00, 8'h0B, 8'h00, 8'h00, 8'h00, 8'h00, 8'h0A,
                       8'h00, 8'h00, 8'h00, 8'h00, 8'h47, 8'h05, 8'h00, 8'h00, 8'h00, 8'h00};
    for (int unsigned k = 0; k < 5; k++) begin
      id = make_write(32, 0);
      commands[id].expect_status = ScsiCheckCondition;
      start_write(id);
      for (int unsigned burst = 0; burst < k; burst++) begin
        expect_r2t(id, TXW_R2T, burst, burst * 1024, 1024, "burst before the error");
        answer_in_order(id, burst * 1024, 1024);
      end
      expect_r2t(id, TXW_R2T, k, k * 1024, 1024, "burst with the error");
      data_out(id, k * 1024, 512, 0, 1'b1, 1'b0, 1'b0, response);
      send_digest_error(id, k * 1024, 512);
      expect_quiet(300, "burst not yet answered");
      data_out(id, k * 1024 + 512, 512, 1, 1'b1, 1'b1, 1'b1, response);
      expect_status(id, ScsiCheckCondition, 18, "WRITE with a digest error");
      for (int unsigned index = 0; index < 20; index++) begin
        logic [7:0] value;
        value = mem_read(SenseBase + 40'(commands[id].task_index * 64 + index));
        if (value != expected_sense[index]) begin
          fail($sformatf("sense byte %0d is %0h, expected %0h", index, value,
                         expected_sense[index]));
        end
      end
      expect_quiet(300, "after the CHECK CONDITION");
      if (commands[id].submitted) fail("WRITE with a digest error submitted");
      $display("[%0d] digest_erl0: digest error in burst %0d ended with CHECK CONDITION", cycle,
               k);
    end
  endtask

  // ERL 0: an immediate 8 KiB WRITE whose Data-Out for R2T k fails its data digest. The
  // Data-Out answers the whole burst, so the window empties in the pass of the error, and the
  // task, which is not in the ring, must take the sense path in that pass.
  task automatic run_digest_immediate();
    int unsigned id;
    int unsigned failed_burst;
    int unsigned bursts;
    int unsigned waited;
    hdr_rsp_t response;
    logic [7:0] expected_sense[20];
    failed_burst = 4;
    void'($value$plusargs("burst=%d", failed_burst));
    setup_directed(0, 1'b1, 1'b0, 1024, 1024, 1, 1'b1, 1'b1);
    expected_sense = '{8'h00, 8'h12, 8'h70, 8'h00, 8'h0B, 8'h00, 8'h00, 8'h00, 8'h00, 8'h0A,
                       8'h00, 8'h00, 8'h00, 8'h00, 8'h47, 8'h05, 8'h00, 8'h00, 8'h00, 8'h00};

    // Send the WRITE with the I bit, so CmdSN stays at ExpCmdSN
    id = make_write(16, 0);
    bursts = commands[id].xfer / 1024;
    if (failed_burst >= bursts) fail($sformatf("burst %0d is past the last one", failed_burst));
    commands[id].immediate = 1'b1;
    commands[id].expect_status = ScsiCheckCondition;
    send_command(id);
    data_queue.delete();
    $display("[%0d] digest_immediate: immediate WRITE of %0d bytes on task %0d, digest error on R2T %0d",
             cycle, commands[id].xfer, commands[id].task_index, failed_burst);

    // Answer each R2T with one Data-Out carrying the F bit
    for (int unsigned burst = 0; burst < failed_burst; burst++) begin
      expect_r2t(id, TXW_R2T, burst, burst * 1024, 1024, "burst before the error");
      data_out(id, burst * 1024, 1024, 0, 1'b1, 1'b1, 1'b1, response);
      if (response.verdict != HDR_ACCEPT) fail("solicited Data-Out refused");
    end

    // Fail the digest of the Data-Out of the whole burst
    expect_r2t(id, TXW_R2T, failed_burst, failed_burst * 1024, 1024, "burst with the error");
    data_out(id, failed_burst * 1024, 1024, 0, 1'b1, 1'b1, 1'b0, response);
    send_digest_error(id, failed_burst * 1024, 1024);

    // Expect the sense status and no R2T or submission after it
    expect_status(id, ScsiCheckCondition, 18, "immediate WRITE with a digest error");
    for (int unsigned index = 0; index < 20; index++) begin
      logic [7:0] value;
      value = mem_read(SenseBase + 40'(commands[id].task_index * 64 + index));
      if (value != expected_sense[index]) begin
        fail($sformatf("sense byte %0d is %0h, expected %0h", index, value,
                       expected_sense[index]));
      end
    end
    expect_quiet(300, "after the CHECK CONDITION");
    if (commands[id].submitted) fail("immediate WRITE with a digest error submitted");

    // Check that the borrowed entry is free again and the window is whole
    waited = 0;
    while (live_task.exists(commands[id].task_index)) begin
      @(posedge clk);
      if (++waited > 5000) fail("status of the immediate WRITE never acknowledged");
    end
    check_windows_full(SessCount'(1));
    if (dut.u_free.count != TaskCount) fail("entry of the immediate WRITE not freed");
    $display("[%0d] digest_immediate: digest error on R2T %0d ended with CHECK CONDITION, %0d bytes placed, nothing submitted",
             cycle, failed_burst, commands[id].sent);
  endtask

  // Random WRITEs at ERL 1 with the ordering keys of the seed: bursts shuffled or interleaved as the
  // keys allow, Data-Out that fails its digest, R2Ts that the initiator loses and asks for again
  typedef struct {
    int unsigned id;
    int unsigned offset;
    int unsigned length;
    int unsigned data_sn;
    bit solicited;
    bit final_flag;
  } pdu_t;

  task automatic queue_sequence(ref pdu_t pending[$], input int unsigned id, int unsigned start,
                                int unsigned length, bit solicited, bit pdu_in_order,
                                bit sequence_in_order);
    pdu_t series[$];
    int unsigned position;
    for (int unsigned offset = start; offset < start + length; offset += 512) begin
      series.push_back('{id: id, offset: offset, length: start + length - offset > 512 ? 512 :
                         start + length - offset, data_sn: (offset - start) / 512,
                         solicited: solicited, final_flag: offset + 512 >= start + length});
    end
    if (!pdu_in_order) begin
      for (int index = series.size() - 1; index > 0; index--) begin
        int unsigned other;
        pdu_t swap;
        other = $urandom % (index + 1);
        swap = series[index];
        series[index] = series[other];
        series[other] = swap;
      end
    end
    // Interleave with the sequences already queued, keeping this one's own order
    position = sequence_in_order ? pending.size() : $urandom % (pending.size() + 1);
    foreach (series[index]) begin
      pending.insert(position, series[index]);
      position++;
      if (!sequence_in_order) position += $urandom % (pending.size() - position + 1);
    end
  endtask

  task automatic run_dataout_random();
    pdu_t pending[$];
    int unsigned lost_id[$];
    int unsigned lost_sn[$];
    int unsigned expect_id[$];
    int unsigned expect_offset[$];
    int unsigned expect_length[$];
    int unsigned started;
    int unsigned total;
    int unsigned digests;
    int unsigned snacks;
    int unsigned recoveries;
    longint unsigned idle;
    bit pdu_in_order;
    bit sequence_in_order;
    bit initial_r2t;
    bit immediate_data;
    int unsigned first_burst;
    int unsigned max_burst;
    int unsigned max_outstanding;
    pdu_in_order = $urandom % 2;
    sequence_in_order = $urandom % 2;
    if (seed % 2 == 0) begin
      pdu_in_order = 1'b0;
      sequence_in_order = 1'b0;
    end
    initial_r2t = $urandom % 2;
    immediate_data = $urandom % 2;
    first_burst = 512 * (1 + $urandom % 8);
    max_burst = 512 * (2 + $urandom % 8);
    max_outstanding = 1 + $urandom % 4;
    setup_directed(1, initial_r2t, immediate_data, first_burst, max_burst, max_outstanding,
                   pdu_in_order, sequence_in_order);
    total = commands_per_phase;
    started = 0;
    digests = 0;
    snacks = 0;
    recoveries = 0;
    idle = 0;
    while (finished < total) begin
      int unsigned live;
      live = started - finished;
      if (r2t_log.size() != 0) begin
        tx_work_t work;
        int unsigned id;
        work = r2t_log.pop_front();
        id = id_of(work.task_index, "R2T");
        if (trace) begin
          $display("[%0d] command %0d R2T kind %0d R2TSN %0d offset %0d length %0d", cycle, id,
                   work.kind, work.sn, work.offset, work.length);
        end
        if (work.kind == TXW_RECOVERY_R2T) begin
          int found;
          found = -1;
          foreach (expect_id[index]) begin
            if (expect_id[index] == id && expect_offset[index] == int'(work.offset) &&
                expect_length[index] == int'(work.length)) found = index;
          end
          if (found < 0) begin
            fail($sformatf("recovery R2T for command %0d offset %0d length %0d that no loss asked for",
                           id, work.offset, work.length));
          end
          expect_id.delete(found);
          expect_offset.delete(found);
          expect_length.delete(found);
          recoveries++;
          queue_sequence(pending, id, work.offset, work.length, 1'b1, pdu_in_order,
                         sequence_in_order);
        end else if (!sequence_in_order && chance(5)) begin
          // The initiator loses this R2T and asks for it again later
          lost_id.push_back(id);
          lost_sn.push_back(work.sn);
        end else begin
          queue_sequence(pending, id, work.offset, work.length, 1'b1, pdu_in_order,
                         sequence_in_order);
        end
        idle = 0;
      end else if (live < 3 && started < total) begin
        int unsigned id;
        int unsigned blocks;
        int unsigned immediate_len;
        blocks = 1 + $urandom % 32;
        immediate_len = immediate_data ? $urandom % ((blocks << BlockShift) + 1) : 0;
        if (immediate_len > first_burst) immediate_len = first_burst;
        id = make_write(blocks, immediate_len);
        start_write(id);
        if (commands[id].unsol_end > immediate_len) begin
          queue_sequence(pending, id, immediate_len, commands[id].unsol_end - immediate_len, 1'b0,
                         pdu_in_order, sequence_in_order);
        end
        started++;
        idle = 0;
      end else if (pending.size() != 0) begin
        pdu_t item;
        hdr_rsp_t response;
        item = pending.pop_front();
        if (chance(4)) begin
          data_out(item.id, item.offset, item.length, item.data_sn, item.solicited,
                   item.final_flag, 1'b0, response);
          send_digest_error(item.id, item.offset, item.length);
          expect_id.push_back(item.id);
          expect_offset.push_back(item.offset);
          expect_length.push_back(item.length);
          digests++;
        end else begin
          data_out(item.id, item.offset, item.length, item.data_sn, item.solicited,
                   item.final_flag, 1'b1, response);
        end
        if (response.verdict != HDR_ACCEPT) fail("Data-Out refused in the random run");
        idle = 0;
      end else if (lost_id.size() != 0) begin
        repeat (50) @(posedge clk);
        if (r2t_log.size() == 0) begin
          send_r2t_snack(lost_id[0], lost_sn[0], 1, HDR_DISCARD, "SNACK for a lost R2T");
          void'(lost_id.pop_front());
          void'(lost_sn.pop_front());
          snacks++;
        end
      end else begin
        @(posedge clk);
        if (++idle > 20000) begin
          fail($sformatf("random WRITEs stalled: %0d of %0d finished, %0d recovery R2Ts awaited",
                         finished, total, expect_id.size()));
        end
      end
      while (status_log.size() != 0) begin
        tx_work_t work;
        work = status_log.pop_front();
        if (work.status != ScsiGood) fail("random WRITE ended without GOOD status");
      end
    end
    if (expect_id.size() != 0) fail("a lost Data-Out was never asked for again");
    $display("[%0d] dataout_random: %0d WRITEs, %0d digest errors, %0d recovery R2Ts, %0d R2T SNACKs",
             cycle, total, digests, recoveries, snacks);
    if (digests == 0 || (!sequence_in_order && snacks == 0)) fail("too few losses in the random run");
  endtask

  // ---------------------------------------------------------------------------
  // Window scenarios: first window, session index reuse, quotas above the task table and
  // ExpStatSN pings
  // ---------------------------------------------------------------------------
  // The first window is mirrored as soon as the configuration is written
  task automatic check_first_window(int unsigned s);
    int unsigned full;
    full = params[s].quota > 64 ? 64 : params[s].quota;
    if (!seq_valid[s] || !seq_image[s].valid || seq_image[s].tsih != params[s].tsih) begin
      fail($sformatf("session %0d does not run under TSIH %0d after its configuration", s,
                     params[s].tsih));
    end
    if (seq_image[s].exp_cmd_sn != params[s].initial_cmd_sn ||
        seq_image[s].max_cmd_sn != params[s].initial_cmd_sn + 32'(full) - 1) begin
      fail($sformatf("session %0d ExpCmdSN %0h MaxCmdSN %0h before its first command, expected %0h and %0h",
                     s, seq_image[s].exp_cmd_sn, seq_image[s].max_cmd_sn,
                     params[s].initial_cmd_sn, params[s].initial_cmd_sn + 32'(full) - 1));
    end
    $display("[%0d] setup: session %0d opens CmdSN %0h to %0h before its first command", cycle, s,
             seq_image[s].exp_cmd_sn, seq_image[s].max_cmd_sn);
  endtask

  // Send one window's worth of commands of a session in random order and wait for them
  task automatic run_window_of(int unsigned s, int unsigned count);
    int unsigned ids[$];
    logic [31:0] exp;
    exp = next_cmd_sn[s];
    for (int unsigned k = 0; k < count; k++) begin
      ids.push_back(new_command(s, chance(50) ? CMD_READ : CMD_WRITE, exp + k));
    end
    next_cmd_sn[s] = exp + count;
    shuffle(ids);
    send_list(ids);
    wait_finished("window of commands");
  endtask

  // The first window of every session holds before its first command, and a session index
  // used again under a new TSIH starts a new CmdSN sequence
  task automatic run_setup();
    session_count = 4;
    reset_unit(0);
    for (int unsigned s = 0; s < session_count; s++) check_first_window(s);
    set_quota(2, 100, 32'hFFFF_FFFF - 20);
    check_first_window(2);
    set_quota(3, 64, $urandom);
    check_first_window(3);
    for (int unsigned s = 0; s < session_count; s++) run_window_of(s, params[s].quota > 64 ? 64 :
                                                                   params[s].quota);
    check_windows_full(SessCount'(4'hF));

    // Stop session 1, refuse its commands, then reuse the index with another initial CmdSN
    cfg_store[1].valid = 1'b0;
    configure(1);
    send_probe(1, next_cmd_sn[1], "a command of a stopped session");
    set_quota(1, 12, next_cmd_sn[1] + 32'h4000_0000);
    check_first_window(1);
    run_window_of(1, 12);
    run_window_of(0, params[0].quota);
    check_windows_full(SessCount'(4'hF));
    $display("[%0d] setup: session 1 reused with CmdSN from %0h", cycle, params[1].initial_cmd_sn);
  endtask

  // Eight sessions of quota 64 share 256 entries. Every command the initiator may send by the
  // MaxCmdSN it has seen gets an entry at once, although WRITE data waits for R2Ts. Each
  // session numbers its ITTs from 0 as initiators do, so the same ITTs are live in several
  // sessions at once, and the image checks keyed by ITT skip these commands.
  task automatic run_oversubscribed();
    int unsigned total;
    int unsigned queued[SessCount];
    int unsigned sum;
    longint unsigned idle;
    session_count = 8;
    reset_unit(0);
    for (int unsigned s = 0; s < session_count; s++) begin
      params[s].initial_r2t = 1'b1;
      params[s].immediate_data = 1'b0;
      cfg_store[s].initial_r2t = 1'b1;
      cfg_store[s].immediate_data = 1'b0;
      set_quota(s, 64, $urandom);
      queued[s] = 0;
    end
    total = 0;
    idle = 0;
    while (total < 80 * session_count || finished != created || live_task.size() != 0) begin
      int unsigned s;
      s = $urandom % session_count;
      if (data_queue.size() != 0 && chance(20)) begin
        send_data_out();
        idle = 0;
      end else if (queued[s] < 80 && $signed(next_cmd_sn[s] - window_max(s)) <= 0) begin
        int unsigned id;
        id = new_command(s, chance(50) ? CMD_READ : CMD_WRITE, next_cmd_sn[s]);
        commands[id].itt = 32'(queued[s]);
        next_cmd_sn[s]++;
        queued[s]++;
        total++;
        send_command(id);
        idle = 0;
      end else if (data_queue.size() != 0) begin
        send_data_out();
        idle = 0;
      end else begin
        @(posedge clk);
        if (++idle > 20000) begin
          fail($sformatf("oversubscribed: %0d of %0d finished, %0d live", finished, created,
                         live_task.size()));
        end
      end
    end

    // With every entry free again the open windows, each at most at its share, set aside the whole
    // table but one entry for every session that is not running
    wait_rest();
    for (int unsigned s = 0; s < session_count; s++) begin
      if (seq_image[s].entries_held != 0) fail($sformatf("session %0d still holds entries", s));
    end
    sum = check_share("oversubscribed at rest");
    if (sum != rest_slots()) fail($sformatf("open windows sum to %0d at rest, expected %0d", sum,
                                            rest_slots()));

    // With every free entry set aside, a ping with data and one without are answered from the
    // ping area, and no entry leaves the free list for them
    begin
      int unsigned with_data;
      int unsigned without_data;
      int unsigned discards;
      int unsigned free_before;
      discards = discard_count;
      free_before = dut.u_free.count;
      with_data = new_command(0, CMD_PING, next_cmd_sn[0]);
      commands[with_data].immediate = 1'b1;
      commands[with_data].immediate_len = 16;
      send_command(with_data);
      without_data = new_command(1, CMD_PING, next_cmd_sn[1]);
      commands[without_data].immediate = 1'b1;
      commands[without_data].immediate_len = 0;
      send_command(without_data);
      if (discard_count != discards) fail("a ping was refused with every entry set aside");
      wait_finished("pings with every entry set aside");
      if (dut.u_free.count != free_before) fail("a ping took an entry");
      repeat (200) @(posedge clk);
      while (busy) @(posedge clk);
      sum = check_share("oversubscribed after the pings");
      if (sum != rest_slots()) fail($sformatf("open windows sum to %0d after the pings", sum));
      $display("[%0d] oversubscribed: pings with and without data answered from the ping area",
               cycle);
    end
    $display("[%0d] oversubscribed: %0d commands of %0d sessions finished, windows sum to %0d",
             cycle, finished, session_count, sum);
  endtask

  task automatic wait_rest();
    repeat (200) @(posedge clk);
    while (busy) @(posedge clk);
  endtask

  // Check that no session holds more open slots than its share of the table, and return their sum
  function automatic int unsigned check_share(string what);
    int unsigned share;
    int unsigned sum;
    share = TaskCount / session_count;
    if (share > 64) share = 64;
    sum = 0;
    for (int unsigned s = 0; s < session_count; s++) begin
      if (seq_image[s].window_reserved > share) begin
        fail($sformatf("%s: session %0d holds %0d open slots, its share is %0d", what, s,
                       seq_image[s].window_reserved, share));
      end
      sum += seq_image[s].window_reserved;
      $display("[%0d] %s: session %0d holds %0d open slots and %0d entries", cycle, what, s,
               seq_image[s].window_reserved, seq_image[s].entries_held);
    end
    $display("[%0d] %s: open slots sum to %0d, share %0d", cycle, what, sum, share);
    return sum;
  endfunction

  // Run a number of commands on each of a range of sessions, each sent once the MaxCmdSN the
  // initiator has seen allows it
  task automatic run_sessions(int unsigned first, int unsigned last, int unsigned count,
                              string what);
    int unsigned queued[SessCount];
    int unsigned total;
    longint unsigned idle;
    foreach (queued[s]) queued[s] = 0;
    total = 0;
    idle = 0;
    while (total < count * (last - first) || finished != created || live_task.size() != 0) begin
      int unsigned s;
      s = first + $urandom % (last - first);
      if (data_queue.size() != 0 && chance(20)) begin
        send_data_out();
        idle = 0;
      end else if (queued[s] < count && $signed(next_cmd_sn[s] - window_max(s)) <= 0) begin
        int unsigned id;
        id = new_command(s, chance(50) ? CMD_READ : CMD_WRITE, next_cmd_sn[s]);
        commands[id].itt = 32'(queued[s]);
        next_cmd_sn[s]++;
        queued[s]++;
        total++;
        send_command(id);
        idle = 0;
      end else if (data_queue.size() != 0) begin
        send_data_out();
        idle = 0;
      end else begin
        @(posedge clk);
        if (++idle > 20000) begin
          fail($sformatf("%s: %0d of %0d finished, %0d live, %0d of %0d sent", what, finished,
                         created, live_task.size(), total, count * (last - first)));
        end
      end
    end
    $display("[%0d] %s: %0d commands on sessions %0d to %0d finished", cycle, what, total, first,
             last - 1);
  endtask

  // Eight sessions of quota 64, whose quotas add up past the table, so each may set aside at most
  // 32 open slots. Sessions 0 to 3 run 80 commands each and then stop sending, which leaves them
  // at most their share, and sessions 4 to 7 then run 80 commands each.
  task automatic run_share();
    session_count = 8;
    reset_unit(0);
    for (int unsigned s = 0; s < session_count; s++) begin
      params[s].initial_r2t = 1'b1;
      params[s].immediate_data = 1'b0;
      cfg_store[s].initial_r2t = 1'b1;
      cfg_store[s].immediate_data = 1'b0;
      set_quota(s, 64, $urandom);
    end
    run_sessions(0, 4, 80, "share, sessions 0 to 3");
    wait_rest();
    void'(check_share("share, sessions 0 to 3 idle"));
    run_sessions(4, 8, 80, "share, sessions 4 to 7");
    wait_rest();
    if (check_share("share, all idle") != rest_slots()) fail("open slots at rest leave entries spare");
  endtask

  // Open slots that the running sessions may hold at rest, one entry kept back for every session
  // that is not running
  function automatic int unsigned rest_slots();
    return TaskCount - (SessCount - session_count);
  endfunction

  // Start a session while the others keep their windows open and stay idle
  task automatic start_late(int unsigned s, int unsigned like, string what);
    params[s] = params[like];
    params[s].tsih = 16'(100 * s);
    cfg_store[s] = cfg_store[like];
    set_quota(s, 64, $urandom);
    session_count = s + 1;
    wait_rest();
    if (seq_image[s].window_reserved == 0) fail($sformatf("%s: session %0d starts with no open slot",
                                                          what, s));
    $display("[%0d] %s: session %0d starts with %0d open slots", cycle, what, s,
             seq_image[s].window_reserved);
  endtask

  // Four sessions of quota 64 run and go idle with their windows open. Sessions 4 and 5 then start
  // one after the other, and each must get an open slot and run its commands one after another.
  task automatic run_share_late();
    int unsigned sum;
    session_count = 4;
    reset_unit(0);
    for (int unsigned s = 0; s < session_count; s++) begin
      params[s].initial_r2t = 1'b1;
      params[s].immediate_data = 1'b0;
      cfg_store[s].initial_r2t = 1'b1;
      cfg_store[s].immediate_data = 1'b0;
      set_quota(s, 64, $urandom);
    end
    run_sessions(0, 4, 80, "share_late, sessions 0 to 3");
    wait_rest();
    sum = check_share("share_late, sessions 0 to 3 idle");
    if (sum > rest_slots()) fail($sformatf("open slots sum to %0d, at most %0d expected", sum,
                                           rest_slots()));

    // Start the late sessions one at a time
    start_late(4, 1, "share_late");
    run_sessions(4, 5, 16, "share_late, session 4");
    wait_rest();
    start_late(5, 2, "share_late");
    run_sessions(5, 6, 16, "share_late, session 5");
    wait_rest();
    sum = 0;
    for (int unsigned s = 0; s < session_count; s++) sum += seq_image[s].window_reserved;
    $display("[%0d] share_late: open slots of %0d sessions sum to %0d", cycle, session_count, sum);
    if (sum > rest_slots()) fail($sformatf("open slots sum to %0d, at most %0d expected", sum,
                                           rest_slots()));
  endtask

  // ERL 1. Session 0 keeps half its window open while its 32 READs wait only on ExpStatSN, and
  // sessions 1 to 3 set aside the rest of the table but the entries kept back for the sessions
  // that are not running. Session 4 then starts with only its own kept-back entry, so the block
  // must ping session 0's connections although that window is open.
  task automatic run_share_ping();
    int unsigned ids[$];
    int unsigned pings_before;
    longint unsigned waited;
    session_count = 4;
    reset_unit(0);
    cfg_store[0].erl = 2'd1;
    for (int unsigned s = 0; s < session_count; s++) begin
      set_quota(s, s < 3 ? 64 : rest_slots() - 3 * 64, $urandom);
    end
    for (int unsigned k = 0; k < 32; k++) ids.push_back(new_command(0, CMD_READ, next_cmd_sn[0] + k));
    next_cmd_sn[0] += 32;
    send_list(ids);
    wait_finished("share_ping, session 0");
    foreach (ids[index]) wait_retained(ids[index]);
    wait_rest();
    if (seq_image[0].window_reserved == 0) fail("session 0 has no open slot left");
    $display("[%0d] share_ping: session 0 holds %0d entries with %0d slots open", cycle,
             seq_image[0].entries_held, seq_image[0].window_reserved);

    // Start session 4 short of entries, with no more than its own kept-back entry
    pings_before = pings.size();
    params[4] = params[1];
    params[4].tsih = 16'(400);
    cfg_store[4] = cfg_store[1];
    set_quota(4, 64, $urandom);
    session_count = 5;
    if (seq_image[4].window_reserved > 1) begin
      fail($sformatf("session 4 started with %0d open slots", seq_image[4].window_reserved));
    end
    waited = 0;
    while (pings.size() == pings_before) begin
      @(posedge clk);
      if (++waited > 20000) fail("share_ping: no ping while session 4 is short of entries");
    end
    for (int unsigned index = pings_before; index < pings.size(); index++) begin
      if (pings[index].conn >= 4) fail($sformatf("ping on connection %0d", pings[index].conn));
    end
    $display("[%0d] share_ping: ping on connection %0d after %0d cycles", cycle,
             pings[pings_before].conn, waited);

    // Answer on every connection of session 0, and session 4 gets its window
    for (int unsigned conn = 0; conn < 4; conn++) acknowledge_status(conn);
    waited = 0;
    while (seq_image[4].window_reserved <= 1) begin
      @(posedge clk);
      if (++waited > 20000) fail("share_ping: session 4 gets no open slot after the answers");
    end
    run_window_of(4, seq_image[4].window_reserved);
    $display("[%0d] share_ping: session 4 ran %0d commands", cycle, finished - 32);
  endtask

  // ERL 1. Four sessions of quota 64 open their windows, and session 3 stays below its quota
  // only because of the entries kept back for the sessions that are not running. Session 0 then
  // holds 32 READs whose statuses wait only on ExpStatSN with its window open, and no connection
  // may be pinged, because no session is short of entries that ExpStatSN could return.
  task automatic run_share_quiet();
    int unsigned ids[$];
    int unsigned pings_before;
    int unsigned sum;
    session_count = 4;
    reset_unit(0);
    cfg_store[0].erl = 2'd1;
    for (int unsigned s = 0; s < session_count; s++) set_quota(s, 64, $urandom);
    wait_rest();
    sum = 0;
    for (int unsigned s = 0; s < session_count; s++) sum += seq_image[s].window_reserved;
    if (sum != rest_slots() || seq_image[3].window_reserved >= 64) begin
      fail($sformatf("share_quiet: windows sum to %0d with %0d on session 3", sum,
                     seq_image[3].window_reserved));
    end
    $display("[%0d] share_quiet: session 3 holds %0d open slots, short only of kept-back entries",
             cycle, seq_image[3].window_reserved);

    pings_before = pings.size();
    for (int unsigned k = 0; k < 32; k++) ids.push_back(new_command(0, CMD_READ, next_cmd_sn[0] + k));
    next_cmd_sn[0] += 32;
    send_list(ids);
    wait_finished("share_quiet, session 0");
    foreach (ids[index]) wait_retained(ids[index]);
    repeat (20000) @(posedge clk);
    if (pings.size() != pings_before) begin
      fail($sformatf("share_quiet: %0d pings, the first on connection %0d", pings.size() - pings_before,
                     pings[pings_before].conn));
    end
    $display("[%0d] share_quiet: no ping while session 0 holds %0d entries with %0d slots open", cycle,
             seq_image[0].entries_held, seq_image[0].window_reserved);

    // Answer on every connection of session 0, and the windows open to the table again
    for (int unsigned conn = 0; conn < 4; conn++) acknowledge_status(conn);
    wait_rest();
    sum = 0;
    for (int unsigned s = 0; s < session_count; s++) sum += seq_image[s].window_reserved;
    $display("[%0d] share_quiet: open slots sum to %0d at rest", cycle, sum);
    if (sum != rest_slots()) fail($sformatf("open slots sum to %0d, %0d expected", sum, rest_slots()));
  endtask

  // Wait for the next ExpStatSN ping and check its connection
  task automatic expect_ping(int unsigned conn, longint unsigned limit, string what,
                             int seen = -1);
    longint unsigned begun;
    begun = cycle;
    if (seen < 0) seen = pings.size();
    while (pings.size() == seen) begin
      @(posedge clk);
      if (cycle - begun > limit) fail($sformatf("%s: no ping within %0d cycles", what, limit));
    end
    if (pings[seen].conn != conn) begin
      fail($sformatf("%s: ping on connection %0d, expected %0d", what, pings[seen].conn, conn));
    end
    $display("[%0d] ping: %s on connection %0d", cycle, what, conn);
  endtask

  task automatic expect_no_ping(longint unsigned span, string what);
    int unsigned seen;
    seen = pings.size();
    repeat (span) @(posedge clk);
    if (pings.size() != seen) begin
      fail($sformatf("%s: ping on connection %0d", what, pings[seen].conn));
    end
  endtask

  // Wait until a command's status has been sent and acknowledged by TCP
  task automatic wait_retained(int unsigned id);
    longint unsigned waited;
    waited = 0;
    while (!commands[id].credited || done_jobs.size() != 0) begin
      @(posedge clk);
      if (++waited > 20000) fail($sformatf("command %0d status not acknowledged", id));
    end
  endtask

  // Send an immediate ping and check whether it was taken
  task automatic area_ping(int unsigned conn, int unsigned length, bit taken, string what,
                           bit exp_given = 1'b0, logic [31:0] exp_stat_sn = '0);
    int unsigned id;
    int unsigned refused;
    int unsigned free_before;
    refused = ping_refused_count;
    free_before = dut.u_free.count;
    id = new_command(0, CMD_PING, next_cmd_sn[0]);
    commands[id].immediate = 1'b1;
    commands[id].immediate_len = length;
    commands[id].conn = conn;
    commands[id].exp_given = exp_given;
    commands[id].exp_stat_sn = exp_stat_sn;
    send_command(id);
    if (length <= PingAreaBytes && dut.u_free.count != free_before) fail($sformatf("%s: took an entry", what));
    if ((ping_refused_count == refused) != taken) begin
      fail($sformatf("%s: %s", what, taken ? "refused" : "taken while the ping area is busy"));
    end
    wait_finished(what);
    while (done_jobs.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    last_ping = id;
    if (taken) $display("[%0d] ping_area: %s, answered", cycle, what);
    else $display("[%0d] ping_area: %s, refused", cycle, what);
  endtask

  // ERL 0: immediate pings of up to 16 KiB take no entry. One with data holds its connection's
  // ping area until ExpStatSN passes the StatSN of its echo, and a larger one borrows an entry.
  task automatic run_ping_area();
    int unsigned first;
    int unsigned echoes;
    session_count = 1;
    reset_unit(0);
    cfg_store[0].erl = 2'd0;
    set_quota(0, 4, next_cmd_sn[0]);

    area_ping(0, 0, 1'b1, "ping without data");
    area_ping(0, 4096, 1'b1, "ping with 4096 bytes");
    first = last_ping;
    area_ping(0, 100, 1'b0, "ping with data, ExpStatSN at the echo's StatSN", 1'b1,
              commands[first].stat_sn);
    area_ping(1, 100, 1'b1, "ping with data on another connection", 1'b1,
              commands[first].stat_sn);
    area_ping(0, 0, 1'b1, "ping without data while the area is busy", 1'b1,
              commands[first].stat_sn);
    area_ping(0, PingAreaBytes, 1'b1, "ping of 16 KiB, ExpStatSN past the echo", 1'b1,
              commands[first].stat_sn + 1);

    // A ping whose data fails its digest frees the area without an echo
    digest_percent = 100;
    area_ping(2, 300, 1'b1, "ping with a data digest error");
    digest_percent = 0;
    area_ping(2, 300, 1'b1, "ping after the digest error, ExpStatSN 0", 1'b1, '0);
    area_ping(2, 300, 1'b0, "next ping, ExpStatSN 0", 1'b1, '0);

    // A ping beyond the ping area borrows an entry and is echoed from its task buffer
    echoes = buffer_echo_count;
    area_ping(3, PingAreaBytes + 1, 1'b1, "ping of 16 KiB and one byte");
    if (buffer_echo_count != echoes + 1) fail("the ping beyond 16 KiB was not echoed from its buffer");
    check_windows_full(SessCount'(1));
    $display("[%0d] ping_area: %0d pings answered, %0d refused", cycle, ping_area_count,
             ping_refused_count);
  endtask

  // ERL 1: pings go to each connection whose entries wait only on its ExpStatSN, and are sent
  // again after a status on it or after the ping timer
  task automatic run_ping();
    int unsigned read_a;
    int unsigned write_b;
    int unsigned read_c;
    int unsigned echo;
    int unsigned reopened;
    int unsigned pings_before;
    session_count = 1;
    reset_unit(0);
    params[0].initial_r2t = 1'b1;
    params[0].immediate_data = 1'b0;
    cfg_store[0].erl = 2'd1;
    cfg_store[0].initial_r2t = 1'b1;
    cfg_store[0].immediate_data = 1'b0;
    set_quota(0, 2, next_cmd_sn[0]);
    pings.delete();

    // A READ on connection 0 completes while a later WRITE on connection 1 waits for its data
    read_a = new_command(0, CMD_READ, next_cmd_sn[0]++);
    commands[read_a].conn = 0;
    send_command(read_a);
    write_b = new_command(0, CMD_WRITE, next_cmd_sn[0]++);
    commands[write_b].conn = 1;
    send_command(write_b);
    wait_retained(read_a);
    expect_ping(0, 2000, "closed window, READ status held on connection 0");
    expect_no_ping(5000, "one ping outstanding on connection 0 and none owed on connection 1");
    reopened = nop_window_count;
    acknowledge_status(0);
    if (nop_window_count == reopened) fail("no NOP-In with the new MaxCmdSN after the answer");
    while (data_queue.size() != 0) send_data_out();
    wait_finished("ping case 1");
    acknowledge_status(1);
    check_windows_full(SessCount'(1));

    // Quota 1 on connection 2: the answer to the first ping still holds the READ's StatSN
    set_quota(0, 1, next_cmd_sn[0]);
    read_c = new_command(0, CMD_READ, next_cmd_sn[0]++);
    commands[read_c].conn = 2;
    send_command(read_c);
    wait_retained(read_c);
    expect_ping(2, 2000, "closed window, READ status held on connection 2");
    send_end('{kind: HDR_DATA_OUT, conn: conn_t'(2), task_index: '0, task_valid: 1'b0, commit: 1'b0,
             final_flag: 1'b0, exp_stat_sn: commands[read_c].stat_sn, offset: '0, length: '0,
             data_sn: '0, ping: 1'b0, itt: '0});
    expect_no_ping(60000, "answer with the old ExpStatSN, before the ping timer");
    expect_ping(2, 72000, "ping timer after an answer with the old ExpStatSN");
    if (pings[pings.size()-1].cycle - pings[pings.size()-2].cycle < 65536 ||
        pings[pings.size()-1].cycle - pings[pings.size()-2].cycle > 131072 + 16) begin
      fail($sformatf("timed ping %0d cycles after the last one",
                     pings[pings.size()-1].cycle - pings[pings.size()-2].cycle));
    end

    // An immediate ping's echo is a status sent after the last ping. Its ExpStatSN does not pass
    // the READ, so the window stays closed and the block pings again at once.
    pings_before = pings.size();
    echo = new_command(0, CMD_PING, next_cmd_sn[0]);
    commands[echo].immediate = 1'b1;
    commands[echo].immediate_len = 40;
    commands[echo].conn = 2;
    commands[echo].exp_given = 1'b1;
    commands[echo].exp_stat_sn = commands[read_c].stat_sn;
    send_command(echo);
    expect_ping(2, 5000, "status sent after the last ping", pings_before);
    reopened = nop_window_count;
    acknowledge_status(2);
    if (nop_window_count == reopened) fail("no NOP-In with the new MaxCmdSN after the last answer");
    wait_finished("ping case 2");
    check_windows_full(SessCount'(1));
    $display("[%0d] ping: %0d ExpStatSN pings, %0d window NOP-Ins", cycle, pings.size(),
             nop_window_count);
  endtask

  // Send a header and leave its answer in the queue
  task automatic push_hdr(hdr_req_t request);
    hdr_req.valid <= 1'b1;
    hdr_req.data  <= request;
    do @(posedge clk); while (!(hdr_req.valid && hdr_req.ready));
    hdr_req.valid <= 1'b0;
  endtask

  // Take the next header answer, stalling it at random
  task automatic take_rsp(output hdr_rsp_t response);
    int unsigned waited;
    hdr_rsp.ready <= 1'b1;
    waited = 0;
    forever begin
      @(posedge clk);
      if (hdr_rsp.valid && hdr_rsp.ready) begin
        response = hdr_rsp.data;
        break;
      end
      hdr_rsp.ready <= !chance(stall_percent);
      waited++;
      header_waited = waited;
      if (waited > 5000) fail("no header response");
    end
    hdr_rsp.ready <= 1'b0;
  endtask

  // Create an immediate ping on a connection
  function automatic int unsigned new_ping(int unsigned s, int unsigned conn, int unsigned length);
    int unsigned id;
    id = new_command(s, CMD_PING, next_cmd_sn[s]);
    commands[id].immediate = 1'b1;
    commands[id].immediate_len = length;
    commands[id].conn = conn;
    commands[id].exp_given = 1'b1;
    commands[id].exp_stat_sn = stat_counter;
    return id;
  endfunction

  // End a ping that names no entry, as pdurx ends one
  task automatic send_ping_end(int unsigned id, logic commit, logic ping);
    send_end('{kind: HDR_NON_SCSI, conn: conn_t'(commands[id].conn), task_index: '0, task_valid: 1'b0,
             commit: commit, final_flag: 1'b1, exp_stat_sn: commands[id].exp_stat_sn, offset: '0,
             length: offset_t'(commands[id].immediate_len), data_sn: 32'(OP_NOP_OUT), ping: ping,
             itt: commands[id].itt});
  endtask

  // End a ping that was answered from the ping area
  task automatic end_area_ping(int unsigned id);
    ping_echo_due.push_back(id);
    send_ping_end(id, 1'b1, 1'b1);
  endtask

  task automatic send_refused_end(int unsigned id);
    send_ping_end(id, 1'b0, 1'b0);
    $display("[%0d] refused_end: end of the refused ping sent", cycle);
  endtask

  // A ping refused with HDR_TOO_MANY_IMMEDIATE ends as pdurx ends a refused PDU: ping flag clear,
  // commit clear and the task index of the answer. Its end is queued while the engine's work
  // queue is full, and a READ on the same connection follows it. The READ takes task 0, the first
  // entry after reset. It must still be answered, run and complete once the queue drains. With
  // end_first the end is sent before the queue fills, as a control.
  task automatic run_refused_end(bit end_first);
    int unsigned first;
    int unsigned refused;
    int unsigned lead;
    int unsigned fillers[$];
    int unsigned read;
    hdr_rsp_t response;
    session_count = 2;
    reset_unit(0);
    cfg_store[0].erl = 2'd0;
    set_quota(0, 4, next_cmd_sn[0]);

    // Make connection 0's ping area busy with an echo its ExpStatSN has not passed
    area_ping(0, 4096, 1'b1, "ping with 4096 bytes");
    first = last_ping;
    refused = new_ping(0, 0, 100);
    commands[refused].exp_stat_sn = commands[first].stat_sn;
    send_hdr(command_hdr(commands[refused]), response);
    if (response.verdict != HDR_TOO_MANY_IMMEDIATE || response.task_index != '0) begin
      fail($sformatf("refused_end: ping on a busy area answered %0d with task %0d", response.verdict,
                     response.task_index));
    end
    commands[refused].finished = 1'b1;
    finished++;
    $display("[%0d] refused_end: ping on connection 0 refused", cycle);

    // Answer a ping with data on connection 1 and pings without data on connections 2 to 5
    lead = new_ping(0, 1, 64);
    for (int unsigned conn = 2; conn <= 5; conn++) fillers.push_back(new_ping(conn / 4, conn, 0));
    send_hdr(command_hdr(commands[lead]), response);
    if (response.verdict != HDR_PING) fail("refused_end: ping on connection 1 not answered");
    ping_busy[1] = 1'b1;
    ping_owner[1] = int'(lead);
    ping_echoed[1] = 1'b0;
    foreach (fillers[index]) begin
      send_hdr(command_hdr(commands[fillers[index]]), response);
      if (response.verdict != HDR_PING) fail("refused_end: ping without data not answered");
    end

    // Echo the ping with data, whose StatSN report is the last event the engine picks
    $display("[%0d] refused_end: pings on connections 1 to 5 answered", cycle);
    end_area_ping(lead);
    while (!ping_echoed[1] || done_jobs.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    $display("[%0d] refused_end: echo on connection 1 reported", cycle);

    // Fill the work queue with echoes, then queue the refused ping's end and the READ
    if (end_first) send_refused_end(refused);
    work_hold = 1'b1;
    foreach (fillers[index]) begin
      end_area_ping(fillers[index]);
      @(posedge clk);
    end
    repeat (50) @(posedge clk);
    $display("[%0d] refused_end: echoes wait for tx_work", cycle);
    if (!end_first) send_refused_end(refused);
    read = new_command(0, CMD_READ, next_cmd_sn[0]++);
    commands[read].conn = 0;
    push_hdr(command_hdr(commands[read]));
    repeat (200) @(posedge clk);
    $display("[%0d] refused_end: READ queued behind the echoes", cycle);
    work_hold = 1'b0;

    // Run the READ as usual
    take_rsp(response);
    if (response.verdict != HDR_ACCEPT || response.conn != conn_t'(0)) begin
      fail($sformatf("refused_end: READ answered %0d on connection %0d", response.verdict,
                     response.conn));
    end
    if (response.task_index != '0) begin
      fail($sformatf("refused_end: READ took task %0d, the run needs task 0", response.task_index));
    end
    live_task[response.task_index] = read;
    commands[read].task_index = response.task_index;
    send_end('{kind: command_hdr(commands[read]).kind, conn: conn_t'(0),
             task_index: response.task_index, task_valid: names_entry(response), commit: 1'b1,
             final_flag: 1'b1, exp_stat_sn: '0, offset: '0, length: '0, data_sn: '0, ping: 1'b0,
             itt: '0});
    wait_finished("refused_end, READ after the refused ping's end");
    check_windows_full(SessCount'(1));
    $display("[%0d] refused_end: READ on task 0 completed", cycle);
  endtask

  // Send the header of an immediate ping beyond 16 KiB, which borrows an entry, and keep its end
  // back. Return whether it was taken.
  task automatic hold_immediate(int unsigned s, int unsigned conn, ref int unsigned held[$]);
    int unsigned id;
    hdr_rsp_t response;
    id = new_command(s, CMD_PING, next_cmd_sn[s]);
    commands[id].immediate = 1'b1;
    commands[id].immediate_len = PingAreaBytes + 1;
    commands[id].conn = conn;
    send_hdr(command_hdr(commands[id]), response);
    if (response.verdict == HDR_TOO_MANY_IMMEDIATE) begin
      commands[id].finished = 1'b1;
      finished++;
      discard_count++;
      return;
    end
    if (response.verdict != HDR_ACCEPT) begin
      fail($sformatf("immediate request on connection %0d: verdict %0d", conn, response.verdict));
    end
    if (live_task.exists(response.task_index)) fail($sformatf("task %0d allocated twice",
                                                               response.task_index));
    live_task[response.task_index] = id;
    commands[id].task_index = response.task_index;
    held.push_back(id);
  endtask

  // End a held immediate request with a data digest error, which releases its entry
  task automatic release_immediate(int unsigned id);
    live_task.delete(commands[id].task_index);
    send_end('{kind: HDR_NON_SCSI, conn: conn_t'(commands[id].conn),
             task_index: task_t'(commands[id].task_index), task_valid: 1'b1, commit: 1'b0,
             final_flag: 1'b1,
             exp_stat_sn: '0, offset: '0, length: offset_t'(commands[id].immediate_len),
             data_sn: '0, ping: 1'b0, itt: '0});
    // Let the low valid settle before the next end, as in send_recover
    @(posedge clk);
    commands[id].finished = 1'b1;
    finished++;
  endtask

  // Sessions 0 to 3 keep windows open over all entries but four and the 28 kept back for the
  // sessions that are not running. Immediate requests then take only those four, and session 4
  // starts with its kept-back entry.
  task automatic run_share_immediate();
    int unsigned held[$];
    int unsigned sum;
    int unsigned spare;
    session_count = 4;
    reset_unit(0);
    for (int unsigned s = 0; s < session_count; s++) begin
      set_quota(s, s < 3 ? 64 : rest_slots() - 3 * 64 - 4, $urandom);
    end
    wait_rest();
    sum = 0;
    for (int unsigned s = 0; s < session_count; s++) sum += params[s].quota;
    spare = TaskCount - sum - (SessCount - session_count);
    if (check_share("share_immediate at rest") != sum) fail("the windows are not open to their quotas");
    if (dut.u_free.count != TaskCount) fail("entries held at rest");

    // One immediate request on each connection of the four sessions
    for (int unsigned conn = 0; conn < 16; conn++) hold_immediate(conn / 4, conn, held);
    $display("[%0d] share_immediate: %0d of 16 immediate requests took an entry, %0d spare", cycle,
             held.size(), spare);

    // Start session 4 while they hold their entries, then release them and run it
    start_late(4, 1, "share_immediate");
    if (held.size() != spare) begin
      fail($sformatf("%0d immediate requests took an entry, %0d entries were spare", held.size(),
                     spare));
    end
    foreach (held[index]) release_immediate(held[index]);
    wait_rest();
    run_sessions(4, 5, 16, "share_immediate, session 4");
    wait_rest();
    sum = 0;
    for (int unsigned s = 0; s < session_count; s++) sum += seq_image[s].window_reserved;
    $display("[%0d] share_immediate: open slots sum to %0d at rest", cycle, sum);
    if (sum > rest_slots()) fail($sformatf("open slots sum to %0d, at most %0d expected", sum,
                                           rest_slots()));
  endtask

  // Start a new instance of a session and check its first window against the share rule: while
  // the quotas of the running sessions add up past the table, at most 256 over the running count
  task automatic start_with_share(int unsigned s, int unsigned quota, string what);
    int unsigned sum;
    int unsigned share;
    int unsigned expected;
    int unsigned others;
    sum = quota;
    others = 0;
    for (int unsigned other = 0; other < session_count; other++) begin
      if (other != s) begin
        sum += params[other].quota;
        others += seq_image[other].window_reserved;
      end
    end
    share = sum > TaskCount ? TaskCount / session_count : 64;
    if (share > 64) share = 64;
    expected = quota < share ? quota : share;
    if (TaskCount - others - (SessCount - session_count) < expected) begin
      fail($sformatf("%s: too few spare entries for the expected window", what));
    end
    set_quota(s, quota, $urandom);
    if (seq_image[s].max_cmd_sn - seq_image[s].exp_cmd_sn + 1 != 32'(expected)) begin
      fail($sformatf("%s: session %0d of quota %0d starts with %0d open slots, expected %0d", what,
                     s, quota, seq_image[s].max_cmd_sn - seq_image[s].exp_cmd_sn + 1, expected));
    end
    $display("[%0d] %s: session %0d of quota %0d starts with %0d open slots", cycle, what, s,
             quota, expected);
  endtask

  // Four sessions of quota 30 run, and session 4 starts with quota 200, so the quotas add up past
  // the table. New instances of session 4 then bring the sum back within the table and past it
  // again, and each must start with the window that the quotas after the start allow.
  task automatic run_share_replace();
    int unsigned sum;
    session_count = 4;
    reset_unit(0);
    for (int unsigned s = 0; s < session_count; s++) set_quota(s, 30, $urandom);
    wait_rest();
    params[4] = params[1];
    cfg_store[4] = cfg_store[1];
    params[4].tsih = 16'(400);
    session_count = 5;
    start_with_share(4, 200, "share_replace, new session");
    wait_rest();
    start_with_share(4, 64, "share_replace, quota 64 replaces 200");
    run_window_of(4, 64);
    wait_rest();
    start_with_share(4, 200, "share_replace, quota 200 replaces 64");
    run_sessions(0, 5, 20, "share_replace, all sessions");
    wait_rest();
    sum = 0;
    for (int unsigned s = 0; s < session_count; s++) sum += seq_image[s].window_reserved;
    $display("[%0d] share_replace: open slots sum to %0d at rest", cycle, sum);
    if (sum > rest_slots()) fail($sformatf("open slots sum to %0d, at most %0d expected", sum,
                                           rest_slots()));
  endtask

  // Let a held echo report reach the engine and wait until it has been sent
  task automatic release_report(string what);
    if (held_reports.size() == 0) fail($sformatf("%s: no echo report held", what));
    held_reports[0].due = cycle;
    done_jobs.push_back(held_reports.pop_front());
    while (done_jobs.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  task automatic drop_ping_conn(int unsigned conn);
    recover_t message;
    message = '0;
    message.kind = RECOVER_CONN_DOWN;
    message.conn = conn_t'(conn);
    send_recover(message);
    ping_busy[conn] = 1'b0;
    ping_owner[conn] = -1;
    ping_freed_cycle[conn] = cycle;
    repeat (400) @(posedge clk);
    $display("[%0d] ping_stale: connection %0d dropped", cycle, conn);
  endtask

  // The report of an echo's StatSN that comes after its connection dropped and a new ping took the
  // ping area must not free that area for a later ping, whether the new ping's echo has left or
  // its data is still arriving
  task automatic run_ping_stale();
    int unsigned conn;
    int unsigned first;
    int unsigned second;
    int unsigned pending;
    hdr_rsp_t response;
    session_count = 1;
    reset_unit(0);
    cfg_store[0].erl = 2'd0;
    set_quota(0, 4, next_cmd_sn[0]);
    conn = 0;

    // Echo left before the drop, new ping's echo left too
    hold_ping_reports = 1'b1;
    area_ping(conn, 4096, 1'b1, "ping before the drop");
    first = last_ping;
    drop_ping_conn(conn);
    area_ping(conn, 4096, 1'b1, "ping after the drop");
    second = last_ping;
    release_report("report of the echo before the drop");
    area_ping(conn, 100, 1'b0, "ping past the echo before the drop only", 1'b1,
              commands[first].stat_sn + 1);
    hold_ping_reports = 1'b0;
    release_report("report of the echo after the drop");
    area_ping(conn, 100, 1'b1, "ping past the echo after the drop", 1'b1,
              commands[second].stat_sn + 1);

    // Echo left before the drop, new ping's data still arriving
    hold_ping_reports = 1'b1;
    area_ping(conn, 2048, 1'b1, "second ping before a drop", 1'b1, stat_counter);
    first = last_ping;
    drop_ping_conn(conn);
    pending = new_command(0, CMD_PING, next_cmd_sn[0]);
    commands[pending].immediate = 1'b1;
    commands[pending].immediate_len = 1024;
    commands[pending].conn = conn;
    commands[pending].exp_given = 1'b1;
    commands[pending].exp_stat_sn = stat_counter;
    send_hdr(command_hdr(commands[pending]), response);
    if (response.verdict != HDR_PING || response.data_addr != ping_area_addr(conn)) begin
      fail($sformatf("ping after the second drop: verdict %0d at %h", response.verdict,
                     response.data_addr));
    end
    ping_busy[conn] = 1'b1;
    ping_echoed[conn] = 1'b0;
    ping_owner[conn] = int'(pending);
    ping_area_count++;
    hold_ping_reports = 1'b0;
    release_report("report of the echo before the second drop");
    begin
      int unsigned late;
      int unsigned refused;
      refused = ping_refused_count;
      late = new_command(0, CMD_PING, next_cmd_sn[0]);
      commands[late].immediate = 1'b1;
      commands[late].immediate_len = 100;
      commands[late].conn = conn;
      commands[late].exp_given = 1'b1;
      commands[late].exp_stat_sn = commands[first].stat_sn + 1;
      send_command(late);
      if (ping_refused_count == refused) begin
        fail("ping past that echo while the new ping's data arrives: taken while the area is busy");
      end
      $display("[%0d] ping_stale: ping past that echo while the new ping's data arrives, refused",
               cycle);
    end

    // The data of the held ping arrives, and its echo frees the area once ExpStatSN passes it
    ping_echo_due.push_back(pending);
    send_end('{kind: HDR_NON_SCSI, conn: conn_t'(conn), task_index: response.task_index,
             task_valid: 1'b0, commit: 1'b1, final_flag: 1'b1,
             exp_stat_sn: commands[pending].exp_stat_sn,
             offset: '0, length: offset_t'(commands[pending].immediate_len),
             data_sn: 32'(OP_NOP_OUT), ping: 1'b1, itt: commands[pending].itt});
    wait_finished("held ping");
    while (done_jobs.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    area_ping(conn, 100, 1'b1, "ping past the held ping's echo", 1'b1,
              commands[pending].stat_sn + 1);
    run_window_of(0, 4);
    if (stale_report_count != 2) fail($sformatf("%0d stale echo reports, 2 expected",
                                                stale_report_count));
    $display("[%0d] ping_stale: %0d pings answered, %0d refused, %0d stale reports ignored", cycle,
             ping_area_count, ping_refused_count, stale_report_count);
  endtask

  // Raise the quota of a running session under its TSIH, let either an immediate ping or a READ
  // be the first request to carry the new quota, and stop the session. The quotas of the sessions
  // started next then add up to less than the table, so the last of them, whose quota is above its
  // share, must start with a window of its whole quota.
  // Reset under the zero configuration, write the set-up while the unit's clock is stopped, and
  // ring the completion doorbell for one entry of the epoch before the reset. The entry must be
  // read and dropped, so the completion head moves to 1.
  task automatic run_stopped_setup();
    backend_cqe_t entry;
    int unsigned  quiet;
    int unsigned  waited;
    int unsigned  gated_start;
    gate_clock = 1'b1;

    // Reset with the registers at zero
    rst_n <= 1'b0;
    config_written <= 1'b0;
    init_done <= 1'b0;
    backend_ready <= 1'b0;
    repeat (5) @(posedge clk);
    clear_models();
    rst_n <= 1'b1;

    // Wait for the unit's clock to stop
    quiet = 0;
    waited = 0;
    while (quiet < 32) begin
      @(posedge clk);
      quiet = dut_enable ? 0 : quiet + 1;
      if (++waited > 5000) fail("the unit's clock did not stop after the reset");
    end
    $display("[%0d] stopped_setup: clock stopped after the reset", cycle);

    // Write the set-up, which must not wake the unit
    gated_start = gated_cycles;
    config_written <= 1'b1;
    epoch <= 16'd2;
    init_done <= 1'b1;
    backend_ready <= 1'b1;
    repeat (40) @(posedge clk);
    if (gated_cycles - gated_start != 40) fail("the set-up woke the unit, so the case is not reached");
    $display("[%0d] stopped_setup: set-up written with epoch 2 while the clock was stopped", cycle);

    // Complete at index 0 under the old epoch and ring the doorbell
    entry = '0;
    entry.tag.epoch = 16'd1;
    entry.status = ScsiGood;
    write_cqe(entry);
    ring_request = 1'b1;
    waited = 0;
    while (cq_head.data != 16'd1) begin
      @(posedge clk);
      if (++waited > 2000) begin
        fail($sformatf("completion head reads %0d %0d cycles after the doorbell, expected 1",
                       cq_head.data, waited));
      end
    end
    repeat (200) begin
      @(posedge clk);
      if (cq_head.data != 16'd1) fail("completion head moved past the one entry rung");
      if (dut.complete_valid) fail("an entry of the old epoch reached the engine");
    end
    $display("[%0d] stopped_setup: entry of epoch 1 read and dropped in %0d cycles", cycle,
             waited);

    // Run commands through the backend rings from there
    session_count = 2;
    setup_sessions(0);
    for (int unsigned s = 0; s < session_count; s++) configure(s);
    for (int unsigned s = 0; s < session_count; s++) run_window_of(s, params[s].quota);
    if (gated_cycles == 0) fail("the clock was never stopped");
    $display("[%0d] stopped_setup: clock stopped in %0d cycles", cycle, gated_cycles);
  endtask

  task automatic run_quota_change(bit by_ping);
    int unsigned small_count;
    int unsigned small_quota;
    int unsigned big_quota;
    int unsigned big;
    logic [SessCount-1:0] running;
    small_count = SessCount > 5 ? 4 : SessCount - 2;
    small_quota = TaskCount >= 256 ? 8 : 2;
    big_quota = TaskCount >= 256 ? 64 : 20;
    big = small_count + 1;
    session_count = 1;
    reset_unit(0);

    // Raise session 0's quota under its running TSIH
    params[0].quota = 300;
    cfg_store[0].quota = 9'd300;
    if (by_ping) begin
      area_ping(0, 0, 1'b1, "ping without data after the quota change");
    end else begin
      run_window_of(0, 1);
    end
    $display("[%0d] quota_change: session 0 quota raised to 300, first taken by %s", cycle,
             by_ping ? "an immediate ping" : "a READ");

    // Stop session 0
    cfg_store[0].valid = 1'b0;
    configure(0);
    wait_rest();

    // Start the small sessions, then the large one
    running = '0;
    for (int unsigned s = 1; s <= big; s++) begin
      params[s] = params[0];
      params[s].tsih = 16'(100 * s);
      cfg_store[s] = cfg_store[0];
      set_quota(s, s == big ? big_quota : small_quota, $urandom);
      running[s] = 1'b1;
      wait_rest();
    end
    session_count = big + 1;
    $display("[%0d] quota_change: %0d sessions of quota %0d and one of quota %0d run", cycle,
             small_count, small_quota, big_quota);
    check_first_window(big);
    run_window_of(big, big_quota);
    check_windows_full(running);
  endtask


  // ---------------------------------------------------------------------------
  // ITT table: all sessions hold the whole table under ITTs numbered alike, or under ITTs that
  // all fall in one set of a hashed table
  // ---------------------------------------------------------------------------
  localparam int unsigned TableRounds = 3;

  // Set of a key in a hashed table of TaskCount / 2 sets: the remainder of the key (session above
  // ITT), read as a polynomial over GF(2), divided by x^7 + x^3 + 1 (x^4 + x + 1 at the reduced
  // size). The low ITT bits pass unchanged, so an initiator can pick ITTs that meet in one set.
  localparam int unsigned SetWidth = $clog2(TaskCount / 2);

  function automatic int unsigned hashed_set(int unsigned session, logic [31:0] itt);
    logic [SessWidth+31:0] key;
    logic [SetWidth-1:0] taps;
    logic [SetWidth-1:0] remainder;
    taps = SetWidth'(SetWidth == 7 ? 8'b0000_1001 : 8'b0000_0011);
    key = {sess_t'(session), itt};
    remainder = '0;
    for (int bit_index = SessWidth + 31; bit_index >= 0; bit_index--) begin
      remainder = {remainder[SetWidth-2:0], key[bit_index]} ^ (remainder[SetWidth-1] ? taps : '0);
    end
    return int'(remainder);
  endfunction

  // ITTs of each session, in the order the session uses them
  logic [31:0] session_itts[SessCount][$];

  // Number every session's ITTs alike, from 0x00010000 up in the first and last round and by
  // 0x00010000 steps in the round between
  task automatic number_alike(int unsigned per_round);
    for (int unsigned s = 0; s < SessCount; s++) begin
      session_itts[s].delete();
      for (int unsigned n = 0; n < TableRounds * per_round; n++) begin
        session_itts[s].push_back(n / per_round == 1 ? 32'(n) << 16 : 32'h0001_0000 + 32'(n));
      end
    end
  endtask

  // Give every session distinct ITTs that meet in one set
  task automatic number_colliding(int unsigned per_round, int unsigned target);
    for (int unsigned s = 0; s < SessCount; s++) begin
      logic [31:0] candidate;
      session_itts[s].delete();
      candidate = 32'(s);
      while (session_itts[s].size() < TableRounds * per_round) begin
        candidate = candidate + 32'h9E37_79B1;
        if (hashed_set(s, candidate) == target) begin
          session_itts[s].push_back(candidate);
        end
      end
    end
  endtask

  // Report how the ITTs of a round spread over the sets
  function automatic void report_spread(int unsigned ids[$], string what);
    int unsigned per_set[int unsigned];
    int unsigned most;
    most = 0;
    foreach (ids[index]) begin
      int unsigned set;
      set = hashed_set(commands[ids[index]].session, commands[ids[index]].itt);
      per_set[set] = per_set.exists(set) ? per_set[set] + 1 : 1;
      if (per_set[set] > most) most = per_set[set];
    end
    $display("[%0d] %s: %0d ITTs in %0d sets, at most %0d in one", cycle, what, ids.size(),
             per_set.num(), most);
  endfunction

  // Ask for a task under an ITT that no live task of the session holds
  task automatic send_unknown_data_out(int unsigned s, logic [31:0] itt);
    hdr_req_t request;
    hdr_rsp_t response;
    request = '0;
    request.kind = HDR_DATA_OUT;
    request.conn = conn_t'(s * 4);
    request.session = sess_t'(s);
    request.itt = itt;
    request.ttt = ReservedTag;
    send_hdr(request, response);
    if (response.verdict != HDR_PROTOCOL_ERROR) begin
      fail($sformatf("Data-Out under ITT %h of session %0d, which no task holds: verdict %0d", itt,
                     s, response.verdict));
    end
  endtask

  // Every session opens a window of its share of the table and sends a full window in each
  // round. Every entry stays live until the round's lookups are done: statuses are acknowledged
  // only at the end of the round, and unsolicited Data-Out, found by ITT, is sent only once
  // every command holds its entry. A command whose data digest fails is sent again later under
  // the same ITT.
  task automatic run_itt_table(bit colliding);
    int unsigned quota;
    int unsigned target;
    string what;
    quota = TaskCount / SessCount;
    session_count = SessCount;
    what = colliding ? "ITTs in one set" : "ITTs numbered alike";
    setup_quota = quota;
    setup_unsolicited = 1'b1;
    reset_unit(0);
    target = $urandom % (TaskCount / 2);
    if (colliding) number_colliding(quota, target);
    else number_alike(quota);

    for (int unsigned round = 0; round < TableRounds; round++) begin
      int unsigned ids[$];
      int unsigned lookups;
      int unsigned retries;
      longint unsigned waited;
      check_windows_full();
      lookups = itt_lookups;
      retries = 0;
      hold_acked = 1'b1;
      for (int unsigned s = 0; s < session_count; s++) begin
        for (int unsigned k = 0; k < quota; k++) begin
          int unsigned id;
          id = new_command(s, chance(50) ? CMD_READ : CMD_WRITE, next_cmd_sn[s] + 32'(k));
          commands[id].itt = session_itts[s][round*quota+k];
          itt_owner[{32'(s), commands[id].itt}] = id;
          ids.push_back(id);
        end
        next_cmd_sn[s] += quota;
      end
      report_spread(ids, $sformatf("%s, round %0d", what, round));
      shuffle(ids);
      foreach (ids[index]) send_command(ids[index]);

      // Send again every command whose digest failed
      waited = 0;
      while (pool.size() != 0) begin
        if (commands[pool[0]].retry_after <= cycle) begin
          send_command(pool.pop_front());
          retries++;
        end else begin
          @(posedge clk);
          if (++waited > 20000) fail($sformatf("%s: retries not sent", what));
        end
      end
      if (live_task.size() != TaskCount || dut.u_free.count != 0) begin
        fail($sformatf("%s, round %0d: %0d tasks live, %0d entries free", what, round,
                       live_task.size(), dut.u_free.count));
      end
      $display("[%0d] %s, round %0d: all %0d entries taken", cycle, what, round, TaskCount);

      // Look tasks up by ITT with the table full, among ITTs that no task holds
      for (int unsigned s = 0; s < session_count; s += 5) begin
        send_unknown_data_out(s, session_itts[s][((round + 1) % TableRounds)*quota]);
      end
      waited = 0;
      while (finished != created || data_queue.size() != 0) begin
        if (data_queue.size() != 0) begin
          send_data_out();
          waited = 0;
        end else begin
          @(posedge clk);
          if (++waited > 20000) begin
            fail($sformatf("%s, round %0d: %0d of %0d finished", what, round, finished, created));
          end
        end
      end
      if (live_task.size() != TaskCount) fail("a task was freed before its status was acknowledged");

      // Acknowledge every status, which frees the table
      foreach (ids[index]) begin
        int unsigned id;
        id = ids[index];
        done_jobs.push_back('{due: cycle + 1, done: '{kind: TXDONE_ACKED,
            task_index: task_t'(commands[id].task_index), stat_sn: commands[id].stat_sn}});
      end
      hold_acked = 1'b0;
      waited = 0;
      while (live_task.size() != 0) begin
        @(posedge clk);
        if (++waited > 20000) fail($sformatf("%s: %0d tasks still live", what, live_task.size()));
      end
      $display("[%0d] %s, round %0d: %0d commands finished, %0d found by ITT, %0d sent again",
               cycle, what, round, finished, itt_lookups - lookups, retries);
      if (itt_lookups == lookups || retries == 0) fail("a round found no task by ITT or sent none again");
    end
    check_windows_full();
  endtask

  // ---------------------------------------------------------------------------
  // ITT lookup time: session 0 holds eight WRITEs whose ITTs meet in one set of the hashed table
  // and eight whose ITTs each have a set of their own. Unsolicited Data-Out and R2T SNACKs for
  // the first eight must be answered in the time of those for the other eight, alone and among
  // Data-Out of other connections.
  // ---------------------------------------------------------------------------
  localparam int unsigned LookupTasks = 8;
  localparam int unsigned LookupSessions = 4;
  localparam int unsigned LookupPdu = 256;
  localparam int unsigned LookupFirstBurst = 4096;

  int unsigned lookup_data_sn[int unsigned];

  // A WRITE of 8 KiB without immediate data, under the given ITT
  task automatic start_lookup_write(int unsigned s, int unsigned conn, logic [31:0] itt,
                                    output int unsigned id);
    id = new_command(s, CMD_WRITE, next_cmd_sn[s]);
    next_cmd_sn[s]++;
    commands[id].conn = conn;
    commands[id].itt = itt;
    commands[id].blocks = 16;
    commands[id].xfer = 16 << BlockShift;
    commands[id].immediate_len = 0;
    commands[id].unsol_end = LookupFirstBurst;
    commands[id].next_r2t = LookupFirstBurst;
    itt_owner[{32'(s), itt}] = id;
    lookup_data_sn[id] = 0;
    send_command(id);
    data_queue.delete();
    expect_r2t(id, TXW_R2T, 0, LookupFirstBurst, 512, $sformatf("R2T of command %0d", id));
  endtask

  // Header of the next unsolicited Data-Out of a command, or of an R2T SNACK for all of its
  // outstanding R2Ts
  function automatic hdr_req_t lookup_header(int unsigned id, bit snack);
    hdr_req_t request;
    request = '0;
    request.conn = conn_t'(commands[id].conn);
    request.session = sess_t'(commands[id].session);
    request.itt = commands[id].itt;
    request.ttt = ReservedTag;
    if (snack) begin
      request.kind = HDR_SNACK;
      request.immediate = 1'b1;
      request.cmd_sn = '0;
    end else begin
      request.kind = HDR_DATA_OUT;
    end
    return request;
  endfunction

  // Check the answer to a lookup header: a Data-Out must name its task and the unsolicited part,
  // and a SNACK is served, which resends the R2T
  function automatic void check_lookup(int unsigned id, bit snack, hdr_rsp_t response, string what);
    if (snack ? response.verdict != HDR_DISCARD :
        response.verdict != HDR_ACCEPT || response.task_index != task_t'(commands[id].task_index) ||
        int'(response.data_limit) != LookupFirstBurst) begin
      fail($sformatf("%s for command %0d: verdict %0d task %0d limit %0d", what, id,
                     response.verdict, response.task_index, response.data_limit));
    end
  endfunction

  // Report the end of the next 256-byte unsolicited Data-Out of a command
  task automatic end_lookup_data_out(int unsigned id, hdr_rsp_t response);
    int unsigned offset;
    offset = lookup_data_sn[id] * LookupPdu;
    // Start a cycle after the last end, because a valid that send_end drops and raises again in
    // one time step stays low in this simulator
    @(posedge clk);
    send_end('{kind: HDR_DATA_OUT, conn: conn_t'(commands[id].conn),
             task_index: response.task_index, task_valid: 1'b1, commit: 1'b1, final_flag: 1'b0,
             exp_stat_sn: '0, offset: offset_t'(offset), length: offset_t'(LookupPdu),
             data_sn: 32'(lookup_data_sn[id]), ping: 1'b0, itt: '0});
    mark_placed(id, offset, LookupPdu);
    lookup_data_sn[id]++;
  endtask

  // Take the resent R2T 0 of each command named, in any order
  task automatic expect_resends(int unsigned ids[$], string what);
    int unsigned left[int unsigned];
    tx_work_t work;
    int unsigned waited;
    foreach (ids[index]) left[commands[ids[index]].task_index] = ids[index];
    waited = 0;
    while (left.num() != 0) begin
      if (r2t_log.size() == 0) begin
        @(posedge clk);
        if (++waited > 5000) fail($sformatf("%s: %0d R2Ts not resent", what, left.num()));
      end else begin
        work = r2t_log.pop_front();
        if (!left.exists(int'(work.task_index)) || work.sn != 0 ||
            int'(work.offset) != LookupFirstBurst || work.length != 512) begin
          fail($sformatf("%s: R2T of task %0d R2TSN %0d offset %0d length %0d", what,
                         work.task_index, work.sn, work.offset, work.length));
        end
        left.delete(int'(work.task_index));
      end
    end
    expect_quiet(100, what);
  endtask

  // Send one lookup header on a quiet unit and give the cycles from its intake to its answer
  task automatic timed_lookup(int unsigned id, bit snack, output int unsigned latency);
    hdr_rsp_t response;
    longint unsigned taken;
    repeat (100) @(posedge clk);
    push_hdr(lookup_header(id, snack));
    taken = cycle;
    take_rsp(response);
    latency = int'(cycle - taken);
    check_lookup(id, snack, response, snack ? "SNACK" : "Data-Out");
    if (!snack) end_lookup_data_out(id, response);
  endtask

  // Send an R2T SNACK for each named command, every one followed by an unsolicited Data-Out of
  // another session, back to back with every answer taken at once. Give the cycles from the
  // first intake to the last answer and the longest wait of a Data-Out for its answer.
  task automatic lookup_burst(int unsigned ids[$], int unsigned others[$], string what,
                              output int unsigned span, output int unsigned data_out_wait);
    hdr_req_t requests[$];
    int unsigned named[$];
    longint unsigned taken[$];
    hdr_rsp_t responses[$];
    longint unsigned answered[$];
    foreach (ids[index]) begin
      requests.push_back(lookup_header(ids[index], 1'b1));
      named.push_back(ids[index]);
      requests.push_back(lookup_header(others[index % others.size()], 1'b0));
      named.push_back(others[index % others.size()]);
    end
    // Drive the headers and take the answers in one loop, a cycle at a time
    hdr_req.valid <= 1'b1;
    hdr_req.data  <= requests[0];
    hdr_rsp.ready <= 1'b1;
    while (responses.size() != requests.size()) begin
      @(posedge clk);
      if (hdr_req.valid && hdr_req.ready) begin
        taken.push_back(cycle);
        if (taken.size() == requests.size()) hdr_req.valid <= 1'b0;
        else hdr_req.data <= requests[taken.size()];
      end
      if (hdr_rsp.valid && hdr_rsp.ready) begin
        responses.push_back(hdr_rsp.data);
        answered.push_back(cycle);
      end
      if (taken.size() != 0 && cycle - taken[0] > 5000) fail($sformatf("%s: headers not answered", what));
    end
    hdr_rsp.ready <= 1'b0;
    span = int'(answered[answered.size()-1] - taken[0]);
    data_out_wait = 0;
    foreach (responses[index]) begin
      bit snack;
      snack = index % 2 == 0;
      if (responses[index].conn != requests[index].conn) fail($sformatf("%s: answers out of order", what));
      check_lookup(named[index], snack, responses[index], $sformatf("%s, header %0d", what, index));
      if (!snack) begin
        if (int'(answered[index] - taken[index]) > data_out_wait) begin
          data_out_wait = int'(answered[index] - taken[index]);
        end
        end_lookup_data_out(named[index], responses[index]);
      end
    end
    expect_resends(ids, what);
    $display("[%0d] %s: %0d headers in %0d cycles, Data-Out answered within %0d cycles", cycle,
             what, requests.size(), span, data_out_wait);
  endtask

  task automatic run_itt_lookup();
    int unsigned target;
    int unsigned used_sets[int unsigned];
    int unsigned meeting[$];
    int unsigned apart[$];
    int unsigned others[$];
    int unsigned reference[2];
    int unsigned latency;
    int unsigned snacked[$];
    int unsigned span[2];
    int unsigned data_out_wait[2];
    logic [31:0] candidate;

    // Four sessions at ERL 1 with InitialR2T=No, FirstBurstLength 4096 and one R2T of 512 bytes
    // at a time, session 0 on connection 0 and the others on their own connections
    directed = 1'b1;
    session_count = LookupSessions;
    setup_unsolicited = 1'b1;
    setup_quota = 3 * LookupTasks;
    reset_unit(0);
    for (int unsigned s = 0; s < LookupSessions; s++) begin
      params[s].immediate_data = 1'b0;
      params[s].first_burst = LookupFirstBurst;
      params[s].max_burst = 512;
      params[s].max_outstanding = 1;
      cfg_store[s].erl = 2'd1;
      cfg_store[s].retain_seconds = 16'd1000;
      cfg_store[s].immediate_data = 1'b0;
      cfg_store[s].first_burst_len = pdu_len_t'(LookupFirstBurst);
      cfg_store[s].max_burst_len = pdu_len_t'(512);
      cfg_store[s].max_outstanding_r2t = 16'd1;
      set_quota(s, 3 * LookupTasks, $urandom);
    end

    // Pick the ITTs: eight of session 0 in the target set, eight in sets of their own
    target = $urandom % (TaskCount / 2);
    used_sets[target] = 1;
    candidate = $urandom;
    while (meeting.size() < LookupTasks || apart.size() < LookupTasks) begin
      int unsigned set;
      int unsigned id;
      candidate = candidate + 32'h9E37_79B1;
      set = hashed_set(0, candidate);
      if (set == target && meeting.size() < LookupTasks) begin
        start_lookup_write(0, 0, candidate, id);
        meeting.push_back(id);
      end else if (!used_sets.exists(set) && apart.size() < LookupTasks) begin
        used_sets[set] = 1;
        start_lookup_write(0, 0, candidate, id);
        apart.push_back(id);
      end
    end
    for (int unsigned s = 1; s < LookupSessions; s++) begin
      int unsigned id;
      do candidate = $urandom; while (used_sets.exists(hashed_set(s, candidate)));
      used_sets[hashed_set(s, candidate)] = 1;
      start_lookup_write(s, 4 * s, candidate, id);
      others.push_back(id);
    end
    $display("[%0d] itt_lookup: %0d WRITEs of session 0 in set %0d, %0d in sets of their own",
             cycle, meeting.size(), target, apart.size());

    // Time each lookup alone against the first one in a set of its own
    for (int unsigned kind = 0; kind < 2; kind++) begin
      string what;
      what = kind == 1 ? "SNACK" : "Data-Out";
      timed_lookup(apart[0], 1'(kind), reference[kind]);
      for (int unsigned index = 1; index < LookupTasks; index++) begin
        timed_lookup(apart[index], 1'(kind), latency);
        if (latency != reference[kind]) begin
          fail($sformatf("%s for command %0d, alone in its set: answered after %0d cycles, not %0d",
                         what, apart[index], latency, reference[kind]));
        end
      end
      foreach (meeting[index]) begin
        timed_lookup(meeting[index], 1'(kind), latency);
        if (latency != reference[kind]) begin
          fail($sformatf("%s for command %0d, one of %0d in set %0d: answered after %0d cycles, not %0d",
                         what, meeting[index], LookupTasks, target, latency, reference[kind]));
        end
      end
      if (kind == 1) begin
        snacked = apart;
        foreach (meeting[index]) snacked.push_back(meeting[index]);
        expect_resends(snacked, what);
      end
      $display("[%0d] itt_lookup: every %s answered %0d cycles after its intake", cycle, what,
               reference[kind]);
    end

    // Mix the SNACKs with Data-Out of the other connections: the SNACKs for the tasks that meet
    // in one set must not hold those back
    lookup_burst(apart, others, "SNACKs in sets of their own", span[0], data_out_wait[0]);
    lookup_burst(meeting, others, "SNACKs in one set", span[1], data_out_wait[1]);
    if (span[1] > span[0] || data_out_wait[1] > data_out_wait[0]) begin
      fail($sformatf("SNACKs in one set took %0d cycles and held Data-Out up to %0d cycles, against %0d and %0d",
                     span[1], data_out_wait[1], span[0], data_out_wait[0]));
    end
    if (status_log.size() != 0) fail("a status left for a WRITE still collecting");
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("commands=%d", commands_per_phase));
    void'($value$plusargs("cycles=%d", cycle_limit));
    void'($value$plusargs("resets=%d", reset_phases));
    void'($value$plusargs("stall=%d", stall_percent));
    void'($value$plusargs("digest=%d", digest_percent));
    void'($value$plusargs("scenario=%s", scenario));
    void'($value$plusargs("backend_pause=%d", pause_percent));
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("tb_task: seed %0d, %0d commands a phase, %0d resets", seed, commands_per_phase,
             reset_phases);
    if (scenario == "wrap") begin
      run_wrap();
    end else if (scenario == "ordered") begin
      run_ordered();
    end else if (scenario == "idle") begin
      run_idle();
    end else if (scenario == "erl2") begin
      run_erl2();
    end else if (scenario == "fw_held") begin
      run_fw_held();
    end else if (scenario == "dataout_order") begin
      run_dataout_order();
    end else if (scenario == "r2t_window") begin
      run_r2t_window();
    end else if (scenario == "unsolicited") begin
      run_unsolicited();
    end else if (scenario == "digest_erl0") begin
      run_digest_erl0();
    end else if (scenario == "digest_immediate") begin
      run_digest_immediate();
    end else if (scenario == "dataout_random") begin
      run_dataout_random();
    end else if (scenario == "setup") begin
      run_setup();
    end else if (scenario == "oversubscribed") begin
      run_oversubscribed();
    end else if (scenario == "ping") begin
      run_ping();
    end else if (scenario == "ping_area") begin
      run_ping_area();
    end else if (scenario == "share") begin
      run_share();
    end else if (scenario == "share_ping") begin
      run_share_ping();
    end else if (scenario == "share_late") begin
      run_share_late();
    end else if (scenario == "refused_end") begin
      run_refused_end(1'b0);
    end else if (scenario == "refused_end_first") begin
      run_refused_end(1'b1);
    end else if (scenario == "share_immediate") begin
      run_share_immediate();
    end else if (scenario == "share_replace") begin
      run_share_replace();
    end else if (scenario == "ping_stale") begin
      run_ping_stale();
    end else if (scenario == "share_quiet") begin
      run_share_quiet();
    end else if (scenario == "quota_ping") begin
      run_quota_change(1'b1);
    end else if (scenario == "stopped_setup") begin
      run_stopped_setup();
    end else if (scenario == "quota_command") begin
      run_quota_change(1'b0);
    end else if (scenario == "itt_alike") begin
      run_itt_table(1'b0);
    end else if (scenario == "itt_collide") begin
      run_itt_table(1'b1);
    end else if (scenario == "itt_lookup") begin
      run_itt_lookup();
    end else begin
      for (int unsigned phase = 0; phase <= reset_phases; phase++) begin
        reset_unit(phase);
        run_phase(phase, phase < reset_phases);
      end
      login_cases();
      $display("[%0d] %0d images of collected WRITEs checked", cycle, collected_count);
      if (collected_count == 0) fail("no image of a collected WRITE was checked");
      $display("[%0d] %0d unsolicited Data-Out headers sent ahead of their command's end", cycle,
               early_count);
      if (early_count == 0) fail("no Data-Out header overtook the end of its command");
    end
    if (pause_percent != 0) begin
      $display("[%0d] backend disabled %0d times, %0d resumed with a held submission", cycle,
               pause_count, resumed_count);
      if (pause_count < 10 || resumed_count < 5) fail("too few backend pauses held a submission");
    end
    $display("[%0d] %0d releases checked against CmdSN order", cycle, release_count);
    $display("[%0d] %0d answers checked against the mirror", cycle, mirror_checks);
    if (mirror_checks == 0) fail("no answer was checked against the mirror");
    $display("TEST PASSED");
    $finish;
  end

endmodule
