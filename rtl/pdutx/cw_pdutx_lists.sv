// PDU transmit work lists and scheduler

module cw_pdutx_lists
  import cw_pkg::*;
  import cw_pdutx_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      enable,
    // work sources
    input  logic      task_valid,
    output logic      task_ready,
    input  tx_work_t  task_data,
    input  logic      erl_valid,
    output logic      erl_ready,
    input  tx_work_t  erl_data,
    input  logic      fw_valid,
    output logic      fw_ready,
    input  item_t     fw_data,
    // connection commands and acknowledged slots
    input  logic      cmd_valid,
    output logic      cmd_ready,
    input  conn_cmd_t cmd_data,
    input  logic      acked_valid,
    output logic      acked_ready,
    input  tx_acked_t acked_data,
    output logic      ack_clear,
    output conn_t     ack_clear_conn,
    output open_count_t open_count [ConnCount],
    // steps to the context stage
    output logic      step_valid,
    input  logic      step_ready,
    output step_t     step,
    // step results
    input  logic      finish_valid,
    input  finish_t   finish,
    // connections with AnswerHoldItems or more answers queued
    output logic [ConnCount-1:0] answer_backlog,
    output logic      busy
);

  typedef enum logic [1:0] {
    SOURCE_TASK = 2'd0,
    SOURCE_ERL  = 2'd1,
    SOURCE_FW   = 2'd2
  } source_e;

  // Per-connection summary bits
  logic        [ConnCount-1:0] list_valid_q;
  logic        [ConnCount-1:0] room_q;
  logic        [ConnCount-1:0] open_q;
  logic        [ConnCount-1:0] conn_busy_q;
  logic        [PoolCount-1:0] pool_used_q;
  logic        [ItemCount-1:0] linked_q;

  // Intake holding register
  logic                        in_valid_q;
  item_t                       in_item_q;
  logic                        in_pool_q;
  source_e                     pointer_q;
  logic                        take_task;
  logic                        take_erl;
  logic                        take_fw;
  logic                        take;
  item_t                       take_item;
  logic                        take_pool;

  // Append
  logic                        pool_available;
  pool_index_t                 pool_free;
  logic                        append;
  logic                        append_ok;
  logic                        append_sets_head;
  logic                        append_links;
  item_index_t                 append_index;
  conn_t                       append_conn;
  item_index_t                 append_tail;

  // Pop
  logic                        pop;
  logic                        pop_last;
  logic                        pop_read;
  logic                        advance_q;
  conn_t                       advance_conn_q;
  item_index_t                 link_next;

  // Head RAM port
  logic                        head_write;
  conn_t                       head_write_conn;
  item_index_t                 head_write_data;
  item_index_t                 head_read_data;

  // Scheduler
  logic        [ConnCount-1:0] sched_request;
  // The arbiter's one-hot grant is not needed beside its index
  // verilator lint_off UNUSEDSIGNAL
  (* maybe_unused *)
  logic        [ConnCount-1:0] sched_grant;
  // verilator lint_on UNUSEDSIGNAL
  conn_t                       sched_conn;
  logic                        sched_valid;
  logic                        select;
  logic                        select_cmd;
  logic                        select_acked;
  logic                        select_build;
  logic                        cmd_open;
  logic                        cmd_update;
  logic                        acked_stale;
  open_count_t                 open_count_q   [ConnCount];
  logic                        pend_valid_q;
  step_t                       pend_q;
  logic                        pend_advance;
  logic                        step_valid_q;
  step_t                       step_q;
  logic                        item_read;
  item_index_t                 item_read_index;
  item_t                       item_read_data;

  // Convert a work message into an item
  function automatic item_t work_item(tx_work_t work);
    item_t item;
    item = '0;
    item.kind = work.kind;
    item.conn = work.conn;
    item.task_index = work.task_index;
    item.itt = work.itt;
    item.sn = work.sn;
    item.offset = work.offset;
    item.length = pdu_len_t'(work.length);
    item.status = work.status;
    item.reason = work.reason;
    item.sense_len = work.sense_len;
    item.residual = work.residual;
    item.data_addr = work.data_addr;
    return item;
  endfunction

  // Task completions and ping replies use the item of their task
  function automatic logic uses_pool(tx_work_kind_e kind);
    return !(kind inside {TXW_DATA_IN, TXW_STATUS, TXW_NOP_REPLY});
  endfunction

  // Pick one source a cycle, rotating, with ready independent of its own valid
  always_comb begin
    take_task = 1'b0;
    take_erl  = 1'b0;
    take_fw   = 1'b0;
    case (pointer_q)
      SOURCE_TASK: begin
        task_ready = !in_valid_q && enable;
        erl_ready  = !in_valid_q && enable && !task_valid;
        fw_ready   = !in_valid_q && enable && !task_valid && !erl_valid;
      end
      SOURCE_ERL: begin
        erl_ready  = !in_valid_q && enable;
        fw_ready   = !in_valid_q && enable && !erl_valid;
        task_ready = !in_valid_q && enable && !erl_valid && !fw_valid;
      end
      SOURCE_FW: begin
        fw_ready   = !in_valid_q && enable;
        task_ready = !in_valid_q && enable && !fw_valid;
        erl_ready  = !in_valid_q && enable && !fw_valid && !task_valid;
      end
      default: begin
        task_ready = 1'b0;
        erl_ready  = 1'b0;
        fw_ready   = 1'b0;
      end
    endcase
    take_task = task_valid && task_ready;
    take_erl  = erl_valid && erl_ready;
    take_fw   = fw_valid && fw_ready;
    take      = take_task || take_erl || take_fw;
    take_item = take_fw ? fw_data : take_erl ? work_item(erl_data) : work_item(task_data);
    take_pool = take_fw || take_erl || uses_pool(task_data.kind);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      pointer_q  <= SOURCE_TASK;
    end else begin
      if (take) begin
        in_valid_q <= 1'b1;
        pointer_q  <= take_task ? SOURCE_ERL : take_erl ? SOURCE_FW : SOURCE_TASK;
      end else if (append) begin
        in_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      in_item_q <= take_item;
      in_pool_q <= take_pool;
    end
  end

  // Find the lowest free pool item
  always_comb begin
    pool_free = '0;
    pool_available = 1'b0;
    for (int unsigned index = 0; index < PoolCount; index++) begin
      if (!pool_used_q[index] && !pool_available) begin
        pool_free = pool_index_t'(index);
        pool_available = 1'b1;
      end
    end
  end

  // Read the tail of the new item's list as it is taken. Only this intake appends, so the tail
  // cannot move before the item is appended.
  cw_sram_1r1w #(
      .Depth(ConnCount),
      .Width(ItemWidth)
  ) u_tails (
      .clk          (clk),
      .write_enable (append && rst_n),
      .write_address(append_conn),
      .write_data   (append_index),
      .read_enable  (take && rst_n),
      .read_address (take_item.conn),
      .read_data    (append_tail)
  );

  // Pops of the step results
  assign pop = finish_valid && finish.pop;
  assign pop_last = !linked_q[finish.item_index];

  // Append when the item RAM write port is free this cycle. An append that starts a list
  // needs the head port, which a head advance holds for this cycle.
  assign append_conn = in_item_q.conn;
  assign append_sets_head = !list_valid_q[append_conn] ||
      (pop && pop_last && finish.conn == append_conn);
  assign append_links = !append_sets_head;
  assign append_ok = !(finish_valid && finish.update) && (!in_pool_q || pool_available) &&
      !(advance_q && append_sets_head);
  assign append = in_valid_q && append_ok;
  assign append_index = in_pool_q ? item_index_t'(TaskCount) + item_index_t'(pool_free) :
      item_index_t'(in_item_q.task_index);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pool_used_q <= '0;
    end else begin
      if (append && in_pool_q) begin
        pool_used_q[pool_free] <= 1'b1;
      end
      if (pop && finish.item_index >= item_index_t'(TaskCount)) begin
        pool_used_q[pool_index_t'(finish.item_index - item_index_t'(TaskCount))] <= 1'b0;
      end
    end
  end

  // Stamp each item with the open count of its connection, so an item left from an earlier use
  // is discarded like the items of a closed connection
  item_t append_item;

  always_comb begin
    append_item = in_item_q;
    append_item.open_count = open_count_q[append_conn];
  end

  // Item store: progress write-backs win over appends
  cw_sram_1r1w #(
      .Depth(ItemCount),
      .Width($bits(item_t))
  ) u_items (
      .clk          (clk),
      .write_enable ((append || (finish_valid && finish.update)) && rst_n),
      .write_address(finish_valid && finish.update ? finish.item_index : append_index),
      .write_data   (finish_valid && finish.update ? finish.item : append_item),
      .read_enable  (item_read && rst_n),
      .read_address (item_read_index),
      .read_data    (item_read_data)
  );

  // Link an item behind the tail. A popped item is always its list's head, and it has a
  // successor exactly when its linked bit is set.
  cw_sram_1r1w #(
      .Depth(ItemCount),
      .Width(ItemWidth)
  ) u_links (
      .clk          (clk),
      .write_enable (append && append_links && rst_n),
      .write_address(append_tail),
      .write_data   (append_index),
      .read_enable  (pop_read),
      .read_address (finish.item_index),
      .read_data    (link_next)
  );

  // Keep the link RAM quiet in reset, because the linked bits are not yet cleared
  assign pop_read = pop && !pop_last && rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      linked_q <= '0;
    end else if (append) begin
      linked_q[append_index] <= 1'b0;
      if (append_links) begin
        linked_q[append_tail] <= 1'b1;
      end
    end
  end

  // Move the head to the link a cycle after the pop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      advance_q <= 1'b0;
    end else begin
      advance_q <= pop_read;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_read) begin
      advance_conn_q <= finish.conn;
    end
  end

  // Heads in RAM, written by an advance or by an append that starts a list
  assign head_write = advance_q || (append && append_sets_head);
  assign head_write_conn = advance_q ? advance_conn_q : append_conn;
  assign head_write_data = advance_q ? link_next : append_index;

  cw_sram_1r1w #(
      .Depth(ConnCount),
      .Width(ItemWidth)
  ) u_heads (
      .clk          (clk),
      .write_enable (head_write && rst_n),
      .write_address(head_write_conn),
      .write_data   (head_write_data),
      .read_enable  (select_build),
      .read_address (sched_conn),
      .read_data    (head_read_data)
  );

  // Track which lists hold work
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_valid_q <= '0;
    end else begin
      if (pop && pop_last) begin
        list_valid_q[finish.conn] <= 1'b0;
      end
      if (append) begin
        list_valid_q[append_conn] <= 1'b1;
      end
    end
  end

  // Connections with work, ring room and no step in flight. A connection whose head moves
  // this cycle waits, because its head word lands in the RAM at the end of the cycle.
  always_comb begin
    sched_request = list_valid_q & ~conn_busy_q & (room_q | ~open_q);
    if (advance_q) begin
      sched_request[advance_conn_q] = 1'b0;
    end
  end

  cw_arbiter #(
      .Count(ConnCount)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (sched_request),
      .advance    (select_build),
      .grant      (sched_grant),
      .grant_index(sched_conn),
      .grant_valid(sched_valid)
  );

  // Choose a command, an acknowledgement or a build, one step a cycle
  assign pend_advance = !step_valid_q || step_ready;
  assign select = enable && (!pend_valid_q || pend_advance);
  assign select_cmd = select && cmd_valid && !conn_busy_q[cmd_data.conn];
  assign select_acked = select && !select_cmd && acked_valid && !acked_stale &&
      !conn_busy_q[acked_data.conn];
  assign select_build = select && !select_cmd && !select_acked && sched_valid && rst_n;
  assign cmd_open = cmd_data.op == CONN_OPEN;
  assign cmd_update = cmd_data.op == CONN_UPDATE;

  assign cmd_ready = select && !conn_busy_q[cmd_data.conn];
  assign acked_ready = acked_stale || (select && !(cmd_valid && !conn_busy_q[cmd_data.conn]) &&
      !conn_busy_q[acked_data.conn]);

  // Count the opens of each connection, as tcptx does, and drop a released slot that tcptx
  // reported for an earlier use of the connection
  assign acked_stale = acked_valid && acked_data.open_count != open_count_q[acked_data.conn];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned conn = 0; conn < ConnCount; conn++) begin
        open_count_q[conn] <= '0;
      end
    end else if (select_cmd && cmd_open) begin
      open_count_q[cmd_data.conn] <= open_count_q[cmd_data.conn] + 1'b1;
    end
  end

  assign open_count = open_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      conn_busy_q <= '0;
      room_q <= '0;
      open_q <= '0;
    end else begin
      if (finish_valid) begin
        conn_busy_q[finish.conn] <= 1'b0;
        if (finish.room_valid) begin
          room_q[finish.conn] <= finish.room;
        end
      end
      if (select_cmd && cmd_open) begin
        conn_busy_q[cmd_data.conn] <= 1'b1;
        open_q[cmd_data.conn] <= 1'b1;
      end else if (select_cmd && cmd_update) begin
        conn_busy_q[cmd_data.conn] <= 1'b1;
      end else if (select_cmd && cmd_data.op != CONN_FIN) begin
        open_q[cmd_data.conn] <= 1'b0;
      end
      if (select_acked) begin
        conn_busy_q[acked_data.conn] <= 1'b1;
      end
      if (select_build) begin
        conn_busy_q[sched_conn] <= 1'b1;
      end
    end
  end

  // Hold the chosen step while its head is read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
    end else if (select_cmd && (cmd_open || cmd_update)) begin
      pend_valid_q <= 1'b1;
    end else if (select_acked || select_build) begin
      pend_valid_q <= 1'b1;
    end else if (pend_advance) begin
      pend_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (select_cmd && cmd_open) begin
      pend_q <= '0;
      pend_q.kind <= STEP_OPEN;
      pend_q.conn <= cmd_data.conn;
    end else if (select_cmd && cmd_update) begin
      pend_q <= '0;
      pend_q.kind <= STEP_UPDATE;
      pend_q.conn <= cmd_data.conn;
    end else if (select_acked) begin
      pend_q <= '0;
      pend_q.kind <= STEP_ACK;
      pend_q.conn <= acked_data.conn;
      pend_q.acked_slot <= acked_data.acked_slot;
    end else if (select_build) begin
      pend_q <= '0;
      pend_q.kind <= STEP_BUILD;
      pend_q.conn <= sched_conn;
      pend_q.discard <= !open_q[sched_conn];
    end
  end

  // Read the head item as the step moves on
  assign item_read = pend_valid_q && pend_advance && pend_q.kind == STEP_BUILD;
  assign item_read_index = head_read_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_valid_q <= 1'b0;
    end else if (pend_advance) begin
      step_valid_q <= pend_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pend_valid_q && pend_advance) begin
      step_q <= pend_q;
      if (pend_q.kind == STEP_BUILD) begin
        step_q.item_index <= head_read_data;
      end
    end
  end

  // The item word arrives one cycle after its read
  always_comb begin
    step = step_q;
    step.item = item_read_data;
    if (step_q.kind == STEP_BUILD && item_read_data.open_count != open_count_q[step_q.conn]) begin
      step.discard = 1'b1;
    end
  end
  assign step_valid = step_valid_q;

  // Forget the acknowledgement list of a connection that stops
  assign ack_clear = select_cmd && !cmd_open && !cmd_update && cmd_data.op != CONN_FIN;
  assign ack_clear_conn = cmd_data.conn;

  // Answer backlog
  // A request that takes no command window slot can still cause one of these answers, so a
  // connection that floods such requests is held back by its receive window instead.
  localparam int unsigned AnswerCountWidth = $clog2(PoolCount + 1);
  typedef logic [AnswerCountWidth-1:0] answer_count_t;

  function automatic logic is_answer(tx_work_kind_e kind, logic status_replay);
    return kind inside {TXW_PING_ECHO, TXW_REJECT, TXW_DATA_RESEND} ||
        (kind == TXW_FIRMWARE && status_replay);
  endfunction

  logic          [PoolCount-1:0] answer_item_q;
  logic                          answer_append;
  logic                          answer_pop;
  logic                          answer_clear;
  pool_index_t                   pop_pool_index;
  logic                          count_up_q;
  conn_t                         count_up_conn_q;
  logic                          count_down_q;
  conn_t                         count_down_conn_q;
  logic                          count_clear_q;
  conn_t                         count_clear_conn_q;
  answer_count_t                 answer_count_q    [ConnCount];
  answer_count_t                 answer_count_next [ConnCount];
  logic          [ConnCount-1:0] answer_backlog_q;

  // Mark the pool items that hold an answer
  assign pop_pool_index = pool_index_t'(finish.item_index - item_index_t'(TaskCount));

  always_ff @(posedge clk) begin
    if (append && in_pool_q) begin
      answer_item_q[pool_free] <= is_answer(in_item_q.kind, in_item_q.status_replay);
    end
  end

  // Count an answer of an open connection as it is appended, and uncount it at its pop while the
  // connection is still open under the same open count. A stop or an open starts the count afresh,
  // and the items left from before it are discarded without being uncounted.
  assign answer_append = append && in_pool_q && open_q[append_conn] &&
      is_answer(in_item_q.kind, in_item_q.status_replay);
  assign answer_pop = pop && finish.item_index >= item_index_t'(TaskCount) &&
      answer_item_q[pop_pool_index] && open_q[finish.conn] &&
      finish.item.open_count == open_count_q[finish.conn];
  assign answer_clear = select_cmd && !cmd_update && cmd_data.op != CONN_FIN;

  // Register the events, so the counters sit behind flops only
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_up_q <= 1'b0;
      count_down_q <= 1'b0;
      count_clear_q <= 1'b0;
    end else begin
      count_up_q <= answer_append;
      count_down_q <= answer_pop;
      count_clear_q <= answer_clear;
    end
  end

  always_ff @(posedge clk) begin
    count_up_conn_q <= append_conn;
    count_down_conn_q <= finish.conn;
    count_clear_conn_q <= cmd_data.conn;
  end

  // Update every counter, a clear winning over the events of its own cycle
  always_comb begin
    for (int unsigned conn = 0; conn < ConnCount; conn++) begin
      answer_count_next[conn] = answer_count_q[conn];
      if (count_up_q && count_up_conn_q == conn_t'(conn)) begin
        answer_count_next[conn] = answer_count_next[conn] + 1'b1;
      end
      // An item left from four opens earlier carries the current open count again, so its pop
      // must not take the count below zero and hold the connection for good
      if (count_down_q && count_down_conn_q == conn_t'(conn) &&
          answer_count_next[conn] != '0) begin
        answer_count_next[conn] = answer_count_next[conn] - 1'b1;
      end
      if (count_clear_q && count_clear_conn_q == conn_t'(conn)) begin
        answer_count_next[conn] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_backlog_q <= '0;
      for (int unsigned conn = 0; conn < ConnCount; conn++) begin
        answer_count_q[conn] <= '0;
      end
    end else begin
      for (int unsigned conn = 0; conn < ConnCount; conn++) begin
        answer_count_q[conn] <= answer_count_next[conn];
        answer_backlog_q[conn] <= answer_count_next[conn] >=
            answer_count_t'(AnswerHoldItems);
      end
    end
  end

  assign answer_backlog = answer_backlog_q;

  // Keep the clock running until a registered event has reached its counter
  assign busy = (|list_valid_q) || in_valid_q || pend_valid_q || step_valid_q || (|conn_busy_q) ||
      advance_q || count_up_q || count_down_q || count_clear_q;

endmodule
