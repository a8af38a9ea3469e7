// Work list and answer backlog testbench

// The model indexes and counts with plain integers
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module tb_pdutx_lists;
  import cw_pkg::*;
  import cw_pdutx_pkg::*;

  localparam int unsigned MaxConns = 8;
  localparam int unsigned DirectedConn = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int unsigned seed;
  int unsigned item_target;
  int unsigned conn_count;
  int unsigned answer_percent;
  int unsigned offer_percent;
  int unsigned stall_percent;
  int unsigned latency_max;
  int unsigned command_rate;
  int unsigned room_percent;
  int unsigned rise_min;
  bit          directed;
  longint unsigned cycle = 0;
  int unsigned errors = 0;

  // Unit ports
  logic                   task_valid = 1'b0;
  logic                   task_ready;
  tx_work_t               task_data = '0;
  logic                   erl_valid = 1'b0;
  logic                   erl_ready;
  tx_work_t               erl_data = '0;
  logic                   fw_valid = 1'b0;
  logic                   fw_ready;
  item_t                  fw_data = '0;
  logic                   cmd_valid = 1'b0;
  logic                   cmd_ready;
  conn_cmd_t              cmd_data = '0;
  logic                   acked_valid = 1'b0;
  logic                   acked_ready;
  tx_acked_t              acked_data = '0;
  logic                   ack_clear;
  conn_t                  ack_clear_conn;
  open_count_t            open_count     [ConnCount];
  logic                   step_valid;
  logic                   step_ready = 1'b0;
  step_t                  step;
  logic                   finish_valid = 1'b0;
  finish_t                finish = '0;
  logic   [ConnCount-1:0] answer_backlog;
  logic                   busy;

  // Gate the unit's clock as the top level does, on busy and the valid of every input
  logic        dut_clk;
  logic        dut_enable;
  int unsigned gated_cycles = 0;

  assign dut_enable = busy || task_valid || erl_valid || fw_valid || cmd_valid || acked_valid ||
      finish_valid || !rst_n;

  cw_clock_gate u_gate (
      .clk        (clk),
      .enable     (dut_enable),
      .test_enable(1'b0),
      .gated_clk  (dut_clk)
  );

  cw_pdutx_lists u_lists (
      .clk           (dut_clk),
      .rst_n         (rst_n),
      .enable        (1'b1),
      .task_valid    (task_valid),
      .task_ready    (task_ready),
      .task_data     (task_data),
      .erl_valid     (erl_valid),
      .erl_ready     (erl_ready),
      .erl_data      (erl_data),
      .fw_valid      (fw_valid),
      .fw_ready      (fw_ready),
      .fw_data       (fw_data),
      .cmd_valid     (cmd_valid),
      .cmd_ready     (cmd_ready),
      .cmd_data      (cmd_data),
      .acked_valid   (acked_valid),
      .acked_ready   (acked_ready),
      .acked_data    (acked_data),
      .ack_clear     (ack_clear),
      .ack_clear_conn(ack_clear_conn),
      .open_count    (open_count),
      .step_valid    (step_valid),
      .step_ready    (step_ready),
      .step          (step),
      .finish_valid  (finish_valid),
      .finish        (finish),
      .answer_backlog(answer_backlog),
      .busy          (busy)
  );

  function automatic void fail(string message);
    $display("tb_pdutx_lists: cycle %0d: FAIL: %s", cycle, message);
    errors++;
    if (errors > 10) $fatal(1, "TEST FAILED");
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // The answers that a request causes without a command window slot
  function automatic bit answer_kind(tx_work_kind_e kind, logic status_replay);
    return kind == TXW_PING_ECHO || kind == TXW_REJECT || kind == TXW_DATA_RESEND ||
        (kind == TXW_FIRMWARE && status_replay);
  endfunction

  function automatic bit task_kind(tx_work_kind_e kind);
    return kind == TXW_DATA_IN || kind == TXW_STATUS || kind == TXW_NOP_REPLY;
  endfunction

  // Reference model: each connection's list in arrival order
  typedef struct {
    int unsigned   id;
    int unsigned   conn;
    tx_work_kind_e kind;
    bit            status_replay;
    int unsigned   task_index;
    int unsigned   open_number;
    bit            open_at_append;
  } entry_t;

  typedef enum int {
    SOURCE_TASK,
    SOURCE_ERL,
    SOURCE_FW
  } source_e;

  entry_t      lists         [MaxConns][$];
  entry_t      offered       [int unsigned];
  entry_t      offers        [3][$];
  bit          model_open    [MaxConns];
  int unsigned open_number   [MaxConns];
  bit          room          [MaxConns];
  bit          hold_room     [MaxConns];
  bit          task_used     [TaskCount];
  int unsigned next_id = 1;
  int unsigned appended = 0;
  int unsigned popped = 0;
  int unsigned stale_pops = 0;
  int unsigned answer_appends = 0;

  // Count the answers of a connection's current use
  function automatic int unsigned expected_count(int unsigned conn);
    int unsigned count = 0;
    if (!model_open[conn]) return 0;
    foreach (lists[conn][index]) begin
      entry_t entry = lists[conn][index];
      if (answer_kind(entry.kind, entry.status_replay) && entry.open_at_append &&
          entry.open_number == open_number[conn])
        count++;
    end
    return count;
  endfunction

  // Offer one piece of work
  function automatic int unsigned offer(int unsigned conn, tx_work_kind_e kind, source_e source,
                                        bit status_replay = 1'b0);
    entry_t entry;
    entry.id = next_id++;
    entry.conn = conn;
    entry.kind = kind;
    entry.status_replay = status_replay;
    entry.task_index = $urandom_range(TaskCount - 1);
    if (task_kind(kind)) begin
      int unsigned tries = 0;
      while (task_used[entry.task_index]) begin
        entry.task_index = (entry.task_index + 1) % TaskCount;
        if (++tries > TaskCount) return 0;
      end
      task_used[entry.task_index] = 1'b1;
    end
    offers[source].push_back(entry);
    return entry.id;
  endfunction

  function automatic tx_work_t entry_work(entry_t entry);
    tx_work_t work = '0;
    work.kind = entry.kind;
    work.conn = conn_t'(entry.conn);
    work.task_index = task_t'(entry.task_index);
    work.itt = entry.id;
    work.length = 48;
    return work;
  endfunction

  function automatic item_t entry_item(entry_t entry);
    item_t item = '0;
    item.kind = entry.kind;
    item.conn = conn_t'(entry.conn);
    item.itt = entry.id;
    item.length = 48;
    item.status_replay = entry.status_replay;
    return item;
  endfunction

  // Steps in flight, finished in order
  typedef struct {
    step_t   step;
    longint  due;
  } flight_t;

  flight_t     flights[$];
  bit          steps_held = 1'b0;
  conn_cmd_t   commands[$];
  int unsigned backlog_rises = 0;
  int unsigned backlog_falls = 0;
  int unsigned clears_with_backlog = 0;
  int unsigned steady_cycles[MaxConns];
  bit          backlog_expected[MaxConns];
  bit          backlog_seen[MaxConns];
  int unsigned fall_count[$];

  // Check each step against the head of its list
  task automatic take_step();
    int unsigned conn = step.conn;
    flight_t flight;
    if (conn >= conn_count) begin
      fail($sformatf("step for connection %0d", conn));
      return;
    end
    flight.step = step;
    flight.due = cycle + $urandom_range(latency_max, 1);
    if (step.kind == STEP_BUILD) begin
      entry_t head;
      bit discard;
      if (lists[conn].size() == 0) begin
        fail($sformatf("build step for connection %0d with an empty list", conn));
        return;
      end
      head = lists[conn][0];
      discard = !model_open[conn] || head.open_number != open_number[conn];
      if (head.open_number != open_number[conn] && head.open_number % 4 == open_number[conn] % 4)
        fail($sformatf("item %0d of connection %0d is four opens old", head.id, conn));
      if (step.item.itt != head.id || step.item.kind != head.kind)
        fail($sformatf("connection %0d built item %0d (%s), expected %0d (%s)", conn,
                       step.item.itt, step.item.kind.name(), head.id, head.kind.name()));
      if (step.discard != discard)
        fail($sformatf("item %0d discard %0b, expected %0b", head.id, step.discard, discard));
    end
    flights.push_back(flight);
  endtask

  // Finish the oldest step once it is due
  task automatic drive_finish();
    finish_t next = '0;
    flight_t flight;
    finish_valid <= 1'b0;
    if (flights.size() == 0 || flights[0].due > cycle) return;
    flight = flights.pop_front();
    next.conn = flight.step.conn;
    next.item_index = flight.step.item_index;
    next.item = flight.step.item;
    case (flight.step.kind)
      STEP_BUILD: begin
        int unsigned conn = flight.step.conn;
        entry_t head = lists[conn][0];
        if (flight.step.discard) begin
          next.pop = 1'b1;
          if (model_open[conn]) stale_pops++;
        end else if (head.kind inside {TXW_DATA_IN, TXW_DATA_RESEND} && chance(30)) begin
          next.update = 1'b1;
        end else begin
          next.pop = 1'b1;
        end
        if (!flight.step.discard) begin
          next.room_valid = 1'b1;
          next.room = !hold_room[conn] && !chance(room_percent);
          room[conn] = next.room;
        end
        if (next.pop) begin
          if (task_kind(head.kind)) task_used[head.task_index] = 1'b0;
          void'(lists[conn].pop_front());
          popped++;
        end
      end
      STEP_OPEN: begin
        next.room_valid = 1'b1;
        next.room = !hold_room[flight.step.conn];
        room[flight.step.conn] = next.room;
      end
      STEP_ACK: begin
        next.room_valid = 1'b1;
        next.room = 1'b1;
        room[flight.step.conn] = 1'b1;
      end
      default: begin
      end
    endcase
    finish <= next;
    finish_valid <= 1'b1;
  endtask

  // Note an append as the item enters its list
  task automatic note_append();
    entry_t entry;
    int unsigned id = u_lists.in_item_q.itt;
    if (!offered.exists(id)) begin
      fail($sformatf("appended item %0d was never offered", id));
      return;
    end
    entry = offered[id];
    offered.delete(id);
    entry.open_number = open_number[entry.conn];
    entry.open_at_append = model_open[entry.conn];
    if (answer_kind(entry.kind, entry.status_replay) && entry.open_at_append) answer_appends++;
    lists[entry.conn].push_back(entry);
    appended++;
  endtask

  task automatic take_command();
    int unsigned conn = cmd_data.conn;
    if (cmd_data.op == CONN_OPEN) begin
      if (backlog_expected[conn]) clears_with_backlog++;
      model_open[conn] = 1'b1;
      open_number[conn]++;
    end else if (cmd_data.op inside {CONN_STOP, CONN_DROP, CONN_CLOSE}) begin
      if (backlog_expected[conn]) clears_with_backlog++;
      model_open[conn] = 1'b0;
    end
  endtask

  // The top level stops the unit's clock while busy and every wake input are low, so the
  // backlog may change only after a cycle with busy set
  logic                 busy_before = 1'b0;
  logic [ConnCount-1:0] backlog_before = '0;

  task automatic check_gated();
    if (!busy_before && answer_backlog != backlog_before)
      fail($sformatf("answer_backlog changed from %h to %h after a cycle without busy",
                     backlog_before, answer_backlog));
    busy_before = busy;
    backlog_before = answer_backlog;
  endtask

  // Compare the backlog with the model once the count has been steady for two cycles
  task automatic check_backlog();
    for (int unsigned conn = 0; conn < ConnCount; conn++) begin
      bit expected = conn < conn_count ? expected_count(conn) >= AnswerHoldItems : 1'b0;
      if (conn < MaxConns) begin
        if (expected != backlog_expected[conn]) steady_cycles[conn] = 0;
        else steady_cycles[conn]++;
        backlog_expected[conn] = expected;
        if (steady_cycles[conn] >= 2 && answer_backlog[conn] != expected)
          fail($sformatf("answer_backlog[%0d] is %0b with %0d answers queued", conn,
                         answer_backlog[conn], expected_count(conn)));
        if (answer_backlog[conn] && !backlog_seen[conn]) backlog_rises++;
        if (!answer_backlog[conn] && backlog_seen[conn]) begin
          backlog_falls++;
          fall_count.push_back(expected_count(conn));
        end
        backlog_seen[conn] = answer_backlog[conn];
      end else if (answer_backlog[conn]) begin
        fail($sformatf("answer_backlog[%0d] set for an unused connection", conn));
      end
    end
  endtask

  // Sources, commands and acknowledgements
  task automatic drive_sources();
    if (task_valid && task_ready) begin
      entry_t entry = offers[SOURCE_TASK].pop_front();
      offered[entry.id] = entry;
    end
    if (erl_valid && erl_ready) begin
      entry_t entry = offers[SOURCE_ERL].pop_front();
      offered[entry.id] = entry;
    end
    if (fw_valid && fw_ready) begin
      entry_t entry = offers[SOURCE_FW].pop_front();
      offered[entry.id] = entry;
    end
    if (!(task_valid && !task_ready)) begin
      task_valid <= offers[SOURCE_TASK].size() != 0 && chance(offer_percent);
      if (offers[SOURCE_TASK].size() != 0) task_data <= entry_work(offers[SOURCE_TASK][0]);
    end
    if (!(erl_valid && !erl_ready)) begin
      erl_valid <= offers[SOURCE_ERL].size() != 0 && chance(offer_percent);
      if (offers[SOURCE_ERL].size() != 0) erl_data <= entry_work(offers[SOURCE_ERL][0]);
    end
    if (!(fw_valid && !fw_ready)) begin
      fw_valid <= offers[SOURCE_FW].size() != 0 && chance(offer_percent);
      if (offers[SOURCE_FW].size() != 0) fw_data <= entry_item(offers[SOURCE_FW][0]);
    end

    if (!(cmd_valid && !cmd_ready)) begin
      cmd_valid <= commands.size() != 0;
      if (commands.size() != 0) cmd_data <= commands.pop_front();
    end

    // Give room to an open connection with work, now and then with an old open count
    if (!(acked_valid && !acked_ready)) begin
      acked_valid <= 1'b0;
      if (chance(20)) begin
        int unsigned conn = $urandom_range(conn_count - 1);
        if (model_open[conn] && !room[conn] && !hold_room[conn] && lists[conn].size() != 0) begin
          tx_acked_t next = '0;
          next.conn = conn_t'(conn);
          next.open_count = open_count_t'(open_number[conn] - (chance(10) ? 1 : 0));
          next.acked_slot = 16'($urandom);
          acked_data <= next;
          acked_valid <= 1'b1;
        end
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (u_lists.append) note_append();
      if (cmd_valid && cmd_ready) take_command();
      if (step_valid && step_ready) take_step();
      check_backlog();
      check_gated();
      if (!dut_enable) gated_cycles++;
      drive_finish();
      drive_sources();
      step_ready <= flights.size() < StepsInFlight - 1 && !chance(stall_percent) && !steps_held;
    end
  end

  // Random work on every used connection, with stops and opens between
  function automatic void random_work();
    int unsigned conn = $urandom_range(conn_count - 1);
    int unsigned pick = $urandom_range(99);
    if (pick < answer_percent) begin
      case ($urandom_range(3))
        0: void'(offer(conn, TXW_PING_ECHO, SOURCE_TASK));
        1: void'(offer(conn, TXW_REJECT, SOURCE_FW));
        2: void'(offer(conn, TXW_DATA_RESEND, chance(50) ? SOURCE_TASK : SOURCE_ERL));
        default: void'(offer(conn, TXW_FIRMWARE, SOURCE_FW, 1'b1));
      endcase
    end else begin
      case ($urandom_range(6))
        0: void'(offer(conn, TXW_R2T, SOURCE_TASK));
        1: void'(offer(conn, TXW_DATA_IN, SOURCE_TASK));
        2: void'(offer(conn, TXW_STATUS, SOURCE_TASK));
        3: void'(offer(conn, TXW_NOP_REPLY, SOURCE_TASK));
        4: void'(offer(conn, TXW_NOP_WINDOW, SOURCE_TASK));
        5: void'(offer(conn, TXW_NOP_EXPSTATSN, SOURCE_ERL));
        default: void'(offer(conn, TXW_FIRMWARE, SOURCE_FW));
      endcase
    end
  endfunction

  function automatic void command(int unsigned conn, conn_op_e op);
    conn_cmd_t next = '0;
    next.conn = conn_t'(conn);
    next.op = op;
    commands.push_back(next);
  endfunction

  // The unit counts opens modulo four, so no item may stay in a list for four opens
  function automatic bit open_safe(int unsigned conn);
    foreach (lists[conn][index]) begin
      if (open_number[conn] + 1 - lists[conn][index].open_number >= 4) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_appended();
    int unsigned waited = 0;
    while (offers[SOURCE_TASK].size() != 0 || offers[SOURCE_ERL].size() != 0 ||
           offers[SOURCE_FW].size() != 0 || offered.size() != 0 || commands.size() != 0 ||
           cmd_valid) begin
      @(posedge clk);
      if (++waited > 20000) begin
        fail("offered work never appended");
        break;
      end
    end
    wait_cycles(4);
  endtask

  task automatic expect_bit(bit expected, string what);
    if (answer_backlog[DirectedConn] != expected)
      fail($sformatf("answer_backlog[%0d] is %0b %s", DirectedConn, answer_backlog[DirectedConn],
                     what));
    else
      $display("tb_pdutx_lists: cycle %0d: answer_backlog[%0d] %0b %s", cycle, DirectedConn,
               expected, what);
  endtask

  task automatic wait_empty(int unsigned conn);
    int unsigned waited = 0;
    while (lists[conn].size() != 0 || flights.size() != 0) begin
      @(posedge clk);
      if (++waited > 20000) begin
        fail($sformatf("list of connection %0d never emptied", conn));
        break;
      end
    end
    wait_cycles(4);
  endtask

  // Echoes and Rejects on one connection without ring room, then built, stopped and reopened
  task automatic directed_case();
    int unsigned conn = DirectedConn;
    hold_room[conn] = 1'b1;
    command(conn, CONN_OPEN);
    wait_appended();

    repeat (3) void'(offer(conn, TXW_R2T, SOURCE_TASK));
    repeat (3) void'(offer(conn, TXW_DATA_IN, SOURCE_TASK));
    void'(offer(conn, TXW_STATUS, SOURCE_TASK));
    void'(offer(conn, TXW_NOP_WINDOW, SOURCE_TASK));
    void'(offer(conn, TXW_NOP_EXPSTATSN, SOURCE_TASK));
    void'(offer(conn, TXW_FIRMWARE, SOURCE_FW));
    void'(offer(conn, TXW_RECOVERY_R2T, SOURCE_TASK));
    wait_appended();
    expect_bit(1'b0, "with eleven R2Ts, Data-In, statuses, NOP-Ins and firmware PDUs queued");

    for (int unsigned count = 1; count <= AnswerHoldItems + 1; count++) begin
      if (count == AnswerHoldItems) void'(offer(conn, TXW_REJECT, SOURCE_FW));
      else void'(offer(conn, TXW_PING_ECHO, SOURCE_TASK));
      wait_appended();
      expect_bit(count >= AnswerHoldItems, $sformatf("with %0d answers queued", count));
    end

    // Build everything
    hold_room[conn] = 1'b0;
    wait_empty(conn);
    expect_bit(1'b0, "after every item was built");
    if (fall_count.size() == 0 || fall_count[$] != AnswerHoldItems - 1)
      fail("backlog did not fall as the count went below the limit");

    // The clock has stopped after the last pop, and three more echoes give no backlog
    if (gated_cycles == 0) fail("the clock did not stop after the lists emptied");
    steps_held = 1'b1;
    repeat (AnswerHoldItems - 1) void'(offer(conn, TXW_PING_ECHO, SOURCE_TASK));
    wait_appended();
    expect_bit(1'b0, "with three echoes queued after the clock had stopped");
    steps_held = 1'b0;
    wait_empty(conn);

    // Queue answers again, then stop with them in the list
    command(conn, CONN_STOP);
    hold_room[conn] = 1'b1;
    command(conn, CONN_OPEN);
    wait_appended();
    repeat (AnswerHoldItems + 2) void'(offer(conn, TXW_PING_ECHO, SOURCE_TASK));
    wait_appended();
    expect_bit(1'b1, "with six echoes queued");
    command(conn, CONN_STOP);
    while (model_open[conn]) @(posedge clk);
    wait_cycles(2);
    expect_bit(1'b0, "two cycles after the stop was taken");

    // Reopen at once, so that items of the earlier use stay behind in the list
    command(conn, CONN_OPEN);
    wait_appended();
    $display("tb_pdutx_lists: cycle %0d: %0d items of the earlier use left at the open", cycle,
             lists[conn].size());
    if (lists[conn].size() == 0) fail("no item of the earlier use left at the open");
    expect_bit(1'b0, "after the open with echoes of the earlier use queued");
    repeat (AnswerHoldItems - 1) void'(offer(conn, TXW_PING_ECHO, SOURCE_TASK));
    wait_appended();
    expect_bit(1'b0, "with three echoes of this use behind those of the earlier one");
    void'(offer(conn, TXW_PING_ECHO, SOURCE_TASK));
    wait_appended();
    expect_bit(1'b1, "with four echoes of this use queued");
    hold_room[conn] = 1'b0;
    wait_empty(conn);
    expect_bit(1'b0, "after the echoes were built");
    if (stale_pops == 0) fail("no item of an earlier use was discarded");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("items=%d", item_target)) item_target = 3000;
    if (!$value$plusargs("conns=%d", conn_count)) conn_count = 4;
    if (!$value$plusargs("answer=%d", answer_percent)) answer_percent = 50;
    if (!$value$plusargs("offer=%d", offer_percent)) offer_percent = 80;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 20;
    if (!$value$plusargs("latency=%d", latency_max)) latency_max = 12;
    if (!$value$plusargs("commands=%d", command_rate)) command_rate = 300;
    if (!$value$plusargs("room=%d", room_percent)) room_percent = 30;
    if (!$value$plusargs("rises=%d", rise_min)) rise_min = 20;
    directed = $test$plusargs("directed");
    if (conn_count > MaxConns) conn_count = MaxConns;
    if (conn_count == 0) conn_count = 1;
    void'($urandom(seed));
    $display("tb_pdutx_lists: seed %0d, %0d items on %0d connections, %0d%% answers", seed,
             item_target, conn_count, answer_percent);
    $display("tb_pdutx_lists: offers %0d%%, stalls %0d%%, finish latency up to %0d, no room %0d%%",
             offer_percent, stall_percent, latency_max, room_percent);
    foreach (model_open[conn]) begin
      model_open[conn] = 1'b0;
      open_number[conn] = 0;
      room[conn] = 1'b0;
      hold_room[conn] = 1'b0;
      steady_cycles[conn] = 0;
      backlog_expected[conn] = 1'b0;
      backlog_seen[conn] = 1'b0;
    end
    foreach (task_used[index]) task_used[index] = 1'b0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if (directed) begin
      conn_count = DirectedConn + 1;
      directed_case();
    end else begin
      for (int unsigned conn = 0; conn < conn_count; conn++) command(conn, CONN_OPEN);
      while (next_id <= item_target) begin
        // Bursts of work, now and then without ring room so that answers pile up
        if (chance(5)) begin
          automatic int unsigned conn = $urandom_range(conn_count - 1);
          hold_room[conn] = !hold_room[conn];
        end
        if (offers[SOURCE_TASK].size() + offers[SOURCE_FW].size() < 8) random_work();
        if ($urandom_range(command_rate) == 0 && commands.size() == 0 && !cmd_valid) begin
          automatic int unsigned conn = $urandom_range(conn_count - 1);
          automatic bit may_open = open_safe(conn);
          case ($urandom_range(5))
            0: command(conn, CONN_UPDATE);
            1: command(conn, CONN_FIN);
            2: command(conn, CONN_DROP);
            3: command(conn, CONN_CLOSE);
            default: begin
              if (model_open[conn]) command(conn, CONN_STOP);
              else if (may_open) command(conn, CONN_OPEN);
            end
          endcase
          if (commands.size() != 0 && commands[$].op != CONN_OPEN && may_open && chance(60))
            command(conn, CONN_OPEN);
        end
        @(posedge clk);
        if (cycle % 20000 == 0)
          $display("tb_pdutx_lists: cycle %0d, %0d items appended, %0d popped", cycle, appended,
                   popped);
        if (cycle > 400 * longint'(item_target) + 20000) begin
          fail("timed out while offering work");
          break;
        end
      end

      // Open every connection, give room and let the lists drain
      foreach (hold_room[conn]) hold_room[conn] = 1'b0;
      for (int unsigned conn = 0; conn < conn_count; conn++) begin
        if (!model_open[conn]) command(conn, CONN_OPEN);
      end
      wait_appended();
      for (int unsigned conn = 0; conn < conn_count; conn++) wait_empty(conn);
      wait_cycles(8);
      if (busy) fail("busy after every list drained");
      if (answer_backlog != '0) fail("answer backlog left after every list drained");
    end

    $display("tb_pdutx_lists: %0d items appended, %0d answers counted, %0d popped, %0d of an earlier use",
             appended, answer_appends, popped, stale_pops);
    $display("tb_pdutx_lists: backlog rose %0d times and fell %0d times, %0d stops or opens with a backlog",
             backlog_rises, backlog_falls, clears_with_backlog);
    if (!directed && backlog_rises < rise_min)
      fail($sformatf("backlog rose %0d times, fewer than %0d", backlog_rises, rise_min));
    if (!directed && clears_with_backlog == 0) fail("no stop or open met a backlog");
    $display("tb_pdutx_lists: clock stopped in %0d cycles", gated_cycles);
    if (gated_cycles == 0) fail("the clock was never stopped");
    if (appended == 0 || popped != appended) fail($sformatf("%0d items appended, %0d popped", appended, popped));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
