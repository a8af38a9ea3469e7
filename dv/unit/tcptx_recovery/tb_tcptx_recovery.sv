// ACK processing recovery testbench

module tb_tcptx_recovery;
  import cw_pkg::*;
  import cw_tcptx_pkg::*;

  localparam logic [31:0] CwndLimit = 32'h4000_0000;

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  cw_cfg_t         cfg;
  logic            in_valid;
  work_t           in_work;
  logic            out_valid;
  work_t           out_work;
  logic            pipe_in_valid;
  pipe_in_t        pipe_in;
  early_t          early;
  early_t          early_sample;
  // The settled fields are checked through the context of out_work
  // verilator lint_off UNUSEDSIGNAL
  logic            settled_valid;
  settled_t        settled;
  // verilator lint_on UNUSEDSIGNAL
  logic            pipe_valid;
  logic     [31:0] pipe;
  logic     [31:0] pipe_outstanding;
  logic            pipe_board_empty;

  // Keepalive times are not checked here
  // verilator lint_off UNUSEDSIGNAL
  logic     [31:0] keepalive_idle_us;
  logic     [31:0] keepalive_interval_us;
  // verilator lint_on UNUSEDSIGNAL

  always #5 clk = !clk;

  cw_tcptx_ackproc dut (
      .clk       (clk),
      .free_clk  (clk),
      .rst_n     (rst_n),
      .advance   (1'b1),
      .cfg       (cfg),
      .in_valid  (in_valid),
      .in_work   (in_work),
      .out_valid (out_valid),
      .out_work  (out_work),
      .pipe_valid(pipe_in_valid),
      .pipe_in   (pipe_in),
      .early     (early),
      .keepalive_idle_us(keepalive_idle_us),
      .keepalive_interval_us(keepalive_interval_us),
      .settled_valid(settled_valid),
      .settled   (settled)
  );

  cw_tcptx_pipe u_pipe (
      .clk        (clk),
      .rst_n      (rst_n),
      .advance    (1'b1),
      .in_valid   (pipe_in_valid),
      .in_data    (pipe_in),
      .out_valid  (pipe_valid),
      .pipe       (pipe),
      .outstanding(pipe_outstanding),
      .board_empty(pipe_board_empty),
      .cursor_lost(cursor_lost)
  );

  // IsLost at the cursor leaves the pipe estimate two stages after its input
  logic cursor_lost;
  logic cursor_lost_sample;
  always @(posedge clk) begin
    if (u_pipe.valid_q[1]) begin
      cursor_lost_sample <= cursor_lost;
    end
  end

  // Run settings
  int unsigned seed = 1;
  int unsigned operations = 20000;
  int unsigned mss = 1460;
  int unsigned sack = 0;

  // Reference sender, one ACK at a time (RFC 5681, 6582 and 3465, and RFC 6675 with SACK)
  typedef struct {
    seq_t        snd_una;
    seq_t        snd_max;
    logic [31:0] snd_wnd;
    logic [31:0] cwnd;
    logic [31:0] ssthresh;
    logic [31:0] bytes_acked;
    seq_t        recover;
    int unsigned dupacks;
    bit          in_recovery;
    bit          retx_pending;
    seq_t        high_rxt;
  } model_t;

  model_t model;
  int unsigned entries_done = 0;
  int unsigned recoveries = 0;
  int unsigned partial_acks = 0;
  int unsigned full_acks = 0;
  int unsigned folded_runs = 0;
  int unsigned blocked_entries = 0;
  int unsigned sack_entries = 0;
  int unsigned pipe_checks = 0;
  int unsigned pipe_lost_holes = 0;
  int unsigned pipe_several_lost = 0;
  int unsigned pipe_retransmitted = 0;
  int unsigned dsack_blocks = 0;
  int unsigned kept_blocks = 0;
  int unsigned trimmed_boards = 0;
  int unsigned partial_below_rxt = 0;
  int unsigned limited_windows = 0;
  int unsigned below_top = 0;
  int unsigned rescues_ready = 0;
  int unsigned rescues_sent = 0;
  int unsigned cursor_lost_checks = 0;
  int unsigned overlapping_boards = 0;
  int unsigned partial_below_rescue = 0;
  seq_t stream_end;

  // Blocks carried by the ACK under test, and the reference scoreboard
  seq_t offered_left[$];
  seq_t offered_right[$];
  seq_t board_left[$];
  seq_t board_right[$];

  function automatic logic [31:0] max32(logic [31:0] a, logic [31:0] b);
    return a > b ? a : b;
  endfunction

  function automatic logic [31:0] min32(logic [31:0] a, logic [31:0] b);
    return a < b ? a : b;
  endfunction

  // Merge the offered blocks into the scoreboard. An offered block counts if it lies in
  // (ack, snd_max], except a first block inside the second (a D-SACK). A stored block stays if it
  // is still above the ack and no counted block overlaps or touches it. The lowest four are
  // kept, and the entry decision sees them all.
  function automatic void model_board(seq_t ack, output int unsigned union_count,
                                      output logic [31:0] union_bytes);
    seq_t all_left [$];
    seq_t all_right[$];
    bit   counted  [$];
    foreach (offered_left[i]) begin
      counted.push_back(seq_lt(ack, offered_left[i]) && seq_lt(offered_left[i], offered_right[i]) &&
                        seq_le(offered_right[i], model.snd_max));
    end
    if (offered_left.size() >= 2 && seq_le(offered_left[1], offered_left[0]) &&
        seq_le(offered_right[0], offered_right[1])) begin
      counted[0] = 0;
      dsack_blocks++;
    end
    foreach (board_left[s]) begin
      bit replaced;
      replaced = 0;
      foreach (offered_left[i]) begin
        if (counted[i] && seq_le(offered_left[i], board_right[s]) &&
            seq_le(board_left[s], offered_right[i])) begin
          replaced = 1;
        end
      end
      if (seq_lt(ack, board_left[s]) && !replaced) begin
        all_left.push_back(board_left[s]);
        all_right.push_back(board_right[s]);
        if (offered_left.size() != 0) kept_blocks++;
      end
    end
    foreach (offered_left[i]) begin
      if (counted[i]) begin
        all_left.push_back(offered_left[i]);
        all_right.push_back(offered_right[i]);
      end
    end
    union_count = all_left.size();
    union_bytes = 0;
    foreach (all_left[i]) union_bytes = union_bytes + (all_right[i] - all_left[i]);
    if (union_count > SackBlocks) trimmed_boards++;

    // insertion by left edge, then keep the lowest four
    board_left.delete();
    board_right.delete();
    foreach (all_left[i]) begin
      int unsigned place;
      place = 0;
      while (place < board_left.size() && seq_le(board_left[place], all_left[i])) begin
        place++;
      end
      board_left.insert(place, all_left[i]);
      board_right.insert(place, all_right[i]);
    end
    while (board_left.size() > SackBlocks) begin
      void'(board_left.pop_back());
      void'(board_right.pop_back());
    end
  endfunction

  // IsLost(snd_una) of RFC 6675, section 4
  function automatic bit model_lost(int unsigned union_count, logic [31:0] union_bytes);
    return union_count >= 3 || union_bytes > 2 * mss;
  endfunction

  // SetPipe of RFC 6675, section 4, over the reference scoreboard. The blocks are merged into
  // disjoint sequences first. Every unSACKed byte counts unless IsLost holds for it, and a lost
  // byte below HighRxt counts once for its retransmission.
  function automatic logic [31:0] model_pipe(output int unsigned lost_holes);
    seq_t seq_left[$];
    seq_t seq_right[$];
    seq_t from;
    logic [31:0] pipe_sum;
    lost_holes = 0;
    foreach (board_left[i]) begin
      if (seq_left.size() != 0 && seq_le(board_left[i], seq_right[$])) begin
        if (seq_lt(seq_right[$], board_right[i])) begin
          seq_right[$] = board_right[i];
        end
      end else begin
        seq_left.push_back(board_left[i]);
        seq_right.push_back(board_right[i]);
      end
    end
    pipe_sum = 0;
    from = model.snd_una;
    foreach (seq_left[i]) begin
      int unsigned above_count;
      logic [31:0] above_bytes;
      above_count = 0;
      above_bytes = 0;
      for (int unsigned j = i; j < seq_left.size(); j++) begin
        above_count++;
        above_bytes = above_bytes + (seq_right[j] - seq_left[j]);
      end
      if (seq_lt(from, seq_left[i])) begin
        if (above_count >= 3 || above_bytes > 2 * mss) begin
          lost_holes++;
          // the retransmitted part, [from, min(hole end, HighRxt))
          if (seq_lt(from, model.high_rxt)) begin
            pipe_sum = pipe_sum +
                (seq_lt(model.high_rxt, seq_left[i]) ? model.high_rxt - from : seq_left[i] - from);
          end
        end else begin
          pipe_sum = pipe_sum + (seq_left[i] - from);
        end
      end
      from = seq_right[i];
    end
    pipe_sum = pipe_sum + (model.snd_max - from);
    return pipe_sum;
  endfunction

  // Apply one ACK segment to the reference sender
  function automatic void model_ack(seq_t ack, logic [31:0] window, bit no_payload, bit last);
    logic [31:0] acked;
    bit duplicate;
    bit lost;
    bit entered;
    duplicate = no_payload && ack == model.snd_una && model.snd_una != model.snd_max &&
        window == model.snd_wnd;
    lost = 1'b0;
    entered = 1'b0;
    if (seq_le(model.snd_una, ack) && seq_le(ack, model.snd_max)) begin
      model.snd_wnd = window;
      // only the last of a folded run brings its blocks to the design
      if (sack != 0 && last) begin
        int unsigned union_count;
        logic [31:0] union_bytes;
        model_board(ack, union_count, union_bytes);
        lost = model_lost(union_count, union_bytes);
      end
    end
    if (seq_lt(model.snd_una, ack) && seq_le(ack, model.snd_max)) begin
      acked = ack - model.snd_una;
      model.snd_una = ack;
      model.dupacks = 0;
      if (model.in_recovery) begin
        // with SACK, cwnd stays at ssthresh through recovery and pipe limits the sender, and
        // bytes_acked holds RescueRxt
        if (sack == 0) begin
          model.bytes_acked = 0;
        end
        if (seq_le(model.recover, ack)) begin
          model.in_recovery = 0;
          model.retx_pending = 0;
          model.high_rxt = ack;
          model.bytes_acked = 0;
          if (sack == 0) begin
            model.cwnd = min32(model.ssthresh, max32(model.snd_max - ack, mss) + mss);
          end
          full_acks++;
        end else begin
          if (sack == 0) begin
            model.cwnd = (model.cwnd > acked ? model.cwnd - acked : 0) + (acked >= mss ? mss : 0);
            model.cwnd = max32(model.cwnd, mss);
          end
          // NextSeg has already sent what lies below HighRxt, and after the rescue only
          // NextSeg resends
          if (sack == 0 || (seq_le(model.high_rxt, ack) && !seq_lt(ack, model.bytes_acked))) begin
            model.retx_pending = 1;
          end else if (seq_le(model.high_rxt, ack)) begin
            partial_below_rescue++;
          end else begin
            partial_below_rxt++;
          end
          partial_acks++;
        end
      end else if (model.cwnd < model.ssthresh) begin
        model.cwnd = model.cwnd + min32(acked, 2 * mss);
      end else begin
        model.bytes_acked = model.bytes_acked + acked;
        if (model.bytes_acked >= model.cwnd) begin
          model.bytes_acked = model.bytes_acked - model.cwnd;
          model.cwnd = model.cwnd + mss;
        end
      end
    end else if (duplicate) begin
      if (model.dupacks < 7) begin
        model.dupacks++;
      end
      if (model.in_recovery) begin
        if (sack == 0) begin
          model.cwnd = model.cwnd + mss;
        end
      end else if (model.dupacks == 3) begin
        if (seq_lt(model.recover, ack)) begin
          model.ssthresh = max32((model.snd_max - model.snd_una) / 2, 2 * mss);
          model.cwnd = sack != 0 ? model.ssthresh : model.ssthresh + 3 * mss;
          model.high_rxt = model.snd_una;
          model.bytes_acked = sack != 0 ? model.snd_una : 0;
          model.recover = model.snd_max;
          model.in_recovery = 1;
          model.retx_pending = 1;
          entered = 1'b1;
          recoveries++;
        end else begin
          blocked_entries++;
        end
      end
    end
    // a scoreboard that shows snd_una lost starts recovery too (RFC 6675, section 5)
    if (lost && !entered && !model.in_recovery && seq_lt(model.recover, ack)) begin
      model.ssthresh = max32((model.snd_max - model.snd_una) / 2, 2 * mss);
      model.cwnd = sack != 0 ? model.ssthresh : model.ssthresh + model.dupacks * mss;
      model.high_rxt = model.snd_una;
      model.bytes_acked = model.snd_una;
      model.recover = model.snd_max;
      model.in_recovery = 1;
      model.retx_pending = 1;
      recoveries++;
      sack_entries++;
    end
    if (model.cwnd > CwndLimit) begin
      model.cwnd = CwndLimit;
    end
  endfunction

  function automatic void fail(string message);
    $display("ERROR after %0d entries: %s", entries_done, message);
    $fatal(1, "tb_tcptx_recovery: %s", message);
  endfunction

  // Send one operation through the pipeline and return the context it writes
  task automatic run_op(input op_t op, input tcp_tx_ctx_t ctx, output work_t result);
    work_t w;
    int unsigned wait_cycles;
    w = '0;
    w.op = op;
    w.ctx = ctx;
    w.cfg.mss = 16'(mss);
    w.cfg.hdr.sack_enabled = sack != 0;
    w.now = time_us_t'(entries_done);
    @(negedge clk);
    in_valid = 1'b1;
    in_work  = w;
    #1 early_sample = early;
    @(negedge clk);
    in_valid = 1'b0;
    wait_cycles = 0;
    while (!out_valid) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 10) begin
        fail("no result from the pipeline");
      end
    end
    result = out_work;

    // Fold in the early fields, which the context pipeline keeps beside the stages
    result.ctx = with_early(result.ctx, early_sample);
  endtask

  function automatic void compare(work_t work);
    string field;
    tcp_tx_ctx_t ctx;
    seq_t high_rxt;
    logic [31:0] cwnd_limit;
    bit below;
    bit new_ready;
    bit rescue_ready;
    ctx = work.ctx;

    // HighRxt below snd_una stands at snd_una
    high_rxt = seq_lt(model.snd_una, model.high_rxt) ? model.high_rxt : model.snd_una;
    cwnd_limit = model.cwnd;
    if (!model.in_recovery && (model.dupacks == 1 || model.dupacks == 2)) begin
      cwnd_limit = model.cwnd + 2 * mss;
      limited_windows++;
    end
    below = board_left.size() != 0 && seq_lt(high_rxt, board_right[board_left.size()-1]);
    new_ready = seq_lt(model.snd_max, stream_end) && model.snd_max - model.snd_una < model.snd_wnd;
    rescue_ready = sack != 0 && model.in_recovery && !below && !new_ready &&
        seq_lt(model.bytes_acked, model.snd_una) && seq_lt(high_rxt, model.snd_max);
    if (below) below_top++;
    if (rescue_ready) rescues_ready++;

    field = "";
    if (ctx.snd_una != model.snd_una) field = "snd_una";
    else if (seq_t'(ctx.ext.rxt_len) != high_rxt - model.snd_una) field = "rxt_len";
    else if (work.cwnd_limit != cwnd_limit) field = "cwnd_limit";
    else if (work.rxt_below_top != below) field = "rxt_below_top";
    else if (work.rescue_ready != rescue_ready) field = "rescue_ready";
    else if (ctx.cwnd != model.cwnd) field = "cwnd";
    else if (ctx.ssthresh != model.ssthresh) field = "ssthresh";
    else if (ctx.recover != model.recover) field = "recover";
    else if (ctx.in_recovery != model.in_recovery) field = "in_recovery";
    else if (ctx.ext.retx_pending != model.retx_pending) field = "retx_pending";
    else if (32'(ctx.dupacks) != model.dupacks) field = "dupacks";
    else if (ctx.bytes_acked != model.bytes_acked) field = "bytes_acked";
    else if (32'(ctx.sack_count) != board_left.size()) field = "sack_count";
    else begin
      // left edges in order; blocks that share a left edge may come in either order
      logic [63:0] design_blocks[$];
      logic [63:0] model_blocks [$];
      foreach (board_left[i]) begin
        if (ctx.sack_board[i].left != board_left[i]) begin
          field = $sformatf("sack_board[%0d]", i);
        end
        design_blocks.push_back({ctx.sack_board[i].left, ctx.sack_board[i].right});
        model_blocks.push_back({board_left[i], board_right[i]});
      end
      design_blocks.sort();
      model_blocks.sort();
      if (design_blocks != model_blocks) begin
        field = "sack_board";
      end
    end
    if (field != "") begin
      $display(
          "  design: una %0d max %0d cwnd %0d ssthresh %0d recover %0d rec %0d retx %0d dup %0d ba %0d",
          ctx.snd_una, ctx.snd_max, ctx.cwnd, ctx.ssthresh, ctx.recover, ctx.in_recovery,
          ctx.ext.retx_pending, ctx.dupacks, ctx.bytes_acked);
      $display(
          "  model:  una %0d max %0d cwnd %0d ssthresh %0d recover %0d rec %0d retx %0d dup %0d ba %0d",
          model.snd_una, model.snd_max, model.cwnd, model.ssthresh, model.recover,
          model.in_recovery, model.retx_pending, model.dupacks, model.bytes_acked);
      for (int unsigned b = 0; b < SackBlocks; b++) begin
        $display("  design block %0d: %0d to %0d", b, ctx.sack_board[b].left,
                 ctx.sack_board[b].right);
      end
      foreach (board_left[b]) begin
        $display("  model block %0d: %0d to %0d", b, board_left[b], board_right[b]);
      end
      foreach (offered_left[b]) begin
        $display("  offered block %0d: %0d to %0d", b, offered_left[b], offered_right[b]);
      end
      $display("  design count %0d, model count %0d, rxt_len %0d, below top %0d, rescue %0d",
               ctx.sack_count, board_left.size(), ctx.ext.rxt_len, work.rxt_below_top,
               work.rescue_ready);
      fail($sformatf("%s differs from the reference", field));
    end
  endfunction

  // Wait for the pipe estimate of the operation and compare it with the reference
  // IsLost of the first unSACKed byte at or above HighRxt (RFC 6675, section 4), over the union
  // of the blocks. The design takes the blocks as disjoint, so it may only see a hole lost
  // sooner when the blocks overlap or touch.
  function automatic void check_cursor_lost();
    seq_t seq_left[$];
    seq_t seq_right[$];
    seq_t cursor;
    seq_t reach;
    int unsigned above_count;
    logic [31:0] above_bytes;
    bit lost;
    bit disjoint;
    disjoint = 1'b1;
    foreach (board_left[i]) begin
      if (seq_left.size() != 0 && seq_le(board_left[i], seq_right[$])) begin
        if (seq_lt(seq_right[$], board_right[i])) begin
          seq_right[$] = board_right[i];
        end
      end else begin
        seq_left.push_back(board_left[i]);
        seq_right.push_back(board_right[i]);
      end
      if (i != 0 && seq_le(board_left[i], reach)) disjoint = 1'b0;
      if (i == 0 || seq_lt(reach, board_right[i])) reach = board_right[i];
    end
    cursor = seq_lt(model.snd_una, model.high_rxt) ? model.high_rxt : model.snd_una;
    above_count = 0;
    above_bytes = 0;
    foreach (seq_left[i]) begin
      if (seq_lt(cursor, seq_left[i])) begin
        above_count++;
        above_bytes = above_bytes + (seq_right[i] - seq_left[i]);
      end
    end
    lost = above_count >= 3 || above_bytes > 2 * mss;
    if (lost && !cursor_lost_sample) begin
      fail($sformatf("cursor at %0d not seen lost, %0d sequences and %0d bytes above it",
                     cursor - model.snd_una, above_count, above_bytes));
    end
    if (disjoint && !lost && cursor_lost_sample) begin
      fail($sformatf("cursor at %0d seen lost, %0d sequences and %0d bytes above it",
                     cursor - model.snd_una, above_count, above_bytes));
    end
    if (lost) cursor_lost_checks++;
    if (!disjoint) overlapping_boards++;
  endfunction

  task automatic check_pipe();
    int unsigned wait_cycles;
    int unsigned lost_holes;
    logic [31:0] expected;
    wait_cycles = 0;
    while (!pipe_valid) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 10) begin
        fail("no pipe estimate");
      end
    end
    check_cursor_lost();
    expected = model_pipe(lost_holes);
    if (pipe != expected) begin
      foreach (board_left[b]) begin
        $display("  model block %0d: %0d to %0d", b, board_left[b] - model.snd_una,
                 board_right[b] - model.snd_una);
      end
      $display("  una %0d max %0d high_rxt %0d, lost holes %0d", model.snd_una,
               model.snd_max - model.snd_una, model.high_rxt - model.snd_una, lost_holes);
      fail($sformatf("pipe %0d, reference %0d", pipe, expected));
    end
    pipe_checks++;
    if (lost_holes != 0) begin
      pipe_lost_holes++;
    end
    if (lost_holes >= 2) begin
      pipe_several_lost++;
    end
    if (lost_holes != 0 && seq_lt(model.snd_una, model.high_rxt)) begin
      pipe_retransmitted++;
    end
  endtask

  initial begin
    tcp_tx_ctx_t ctx;
    work_t result;
    op_t op;
    seq_t ack;
    seq_t iss;
    logic [31:0] window;
    int unsigned run_length;
    bit no_payload;
    bit first_pure;
    int unsigned repeats;
    int unsigned block_count;
    seq_t edge_seq;
    seq_t left_seq;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("operations=%d", operations));
    void'($value$plusargs("mss=%d", mss));
    void'($value$plusargs("sack=%d", sack));
    void'($urandom(seed));
    $display("tb_tcptx_recovery: seed %0d, %0d operations, MSS %0d, SACK %0d", seed, operations,
             mss, sack);

    cfg = '0;
    in_valid = 1'b0;
    in_work = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Start from an open connection near the top of the sequence space
    iss = seq_t'($urandom());
    ctx = '0;
    ctx.state = TCP_ESTABLISHED;
    ctx.snd_una = iss + 1;
    ctx.snd_nxt = iss + 1;
    ctx.snd_max = iss + 1;
    ctx.snd_wnd = 32'd65535 << 4;
    ctx.cwnd = 4 * mss;
    ctx.ssthresh = CwndLimit;
    ctx.recover = iss;
    ctx.snd_wl1 = 32'd1000;
    ctx.snd_wl2 = iss + 1;
    ctx.stream_end = iss + 1;
    stream_end = iss + 1;
    model = '{
        snd_una: iss + 1,
        snd_max: iss + 1,
        snd_wnd: ctx.snd_wnd,
        cwnd: ctx.cwnd,
        ssthresh: CwndLimit,
        bytes_acked: 0,
        recover: iss,
        dupacks: 0,
        in_recovery: 0,
        retx_pending: 0,
        high_rxt: iss + 1
    };

    for (int unsigned n = 0; n < operations; n++) begin
      // Send new data now and then, as the send decision would, and leave some unsent
      if (model.snd_max - model.snd_una < 64 * mss && $urandom_range(99) < 40) begin
        model.snd_max = model.snd_max + $urandom_range(8 * mss, 1);
        ctx.snd_max   = model.snd_max;
        ctx.snd_nxt   = model.snd_max;
      end
      if ($urandom_range(9) == 0) begin
        stream_end = $urandom_range(1) == 0 ? model.snd_max : model.snd_max + mss;
        ctx.stream_end = stream_end;
      end

      // The retransmission leaves now and then, up to one MSS from snd_una
      if (model.retx_pending && $urandom_range(99) < 50) begin
        int unsigned resent;
        resent               = $urandom_range(mss, 1);
        model.retx_pending   = 0;
        model.high_rxt       = model.snd_una + resent;
        ctx.ext.retx_pending = 1'b0;
        ctx.ext.rxt_len      = rxt_len_t'(resent);
        // in SACK recovery RescueRxt moves to the end of the retransmission from snd_una, at
        // most to RecoveryPoint (RFC 6675, section 5, step 4.3)
        if (sack != 0 && model.in_recovery && seq_lt(model.bytes_acked, model.high_rxt) &&
            seq_lt(model.bytes_acked, model.recover)) begin
          model.bytes_acked = seq_lt(model.recover, model.high_rxt) ? model.recover :
              model.high_rxt;
          ctx.bytes_acked = model.bytes_acked;
        end
      end else if (sack != 0 && model.in_recovery && !model.retx_pending &&
                   seq_lt(model.bytes_acked, model.snd_una) && $urandom_range(99) < 20) begin
        // the rescue sets RescueRxt to RecoveryPoint and leaves HighRxt alone
        model.bytes_acked = model.recover;
        ctx.bytes_acked   = model.recover;
        rescues_sent++;
      end else if (sack != 0 && model.in_recovery && !model.retx_pending &&
                   $urandom_range(99) < 30) begin
        // NextSeg moves HighRxt further up
        seq_t from;
        from = seq_lt(model.snd_una, model.high_rxt) ? model.high_rxt : model.snd_una;
        if (seq_lt(from, model.snd_max)) begin
          model.high_rxt  = from + min32($urandom_range(2 * mss, 1), model.snd_max - from);
          ctx.ext.rxt_len = rxt_len_t'(model.high_rxt - model.snd_una);
        end
      end

      // Pick an ACK: a duplicate, a step forward, an old one or a window change
      window = model.snd_wnd;
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3, 4: ack = model.snd_una;
        5, 6, 7: ack = model.snd_una + $urandom_range(model.snd_max - model.snd_una);
        8: ack = model.snd_una - $urandom_range(3 * mss);
        default: begin
          ack = model.snd_una;
          window = model.snd_wnd + 32'(mss);
        end
      endcase
      no_payload = $urandom_range(9) != 0;

      // Fold a run of repeats into one entry, as the scheduler does
      repeats = $urandom_range(3) == 0 ? $urandom_range(9) : 0;
      if (repeats > 7) begin
        repeats = 7;
      end
      // Offer up to four blocks above the ACK, now and then a stale one
      offered_left.delete();
      offered_right.delete();
      if (sack != 0 && $urandom_range(3) != 0) begin
        edge_seq = ack + $urandom_range(2 * mss);
        block_count = $urandom_range(4, 1);
        for (int unsigned b = 0; b < block_count; b++) begin
          left_seq = edge_seq + $urandom_range(3 * mss, 1);
          edge_seq = left_seq + $urandom_range(3 * mss, 1);
          if ($urandom_range(19) == 0) begin
            left_seq = ack - $urandom_range(mss, 1);
          end
          offered_left.push_back(left_seq);
          offered_right.push_back(edge_seq);
        end
        // report them in a random order, as a receiver reports by recency
        for (int unsigned b = 0; b < block_count; b++) begin
          int unsigned other;
          seq_t swap;
          other = $urandom_range(block_count - 1);
          swap = offered_left[b];
          offered_left[b] = offered_left[other];
          offered_left[other] = swap;
          swap = offered_right[b];
          offered_right[b] = offered_right[other];
          offered_right[other] = swap;
        end
      end

      first_pure = no_payload;
      model_ack(ack, window, no_payload, repeats == 0);
      for (int unsigned r = 0; r < repeats; r++) begin
        model_ack(ack, window, 1'b1, r == repeats - 1);
      end
      if (repeats != 0) begin
        folded_runs++;
      end

      op = '0;
      op.kind = OP_ACK;
      op.ack.ack = ack;
      op.ack.seq = 32'd1000;
      op.ack.window_scaled = window;
      op.ack.payload_len = first_pure ? '0 : frame_len_t'(100);
      op.dup_more = dup_count_t'(repeats);
      op.first_pure = first_pure;
      op.ack.sack_count = 3'(offered_left.size());
      foreach (offered_left[b]) begin
        op.ack.sack[b].left  = offered_left[b];
        op.ack.sack[b].right = offered_right[b];
      end
      run_op(op, ctx, result);
      entries_done = entries_done + 1 + repeats;
      compare(result);
      check_pipe();
      ctx = result.ctx;
    end

    $display(
        "tb_tcptx_recovery: %0d entries, %0d recoveries (%0d from the scoreboard), %0d partial and %0d full ACKs, %0d blocked entries, %0d folded runs",
        entries_done, recoveries, sack_entries, partial_acks, full_acks, blocked_entries,
        folded_runs);
    $display(
        "tb_tcptx_recovery: %0d pipe checks, %0d with a lost hole, %0d with several, %0d with a retransmission in flight",
        pipe_checks, pipe_lost_holes, pipe_several_lost, pipe_retransmitted);
    $display(
        "tb_tcptx_recovery: %0d kept blocks, %0d trimmed boards, %0d D-SACK blocks, %0d partial ACKs below HighRxt, %0d limited transmit windows, %0d cursors below the top block, %0d rescues ready",
        kept_blocks, trimmed_boards, dsack_blocks, partial_below_rxt, limited_windows, below_top,
        rescues_ready);
    $display("tb_tcptx_recovery: %0d rescues sent, %0d partial ACKs above HighRxt below RescueRxt",
             rescues_sent, partial_below_rescue);
    $display("tb_tcptx_recovery: %0d checks with the cursor hole lost, %0d overlapping boards",
             cursor_lost_checks, overlapping_boards);
    if (recoveries < 10 || partial_acks < 10 || full_acks < 10 || folded_runs < 10 ||
        limited_windows < 10 ||
        (sack != 0 && (sack_entries < 10 || pipe_several_lost < 10 || pipe_retransmitted < 10 ||
                       kept_blocks < 10 || trimmed_boards < 10 || partial_below_rxt < 10 ||
                       below_top < 10 || rescues_ready < 10 || partial_below_rescue < 5 ||
                       cursor_lost_checks < 10)))
        begin
      fail("too few recovery cases exercised");
    end
    $display("TEST PASSED");
    $finish;
  end

  // Stop a run that hangs
  int unsigned watchdog_cycles = 20_000_000;
  initial begin
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", watchdog_cycles);
  end

endmodule
