// Release list testbench

// The model indexes and counts with plain integers
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL

module tb_pdutx_ack;
  import cw_pkg::*;
  import cw_pdutx_pkg::*;

  localparam int unsigned MaxConns = 8;
  localparam logic [15:0] RingMask = 16'h00ff;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int unsigned seed;
  int unsigned job_target;
  int unsigned stall_percent;
  int unsigned clear_per_mille;
  int unsigned append_percent;
  int unsigned conn_count;
  longint unsigned cycle = 0;
  int unsigned errors = 0;

  // Unit ports
  logic       append_valid;
  ack_entry_t append;
  logic       clear_valid;
  conn_t      clear_conn;
  logic       drain_valid;
  logic       drain_ready;
  drain_job_t drain;
  logic       done_valid;
  logic       done_ready;
  tx_done_t   done;
  logic       busy;

  cw_pdutx_ack u_ack (
      .clk         (clk),
      .rst_n       (rst_n),
      .append_valid(append_valid),
      .append      (append),
      .clear_valid (clear_valid),
      .clear_conn  (clear_conn),
      .drain_valid (drain_valid),
      .drain_ready (drain_ready),
      .drain       (drain),
      .done_valid  (done_valid),
      .done_ready  (done_ready),
      .done        (done),
      .busy        (busy)
  );

  // Reference model: the release list of each connection, in append order
  typedef struct {
    int unsigned task_index;
    logic [15:0] slot;
    sn_t         stat_sn;
  } entry_m;

  entry_m      lists          [MaxConns][$];
  logic [15:0] next_slot      [MaxConns];
  logic [15:0] acked          [MaxConns];
  bit          in_use         [TaskCount];
  drain_job_t  jobs           [$];

  // An append joins its list one cycle after it arrives
  bit          pending_valid;
  int unsigned pending_conn;
  entry_m      pending_entry;

  int unsigned jobs_issued = 0;
  int unsigned jobs_pushed = 0;
  int unsigned jobs_done = 0;
  int unsigned releases = 0;
  int unsigned appends = 0;
  int unsigned clears = 0;
  int unsigned head_port_waits = 0;
  int unsigned tail_forwards = 0;
  int unsigned link_forwards = 0;
  int unsigned walks_disturbed = 0;
  int unsigned done_waits = 0;

  // Release offered but not taken on the last clock
  bit          done_offered = 1'b0;
  bit          clear_seen = 1'b0;
  tx_done_t    done_offer;

  function automatic bit passes(logic [15:0] slot, drain_job_t job);
    return ((slot - job.old_acked) & job.mask) < ((job.new_acked - job.old_acked) & job.mask);
  endfunction

  function automatic int free_task();
    int unsigned start;
    start = $urandom_range(TaskCount - 1);
    for (int unsigned offset = 0; offset < TaskCount; offset++) begin
      if (!in_use[(start + offset) % TaskCount]) return (start + offset) % TaskCount;
    end
    return -1;
  endfunction

  task automatic fail(string message);
    errors++;
    $display("tb_pdutx_ack: ERROR at cycle %0d: %s", cycle, message);
  endtask

  task automatic drop_list(int unsigned conn);
    foreach (lists[conn][index]) in_use[lists[conn][index].task_index] = 1'b0;
    lists[conn].delete();
  endtask

  // Check the cycle that just ended, then update the model in the unit's order
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // Count the hazard paths taken
      if (u_ack.pend_q && u_ack.append_here && u_ack.append_sets_head) head_port_waits++;
      if (u_ack.tail_forward_q && u_ack.append_here) tail_forwards++;
      if (u_ack.link_forward_q && done_valid && done_ready) link_forwards++;
      if (u_ack.job_clear && u_ack.state_q != 2'd0) walks_disturbed++;

      // Check that a release waiting for ready is held unchanged
      if (done_offered && !clear_seen) begin
        if (!done_valid) begin
          fail($sformatf("release of task %0d withdrawn before it was taken",
                         done_offer.task_index));
        end else if (done !== done_offer) begin
          fail($sformatf("release of task %0d changed to task %0d before it was taken",
                         done_offer.task_index, done.task_index));
        end
      end
      done_offered = done_valid && !done_ready;
      if (done_offered) done_waits++;
      done_offer = done;

      // A clear may withdraw the release of its connection, so skip the next check after one
      clear_seen = clear_valid;

      // Check a release against the head of the job's list
      if (done_valid && done_ready) begin
        if (jobs.size() == 0) begin
          fail("release without a job");
        end else if (lists[jobs[0].conn].size() == 0) begin
          fail($sformatf("release of task %0d from the empty list of connection %0d",
                         done.task_index, jobs[0].conn));
        end else begin
          entry_m head;
          head = lists[jobs[0].conn][0];
          if (done.kind != TXDONE_ACKED || done.task_index != head.task_index ||
              done.stat_sn != head.stat_sn) begin
            fail($sformatf("connection %0d released task %0d StatSN %0h, model head is %0d %0h",
                           jobs[0].conn, done.task_index, done.stat_sn, head.task_index,
                           head.stat_sn));
          end
          if (!passes(head.slot, jobs[0])) begin
            fail($sformatf("task %0d released with slot %0h outside %0h..%0h", head.task_index,
                           head.slot, jobs[0].old_acked, jobs[0].new_acked));
          end
          in_use[head.task_index] = 1'b0;
          void'(lists[jobs[0].conn].pop_front());
          releases++;
        end
      end

      // Check that a finished job left nothing behind that it should have released
      if (u_ack.job_pop) begin
        if (jobs.size() == 0) begin
          fail("job finished without a job");
        end else begin
          if (u_ack.state_q == 2'd1 && lists[jobs[0].conn].size() != 0) begin
            fail($sformatf("job on connection %0d ended on a list of %0d tasks", jobs[0].conn,
                           lists[jobs[0].conn].size()));
          end
          if (u_ack.state_q == 2'd3 && !u_ack.disturbed_q) begin
            if (lists[jobs[0].conn].size() == 0) begin
              fail($sformatf("job on connection %0d checked an empty list", jobs[0].conn));
            end else if (passes(lists[jobs[0].conn][0].slot, jobs[0])) begin
              fail($sformatf("job on connection %0d stopped at task %0d, which it passes",
                             jobs[0].conn, lists[jobs[0].conn][0].task_index));
            end
          end
          void'(jobs.pop_front());
          jobs_done++;
        end
      end

      // Apply last cycle's append, then the clear
      if (pending_valid) begin
        if (clear_valid && clear_conn == pending_conn) begin
          in_use[pending_entry.task_index] = 1'b0;
        end else begin
          lists[pending_conn].push_back(pending_entry);
        end
        pending_valid = 1'b0;
      end
      if (clear_valid) begin
        drop_list(clear_conn);
        clears++;
      end

      // Take this cycle's append and job
      if (append_valid) begin
        entry_m entry;
        entry.task_index = append.task_index;
        entry.slot = append.slot;
        entry.stat_sn = append.stat_sn;
        if (clear_valid && clear_conn == append.conn) begin
          in_use[append.task_index] = 1'b0;
        end else begin
          pending_valid = 1'b1;
          pending_conn = append.conn;
          pending_entry = entry;
        end
        appends++;
      end
      if (drain_valid && drain_ready) begin
        jobs.push_back(drain);
        jobs_pushed++;
      end
    end
  end

  // Drive the next cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      append_valid <= 1'b0;
      clear_valid  <= 1'b0;
      drain_valid  <= 1'b0;
      done_ready   <= 1'b0;
    end else begin
      int unsigned conn;
      int          task_index;

      done_ready <= $urandom_range(99) >= stall_percent;

      // Append the next slot of a connection with ring room
      append_valid <= 1'b0;
      conn = $urandom_range(conn_count - 1);
      task_index = free_task();
      if (jobs_issued < job_target && $urandom_range(99) < append_percent && task_index >= 0 &&
          ((next_slot[conn] - acked[conn]) & RingMask) < RingMask - 8) begin
        next_slot[conn] = next_slot[conn] + 16'($urandom_range(1, 3));
        in_use[task_index] = 1'b1;
        append_valid <= 1'b1;
        append.conn <= conn_t'(conn);
        append.task_index <= task_t'(task_index);
        append.slot <= next_slot[conn] - 16'd1;
        append.stat_sn <= $urandom;
      end

      // Stop a connection now and then
      clear_valid <= 1'b0;
      if ($urandom_range(999) < clear_per_mille) begin
        clear_valid <= 1'b1;
        clear_conn  <= conn_t'($urandom_range(conn_count - 1));
      end

      // Acknowledge part of the sent slots, holding a job until it is taken
      if (!drain_valid || drain_ready) begin
        drain_valid <= 1'b0;
        conn = $urandom_range(conn_count - 1);
        if (jobs_issued < job_target && $urandom_range(99) < 30) begin
          logic [15:0] new_acked;
          new_acked = acked[conn] +
              16'($urandom_range(((next_slot[conn] - acked[conn]) & RingMask)));
          drain_valid <= 1'b1;
          drain <= '{conn: conn_t'(conn), old_acked: acked[conn], new_acked: new_acked,
                     mask: RingMask};
          acked[conn] = new_acked;
          jobs_issued++;
        end
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", job_target)) job_target = 1000;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 25;
    if (!$value$plusargs("clear=%d", clear_per_mille)) clear_per_mille = 3;
    if (!$value$plusargs("append=%d", append_percent)) append_percent = 40;
    if (!$value$plusargs("conns=%d", conn_count)) conn_count = 4;
    if (conn_count > MaxConns) conn_count = MaxConns;
    void'($urandom(seed));
    $display("tb_pdutx_ack: seed %0d, %0d jobs, stall %0d%%, clear %0d per mille, %0d connections",
             seed, job_target, stall_percent, clear_per_mille, conn_count);
    for (int unsigned conn = 0; conn < MaxConns; conn++) begin
      next_slot[conn] = 16'd0;
      acked[conn] = 16'd0;
    end
    for (int unsigned index = 0; index < TaskCount; index++) in_use[index] = 1'b0;
    pending_valid = 1'b0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Run until every job has been pushed and walked
    while (jobs_done < job_target || busy || pending_valid) begin
      @(posedge clk);
      if (cycle % 20000 == 0) begin
        $display("tb_pdutx_ack: cycle %0d, %0d jobs done, %0d releases", cycle, jobs_done,
                 releases);
      end
      if (cycle > 200 * longint'(job_target) + 10000) begin
        fail($sformatf("timed out with %0d of %0d jobs done", jobs_done, job_target));
        break;
      end
    end
    repeat (4) @(posedge clk);

    $display("tb_pdutx_ack: %0d appends, %0d clears, %0d jobs, %0d releases", appends, clears,
             jobs_done, releases);
    $display("tb_pdutx_ack: %0d head port waits, %0d tail forwards, %0d link forwards, %0d walks disturbed",
             head_port_waits, tail_forwards, link_forwards, walks_disturbed);
    $display("tb_pdutx_ack: %0d releases held for ready", done_waits);
    if (jobs_pushed != job_target || jobs_done != job_target) begin
      fail($sformatf("%0d jobs pushed and %0d walked, expected %0d", jobs_pushed, jobs_done,
                     job_target));
    end
    if (releases == 0) fail("no task was released");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
