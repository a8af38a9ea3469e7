// Task engine

module cw_task_engine
  import cw_pkg::*;
  import cw_task_pkg::*;
(
    input  logic             clk,
    input  logic             free_clk,
    input  logic             rst_n,
    // Each stage reads only its own configuration fields
    // verilator lint_off UNUSEDSIGNAL
    input  cw_cfg_t          cfg,
    // verilator lint_on UNUSEDSIGNAL
    // event sources
    input  logic             request_valid,
    output logic             request_pop,
    input  eng_request_t     request,
    input  logic             pdu_end_queued,
    input  logic             pdu_end_offered,
    output logic             pdu_end_pop,
    input  pdu_end_t         pdu_end,
    input  logic             tx_done_valid,
    output logic             tx_done_pop,
    input  tx_done_t         tx_done,
    input  logic             backend_valid,
    output logic             backend_pop,
    input  backend_done_t    backend_done,
    input  logic             fw_done_valid,
    output logic             fw_done_pop,
    input  fw_completion_t   fw_done,
    input  logic             recover_valid,
    output logic             recover_pop,
    input  recover_t         recover,
    // outputs, each with room for three more entries
    input  logic             output_space,
    output logic             hdr_rsp_push,
    output hdr_rsp_t         hdr_rsp,
    output logic             work_push,
    output tx_work_t         work,
    output logic             prefetch_push,
    output tx_prefetch_t     prefetch,
    output logic             fw_request_push,
    output fw_request_t      fw_request,
    output logic             submit_push,
    output backend_request_t submit,
    output logic             session_push,
    output sess_event_t      session_event,
    output logic             free_push,
    output task_t            free_task,
    output logic             mirror_push,
    output task_t            mirror_index,
    output task_cmd_t        mirror_data,
    // ERL 2 tasks left waiting by a connection-down sweep
    output logic             orphan_push,
    output conn_t            orphan_conn,
    output logic [     15:0] orphan_seconds,
    output logic [ConnCount-1:0] retain_listed,
    output logic             busy
);

  // ---------------------------------------------------------------------------
  // Connection-down sweep and R2T requests
  // ---------------------------------------------------------------------------
  logic                          sweep_q;
  conn_t                         sweep_conn_q;
  recover_kind_e                 sweep_kind_q;
  sn_t                           sweep_sn_q;
  task_t                         sweep_index_q;
  logic                          recover_sweep;
  logic  [        TaskCount-1:0] r2t_pending_q;
  logic  [        TaskCount-1:0] r2t_grant;
  task_t                         r2t_pick;
  logic                          r2t_any;
  logic                          r2t_pick_valid_q;
  task_t                         r2t_pick_q;
  logic                          r2t_ready;
  logic  [EngineSourceCount-1:0] source_request;
  logic  [EngineSourceCount-1:0] source_grant;
  logic  [                  3:0] source_pick;
  logic                          source_any;
  logic                          pdu_end_direct;
  logic                          issue;
  logic                          clearing_q;
  task_t                         clear_index_q;
  logic                          read_sweep_start;
  logic                          read_pdu_end;
  logic                          read_conn_down;

  assign recover_sweep = recover.kind inside {RECOVER_CONN_DOWN, RECOVER_CONN_QUIET, RECOVER_STATUS_ACK};

  cw_arbiter #(
      .Count(TaskCount)
  ) u_r2t_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (r2t_pending_q),
      .advance    (source_grant[SOURCE_R2T]),
      .grant      (r2t_grant),
      .grant_index(r2t_pick),
      .grant_valid(r2t_any)
  );

  // Register the R2T pick a cycle ahead of its issue, because the 256-way arbiter and the issue
  // arbiter behind it do not fit in one cycle. A pick is taken only while its task is still
  // pending, so the pick made in the cycle of its own issue is dropped.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r2t_pick_valid_q <= 1'b0;
      r2t_pick_q <= '0;
    end else begin
      r2t_pick_valid_q <= r2t_any;
      r2t_pick_q <= r2t_pick;
    end
  end

  assign r2t_ready = r2t_pick_valid_q && r2t_pending_q[r2t_pick_q];

  // ---------------------------------------------------------------------------
  // Status retention at ERL 1 and 2: entries wait for ExpStatSN after TCP acknowledged them
  // ---------------------------------------------------------------------------
  logic        retire_valid;
  task_t       retire_task;
  logic  [3:0] retire_generation;
  logic        hold_valid;
  logic        retain_busy;

  // ---------------------------------------------------------------------------
  // Issue stage: pick one event and read its record
  // ---------------------------------------------------------------------------
  assign source_request[SOURCE_REQUEST] = request_valid;
  assign source_request[SOURCE_PDU_END] = pdu_end_queued;
  assign source_request[SOURCE_TX_DONE] = tx_done_valid;
  assign source_request[SOURCE_BACKEND] = backend_valid;
  assign source_request[SOURCE_FW_DONE] = fw_done_valid;
  assign source_request[SOURCE_RECOVER] = recover_valid && (!recover_sweep || !sweep_q);
  assign source_request[SOURCE_R2T] = r2t_ready;
  assign source_request[SOURCE_SWEEP] = sweep_q;
  assign source_request[SOURCE_RETIRE] = retire_valid;

  cw_arbiter #(
      .Count(EngineSourceCount)
  ) u_source_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (source_request & {EngineSourceCount{output_space && !clearing_q}}),
      .advance    (1'b1),
      .grant      (source_grant),
      .grant_index(source_pick),
      .grant_valid(source_any)
  );

  // Take a PDU end straight from the port only when no other source asks. Its valid arrives
  // late, so it stays out of the arbiter and the index multiplexer, whose output drives the
  // read address of every record macro. A PDU end that has to wait is queued and arbitrated.
  assign pdu_end_direct = pdu_end_offered && !source_any && output_space && !clearing_q;

  assign issue = source_any || pdu_end_direct;
  assign request_pop = source_grant[SOURCE_REQUEST];
  assign pdu_end_pop = source_grant[SOURCE_PDU_END] || pdu_end_direct;
  assign tx_done_pop = source_grant[SOURCE_TX_DONE];
  assign backend_pop = source_grant[SOURCE_BACKEND];
  assign fw_done_pop = source_grant[SOURCE_FW_DONE];
  assign recover_pop = source_grant[SOURCE_RECOVER];

  // Select the task index with the one-hot grant, which is ready before its encoded index
  task_t source_task[EngineSourceCount];
  task_t issue_task;

  assign source_task[SOURCE_REQUEST] = request.task_index;
  assign source_task[SOURCE_PDU_END] = pdu_end.task_index;
  assign source_task[SOURCE_TX_DONE] = tx_done.task_index;
  assign source_task[SOURCE_BACKEND] = backend_done.task_index;
  assign source_task[SOURCE_FW_DONE] = fw_done.task_index;
  assign source_task[SOURCE_RECOVER] = recover.task_index;
  assign source_task[SOURCE_R2T] = r2t_pick_q;
  assign source_task[SOURCE_SWEEP] = sweep_index_q;
  assign source_task[SOURCE_RETIRE] = retire_task;

  always_comb begin
    issue_task = '0;
    for (int unsigned source = 0; source < EngineSourceCount; source++) begin
      issue_task = issue_task | (source_grant[source] ? source_task[source] : '0);
    end
    if (!source_any) begin
      issue_task = pdu_end.task_index;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_q <= 1'b0;
      sweep_index_q <= '0;
    end else if (recover_pop && recover_sweep) begin
      sweep_q <= 1'b1;
      sweep_index_q <= '0;
    end else if (source_grant[SOURCE_SWEEP]) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == task_t'(TaskCount - 1)) begin
        sweep_q <= 1'b0;
      end
    end
  end

  // Report only the first waiting task of each sweep
  logic sweep_noted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_noted_q <= 1'b0;
    end else if (read_sweep_start) begin
      sweep_noted_q <= 1'b0;
    end else if (orphan_push) begin
      sweep_noted_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (recover_pop && recover_sweep) begin
      sweep_conn_q <= recover.conn;
      sweep_kind_q <= recover.kind;
      sweep_sn_q <= recover.sn;
    end
  end

  // Clear every record after reset, so no state is read before it was written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing_q <= 1'b1;
      clear_index_q <= '0;
    end else if (clearing_q) begin
      clear_index_q <= clear_index_q + 1'b1;
      if (clear_index_q == task_t'(TaskCount - 1)) begin
        clearing_q <= 1'b0;
      end
    end
  end

  // Read stage registers, loaded at the issue
  logic                 read_q;
  engine_source_e       read_source_q;
  task_t                read_task_q;
  eng_request_t         read_request_q;
  pdu_end_t             read_pdu_end_q;
  tx_done_t             read_tx_done_q;
  backend_done_t        read_backend_q;
  fw_completion_t       read_fw_done_q;
  recover_t             read_recover_q;
  logic           [3:0] read_retire_generation_q;
  conn_t                read_sweep_conn_q;
  recover_kind_e        read_sweep_kind_q;
  sn_t                  read_sweep_sn_q;

  // Update stage registers
  logic                 stage_q;
  engine_source_e       stage_source_q;
  task_t                stage_task_q;
  eng_request_t         stage_request_q;
  pdu_end_t             stage_pdu_end_q;
  tx_done_t             stage_tx_done_q;
  backend_done_t        stage_backend_q;
  fw_completion_t       stage_fw_done_q;
  recover_t             stage_recover_q;
  logic           [3:0] stage_retire_generation_q;
  conn_t                stage_sweep_conn_q;
  recover_kind_e        stage_sweep_kind_q;
  sn_t                  stage_sweep_sn_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q  <= 1'b0;
      stage_q <= 1'b0;
    end else begin
      read_q  <= issue;
      stage_q <= read_q;
    end
  end

  // Load the task index in every cycle, so no enable multiplexer follows the issue arbiter. The
  // index is used only while its stage is valid.
  always_ff @(posedge clk) begin
    read_task_q  <= issue_task;
    stage_task_q <= read_task_q;
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_source_q <= pdu_end_direct ? SOURCE_PDU_END : engine_source_e'(source_pick);
      read_request_q <= request;
      read_pdu_end_q <= pdu_end;
      read_tx_done_q <= tx_done;
      read_backend_q <= backend_done;
      read_fw_done_q <= fw_done;
      read_recover_q <= recover;
      read_retire_generation_q <= retire_generation;
      read_sweep_conn_q <= sweep_conn_q;
      read_sweep_kind_q <= sweep_kind_q;
      read_sweep_sn_q <= sweep_sn_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      stage_source_q <= read_source_q;
      stage_request_q <= read_request_q;
      stage_pdu_end_q <= read_pdu_end_q;
      stage_tx_done_q <= read_tx_done_q;
      stage_backend_q <= read_backend_q;
      stage_fw_done_q <= read_fw_done_q;
      stage_recover_q <= read_recover_q;
      stage_retire_generation_q <= read_retire_generation_q;
      stage_sweep_conn_q <= read_sweep_conn_q;
      stage_sweep_kind_q <= read_sweep_kind_q;
      stage_sweep_sn_q <= read_sweep_sn_q;
    end
  end

  // Take the side effects of an event that the update stage also sees in the read stage, so
  // they keep their order with the updates of the events issued before it
  assign read_sweep_start = read_q && read_source_q == SOURCE_RECOVER &&
      read_recover_q.kind inside {RECOVER_CONN_DOWN, RECOVER_CONN_QUIET, RECOVER_STATUS_ACK};
  assign read_pdu_end = read_q && read_source_q == SOURCE_PDU_END;
  assign read_conn_down = read_q && read_source_q == SOURCE_RECOVER &&
      read_recover_q.kind == RECOVER_CONN_DOWN;

  // ---------------------------------------------------------------------------
  // Task records, with the last write forwarded
  // ---------------------------------------------------------------------------
  localparam int unsigned RecordWidth = $bits(task_rec_t);
  localparam int unsigned RecordGroupWidth = 192;
  localparam int unsigned RecordGroups = (RecordWidth + RecordGroupWidth - 1) / RecordGroupWidth;

  task_rec_t ram_record;
  task_rec_t forward_q;
  logic      forward_hit;
  task_rec_t current;
  task_rec_t next;
  logic      write_record;
  logic      set_r2t;
  logic      clear_r2t;
  task_t     write_address;
  task_rec_t write_data;

  assign write_address = clearing_q ? clear_index_q : stage_task_q;
  assign write_data = clearing_q ? '0 : next;

  // Split the records into groups of three macro columns, each with its own copy of the read
  // address. The copies are kept apart in synthesis, so that no single flop drives the address
  // pins of every macro.
  for (genvar group = 0; group < RecordGroups; group++) begin : g_record
    localparam int unsigned Low = group * RecordGroupWidth;
    localparam int unsigned Width = group == RecordGroups - 1 ? RecordWidth - Low : RecordGroupWidth;

    task_t read_address_q;
    logic  forward_hit_q;

    (* keep *)
    always_ff @(posedge clk) begin
      read_address_q <= issue_task;
    end

    // Keep a forwarding select for each group too, because one flop driving the select of
    // every record bit gave a buffer chain that alone took most of the cycle
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        forward_hit_q <= 1'b0;
      end else begin
        forward_hit_q <= forward_hit;
      end
    end

    assign current[Low+:Width] = forward_hit_q ? forward_q[Low+:Width] : ram_record[Low+:Width];

    // The update takes the read data only in the cycle after the read, so it is not held
    cw_sram_1r1w #(
        .Depth(TaskCount),
        .Width(Width),
        .Hold (1'b0)
    ) u_records (
        .clk          (clk),
        .write_enable (clearing_q || stage_q),
        .write_address(write_address),
        .write_data   (write_data[Low+:Width]),
        .read_enable  (read_q),
        .read_address (read_address_q),
        .read_data    (ram_record[Low+:Width])
    );
  end

  // Write back every staged record, changed or not, so the write enable comes from flops
  // rather than from the end of the update. An update that leaves write_record low leaves its
  // record unchanged. Compare the task in the read stage with the staged one a cycle ahead, so
  // the forwarding select of each group is a flop too.
  assign forward_hit = stage_q && read_task_q == stage_task_q;

  always_ff @(posedge clk) begin
    forward_q <= next;
  end

  // ---------------------------------------------------------------------------
  // Ping area of each connection, read with a ping header or the StatSN of its echo
  // ---------------------------------------------------------------------------
  ping_area_t ping_ram;
  ping_area_t ping_forward_q;
  logic       ping_forward_hit_q;
  ping_area_t ping_current;
  logic       ping_write;
  conn_t      ping_write_conn;
  ping_area_t ping_write_data;
  conn_t      ping_read_conn;

  conn_t      read_ping_conn_q;

  assign ping_read_conn = source_grant[SOURCE_TX_DONE] ? conn_t'(tx_done.task_index) :
      request.conn;

  // Read the ping area in the read stage beside the task record, so the update of the event
  // ahead, made in the same cycle, is forwarded
  always_ff @(posedge clk) begin
    read_ping_conn_q <= ping_read_conn;
  end

  cw_sram_1r1w #(
      .Depth(ConnCount),
      .Width($bits(ping_area_t))
  ) u_ping (
      .clk          (clk),
      .write_enable (clearing_q || (stage_q && ping_write)),
      .write_address(clearing_q ? conn_t'(clear_index_q) : ping_write_conn),
      .write_data   (clearing_q ? '0 : ping_write_data),
      .read_enable  (read_q),
      .read_address (read_ping_conn_q),
      .read_data    (ping_ram)
  );

  // Forward a write made in the cycle of the read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ping_forward_hit_q <= 1'b0;
    end else begin
      ping_forward_hit_q <= stage_q && ping_write && ping_write_conn == read_ping_conn_q;
    end
  end

  always_ff @(posedge clk) begin
    ping_forward_q <= ping_write_data;
  end

  assign ping_current = ping_forward_hit_q ? ping_forward_q : ping_ram;

  // ---------------------------------------------------------------------------
  // Update stage
  // ---------------------------------------------------------------------------
  cw_task_update u_update (
      .clk                      (clk),
      .free_clk                 (free_clk),
      .rst_n                    (rst_n),
      .cfg                      (cfg),
      .stage_q                  (stage_q),
      .stage_source_q           (stage_source_q),
      .stage_task_q             (stage_task_q),
      .stage_request_q          (stage_request_q),
      .stage_pdu_end_q          (stage_pdu_end_q),
      .stage_tx_done_q          (stage_tx_done_q),
      .stage_backend_q          (stage_backend_q),
      .stage_fw_done_q          (stage_fw_done_q),
      .stage_recover_q          (stage_recover_q),
      .stage_retire_generation_q(stage_retire_generation_q),
      .stage_sweep_conn_q       (stage_sweep_conn_q),
      .stage_sweep_kind_q       (stage_sweep_kind_q),
      .stage_sweep_sn_q         (stage_sweep_sn_q),
      .sweep_noted_q            (sweep_noted_q),
      .current                  (current),
      .ping_current             (ping_current),
      .next                     (next),
      .write_record             (write_record),
      .set_r2t                  (set_r2t),
      .clear_r2t                (clear_r2t),
      .hold_valid               (hold_valid),
      .ping_write               (ping_write),
      .ping_write_conn          (ping_write_conn),
      .ping_write_data          (ping_write_data),
      .hdr_rsp_push             (hdr_rsp_push),
      .hdr_rsp                  (hdr_rsp),
      .work_push                (work_push),
      .work                     (work),
      .prefetch_push            (prefetch_push),
      .prefetch                 (prefetch),
      .fw_request_push          (fw_request_push),
      .fw_request               (fw_request),
      .submit_push              (submit_push),
      .submit                   (submit),
      .session_push             (session_push),
      .session_event            (session_event),
      .free_push                (free_push),
      .orphan_push              (orphan_push),
      .orphan_conn              (orphan_conn),
      .orphan_seconds           (orphan_seconds)
  );

  cw_task_retain u_retain (
      .clk              (clk),
      .rst_n            (rst_n),
      .hold_valid       (hold_valid),
      .hold_conn        (current.conn),
      .hold_task        (stage_task_q),
      .hold_generation  (current.generation),
      .hold_stat_sn     (stage_tx_done_q.stat_sn),
      .seen_valid       (read_pdu_end),
      .seen_conn        (read_pdu_end_q.conn),
      .seen_exp_stat_sn (read_pdu_end_q.exp_stat_sn),
      .clear_valid      (read_conn_down),
      .clear_conn       (read_recover_q.conn),
      .retire_valid     (retire_valid),
      .retire_pop       (source_grant[SOURCE_RETIRE]),
      .retire_task      (retire_task),
      .retire_generation(retire_generation),
      .listed           (retain_listed),
      .busy             (retain_busy)
  );

  assign free_task = stage_task_q;
  assign mirror_push = stage_q && write_record;
  assign mirror_index = stage_task_q;
  assign mirror_data = to_task_cmd(next);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r2t_pending_q <= '0;
    end else begin
      if (source_grant[SOURCE_R2T]) begin
        r2t_pending_q[r2t_pick_q] <= 1'b0;
      end
      if (stage_q && set_r2t && !clear_r2t) begin
        r2t_pending_q[stage_task_q] <= 1'b1;
      end else if (stage_q && clear_r2t) begin
        r2t_pending_q[stage_task_q] <= 1'b0;
      end
    end
  end

  assign busy = clearing_q || read_q || stage_q || sweep_q || r2t_pending_q != '0 || retain_busy;

  logic unused;
  assign unused = ^r2t_grant;

endmodule
