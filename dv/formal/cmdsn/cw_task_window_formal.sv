// CmdSN order proof harness

module cw_task_window_formal
  import cw_pkg::*;
  import cw_task_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                head_valid,
    input hdr_kind_e           head_kind,
    input conn_t               head_conn,
    input logic                head_immediate,
    input sn_t                 head_cmd_sn,
    input logic         [31:0] head_itt,
    input cmd_info_t           head_info,
    input task_params_t        head_params,
    input logic                head_cfg_valid,
    input sn_t                 head_initial_cmd_sn,
    input logic         [ 8:0] head_quota,
    input logic                setup_valid,
    input logic         [ 8:0] setup_quota,
    input logic                event_valid,
    input sess_event_e         event_kind,
    input slot_t               event_slot,
    input task_t               free_task,
    input logic         [$clog2(TaskCount+1)-1:0] free_count,
    input logic         [ConnCount-1:0] retain_listed,
    input logic                engine_space,
    input logic                mirror_space,
    input logic                nop_space,
    input logic                work_sent,
    input tx_work_kind_e       work_sent_kind,
    input conn_t               work_sent_conn
);

  sess_cfg_t    head_cfg;
  sess_start_t  setup_data;
  logic         setup_pop;
  sess_event_t  event_data;
  logic         head_accept;
  logic         event_pop;
  logic         free_pop;
  logic         engine_push;
  eng_request_t engine_request;
  logic         mirror_push;
  sess_t        mirror_index;
  sess_seq_t    mirror_data;
  logic         nop_push;
  tx_work_t     nop_work;
  logic         busy;

  // Drive one session with a fixed TSIH, so it is started once
  always_comb begin
    head_cfg = '0;
    head_cfg.valid = head_cfg_valid;
    head_cfg.initial_cmd_sn = head_initial_cmd_sn;
    setup_data = '0;
    setup_data.valid = 1'b1;
    setup_data.initial_cmd_sn = head_initial_cmd_sn;
    setup_data.quota = setup_quota;
    event_data = '0;
    event_data.kind = event_kind;
    event_data.slot = event_slot;
  end

  cw_task_window u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .head_valid      (head_valid),
      .head_accept     (head_accept),
      .head_kind       (head_kind),
      .head_conn       (head_conn),
      .head_session    ('0),
      .head_immediate  (head_immediate),
      .head_cmd_sn     (head_cmd_sn),
      .head_itt        (head_itt),
      .head_ttt        (ReservedTag),
      .head_info       (head_info),
      .head_params     (head_params),
      .head_cfg        (head_cfg),
      .head_quota      (head_quota),
      .setup_valid     (setup_valid),
      .setup_pop       (setup_pop),
      .setup_data      (setup_data),
      .event_valid     (event_valid),
      .event_pop       (event_pop),
      .event_data      (event_data),
      .free_task       (free_task),
      .free_count      (free_count),
      .free_pop        (free_pop),
      .retain_listed   (retain_listed),
      .engine_space    (engine_space),
      .engine_push     (engine_push),
      .engine_request  (engine_request),
      .mirror_space    (mirror_space),
      .mirror_push     (mirror_push),
      .mirror_index    (mirror_index),
      .mirror_data     (mirror_data),
      .nop_space       (nop_space),
      .nop_push        (nop_push),
      .nop_work        (nop_work),
      .work_sent       (work_sent),
      .work_sent_kind  (work_sent_kind),
      .work_sent_conn  (work_sent_conn),
      .busy            (busy)
  );

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // Follow each ring slot and task from the requests the window hands to the engine
  logic  [RingSlots-1:0] occupied_q;
  logic  [RingSlots-1:0] committed_q;
  logic  [RingSlots-1:0] delivered_q;
  logic  [RingSlots-1:0] released_q;
  logic  [TaskCount-1:0] in_use_q;
  sn_t                   sn_of_task_q   [TaskCount];
  logic                  started_q;
  sn_t                   next_deliver_q;
  sn_t                   next_submit_q;

  logic                  start;
  logic                  allocated;
  logic                  delivered;
  logic                  submitted;
  sn_t                   task_sn;
  slot_t                 task_slot;

  assign start = u_window.execute_q && u_window.start_session;
  assign allocated = engine_push && engine_request.kind == ENG_ALLOC && !engine_request.immediate;
  assign delivered = engine_push && engine_request.kind == ENG_DELIVER;
  assign submitted = engine_push && (engine_request.kind == ENG_SUBMIT ||
      (engine_request.kind == ENG_DELIVER && engine_request.submit));
  assign task_sn = sn_of_task_q[engine_request.task_index];
  assign task_slot = task_sn[SlotWidth-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied_q <= '0;
      committed_q <= '0;
      delivered_q <= '0;
      released_q <= '0;
      in_use_q <= '0;
      started_q <= 1'b0;
    end else begin
      if (start) begin
        started_q <= 1'b1;
        next_deliver_q <= u_window.next.exp;
        next_submit_q <= u_window.next.exp;
      end
      if (allocated) begin
        occupied_q[engine_request.cmd_sn[SlotWidth-1:0]] <= 1'b1;
        in_use_q[engine_request.task_index] <= 1'b1;
        sn_of_task_q[engine_request.task_index] <= engine_request.cmd_sn;
      end
      if (event_pop && event_kind == SESS_COMMIT) begin
        committed_q[event_slot] <= 1'b1;
      end
      if (event_pop && event_kind == SESS_GO) begin
        released_q[event_slot] <= 1'b1;
      end
      if (delivered) begin
        next_deliver_q <= next_deliver_q + 1;
        delivered_q[task_slot] <= 1'b1;
      end
      if (submitted) begin
        next_submit_q <= next_submit_q + 1;
        occupied_q[task_slot] <= 1'b0;
        committed_q[task_slot] <= 1'b0;
        delivered_q[task_slot] <= 1'b0;
        released_q[task_slot] <= 1'b0;
        in_use_q[engine_request.task_index] <= 1'b0;
      end
    end
  end

  // Give out only free entries, and send COMMIT and GO only as the engine does: COMMIT once for
  // an allocated slot, GO once for a delivered one. Other events are left out.
  always_comb begin
    if (rst_n && !first_q) begin
      assume (!free_pop || !in_use_q[free_task]);
      assume (!event_valid || event_kind == SESS_COMMIT || event_kind == SESS_GO);
      assume (!event_valid || event_kind != SESS_COMMIT ||
              (occupied_q[event_slot] && !committed_q[event_slot]));
      assume (!event_valid || event_kind != SESS_GO ||
              (delivered_q[event_slot] && !released_q[event_slot]));
      assume (!head_valid || head_kind == HDR_COMMAND || head_kind == HDR_NON_SCSI);
    end
  end

  // Hand tasks to the engine and to the backend in CmdSN order
  always_comb begin
    if (rst_n && !first_q) begin
      assert (!delivered || started_q);
      assert (!delivered || in_use_q[engine_request.task_index]);
      assert (!delivered || task_sn == next_deliver_q);
      assert (!submitted || in_use_q[engine_request.task_index]);
      assert (!submitted || task_sn == next_submit_q);
      assert (!submitted || seq_lt(
          next_submit_q, next_deliver_q
      ) || (engine_request.kind == ENG_DELIVER && next_submit_q == next_deliver_q));
    end
  end

  // Show two commands submitted in order
  logic submitted_once_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      submitted_once_q <= 1'b0;
    end else if (submitted) begin
      submitted_once_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && !first_q) begin
      cover (delivered);
      cover (submitted && engine_request.kind == ENG_SUBMIT);
      cover (submitted && submitted_once_q);
    end
  end

endmodule
