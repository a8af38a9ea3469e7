// Session window checker

module cw_task_window_checker
  import cw_pkg::*;
  import cw_task_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         engine_push,
    input eng_request_t engine_request,
    input logic         execute_q,
    input logic         write_session,
    input logic         next_active,
    input logic         active,
    input sess_t        ms,
    input sn_t          start_sn
);

  logic                 running_q;
  logic                 start;
  logic                 allocated;
  logic                 delivered;
  logic                 submitted;
  sn_t                  task_sn;
  logic [TaskCount-1:0] recorded_q;
  sn_t                  sn_of_task_q  [TaskCount];
  sn_t                  next_deliver_q[SessCount];
  sn_t                  next_submit_q [SessCount];

  assign start = execute_q && write_session && next_active && !active;
  assign allocated = engine_push && engine_request.kind == ENG_ALLOC && !engine_request.immediate;
  assign delivered = engine_push && engine_request.kind == ENG_DELIVER;
  assign submitted = engine_push && (engine_request.kind == ENG_SUBMIT ||
      (engine_request.kind == ENG_DELIVER && engine_request.submit));
  assign task_sn = sn_of_task_q[engine_request.task_index];

  // Record the CmdSN of each slot's task and the next CmdSN of each session
  always_ff @(posedge clk) begin
    running_q <= rst_n;
    if (!rst_n) begin
      recorded_q <= '0;
    end else begin
      if (start) begin
        next_deliver_q[ms] <= start_sn;
        next_submit_q[ms]  <= start_sn;
      end
      if (allocated) begin
        recorded_q[engine_request.task_index]   <= 1'b1;
        sn_of_task_q[engine_request.task_index] <= engine_request.cmd_sn;
      end
      if (delivered) begin
        next_deliver_q[engine_request.session] <= next_deliver_q[engine_request.session] + 1;
      end
      if (submitted) begin
        next_submit_q[engine_request.session] <= next_submit_q[engine_request.session] + 1;
      end
    end
  end

  // Check that tasks reach the engine and the backend in CmdSN order
  assert property (@(posedge clk) disable iff (!rst_n) running_q && delivered |->
      recorded_q[engine_request.task_index] && task_sn == next_deliver_q[engine_request.session])
  else
    $error(
        "cw_task_window: task %0d with CmdSN %0d delivered, expected CmdSN %0d",
        engine_request.task_index,
        task_sn,
        next_deliver_q[engine_request.session]
    );

  assert property (@(posedge clk) disable iff (!rst_n) running_q && submitted |->
      recorded_q[engine_request.task_index] && task_sn == next_submit_q[engine_request.session])
  else
    $error(
        "cw_task_window: task %0d with CmdSN %0d submitted, expected CmdSN %0d",
        engine_request.task_index,
        task_sn,
        next_submit_q[engine_request.session]
    );

endmodule

bind cw_task_window cw_task_window_checker u_cw_task_window_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .engine_push   (engine_push),
    .engine_request(engine_request),
    .execute_q     (execute_q),
    .write_session (write_session),
    .next_active   (next_active),
    .active        (active),
    .ms            (ms),
    .start_sn      (next.exp)
);
