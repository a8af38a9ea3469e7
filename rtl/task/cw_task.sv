// Task unit

module cw_task
  import cw_pkg::*;
  import cw_task_pkg::*;
(
    input  logic               clk,
    input  logic               free_clk,
    input  logic               rst_n,
           cw_cfg_if.sink      cfg,
           cw_level_if.rx      time_base,
    output logic               busy,
           cw_level_if.tx      sq_tail,
           cw_level_if.tx      cq_head,
           cw_msg_if.rx        hdr_req,
           cw_msg_if.tx        hdr_rsp,
           cw_msg_if.rx        pdu_end,
           cw_msg_if.tx        tx_work,
           cw_msg_if.tx        tx_prefetch,
           cw_msg_if.rx        tx_done,
           cw_msg_if.tx        fw_request,
           cw_msg_if.rx        fw_completion,
           cw_msg_if.rx        cq_doorbell,
           cw_msg_if.rx        recover,
           cw_msg_if.rx        sess_setup,
           cw_ctx_if.client    sess_seq,
           cw_ctx_if.client    task_cmd,
           cw_ctx_if.client    sess_cfg,
           cw_ctx_if.client    task_tx,
           cw_dma_rd_if.client dma_rd,
           cw_dma_wr_if.client dma_wr
);

  localparam int unsigned SubmitDepth = TaskCount;
  localparam int unsigned SubmitCountWidth = $clog2(SubmitDepth + 1);
  localparam int unsigned FwRequestDepth = TaskCount + ConnCount + 3;

  typedef logic [SubmitCountWidth-1:0] submit_count_t;

  cw_cfg_t config_now;
  logic    allocation_enable;
  logic    free_ready;

  assign config_now = cfg.cfg;

  // Allocation waits for the init sweep and for firmware to confirm the backend has drained
  // the commands of any earlier epoch
  assign allocation_enable = cfg.init_done && free_ready && config_now.backend_ready;

  // ---------------------------------------------------------------------------
  // Header intake
  // ---------------------------------------------------------------------------
  logic                head_valid;
  logic                head_accept;
  hdr_kind_e           head_kind;
  conn_t               head_conn;
  sess_t               head_session;
  logic                head_immediate;
  sn_t                 head_cmd_sn;
  logic         [31:0] head_itt;
  logic         [31:0] head_ttt;
  sn_t                 head_exp_stat_sn;
  cmd_info_t           head_info;
  task_params_t        head_params;
  sess_cfg_t           head_cfg;
  logic         [ 8:0] head_quota;
  logic                hdr_busy;

  cw_task_hdr u_hdr (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (config_now),
      .enable          (allocation_enable),
      .req_valid       (hdr_req.valid),
      .req_ready       (hdr_req.ready),
      .req             (hdr_req.data),
      .cfg_req_valid   (sess_cfg.req_valid),
      .cfg_req_ready   (sess_cfg.req_ready),
      .cfg_req_index   (sess_cfg.req_index),
      .cfg_rsp_valid   (sess_cfg.rsp_valid),
      .cfg_rsp_data    (sess_cfg.rsp_data),
      .head_valid      (head_valid),
      .head_accept     (head_accept),
      .head_kind       (head_kind),
      .head_conn       (head_conn),
      .head_session    (head_session),
      .head_immediate  (head_immediate),
      .head_cmd_sn     (head_cmd_sn),
      .head_itt        (head_itt),
      .head_ttt        (head_ttt),
      .head_exp_stat_sn(head_exp_stat_sn),
      .head_info       (head_info),
      .head_params     (head_params),
      .head_cfg        (head_cfg),
      .head_quota      (head_quota),
      .busy            (hdr_busy)
  );

  assign sess_cfg.req_write = 1'b0;
  assign sess_cfg.req_data  = '0;

  // ---------------------------------------------------------------------------
  // Queues between the window stage and the engine
  // ---------------------------------------------------------------------------
  logic               request_push;
  eng_request_t       request_in;
  logic               request_valid;
  logic               request_pop;
  eng_request_t       request_head;
  logic         [2:0] request_count;
  logic               request_ready;
  logic               event_push;
  sess_event_t        event_in;
  logic               event_valid;
  logic               event_pop;
  sess_event_t        event_head;
  logic         [2:0] event_count;
  logic               event_ready;

  logic               request_queued;
  eng_request_t       request_queued_data;
  logic               request_direct;

  cw_fifo #(
      .Width($bits(eng_request_t)),
      .Depth(4)
  ) u_request (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(request_push && !request_direct),
      .push_ready(request_ready),
      .push_data (request_in),
      .pop_valid (request_queued),
      .pop_ready (request_pop && request_queued),
      .pop_data  (request_queued_data),
      .count     (request_count)
  );

  // Hand a request to the engine in its own cycle when none is queued
  assign request_valid  = request_queued || request_push;
  assign request_head   = request_queued ? request_queued_data : request_in;
  assign request_direct = request_push && !request_queued && request_pop;

  cw_fifo #(
      .Width($bits(sess_event_t)),
      .Depth(5)
  ) u_event (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(event_push),
      .push_ready(event_ready),
      .push_data (event_in),
      .pop_valid (event_valid),
      .pop_ready (event_pop),
      .pop_data  (event_head),
      .count     (event_count)
  );

  // ---------------------------------------------------------------------------
  // Free list
  // ---------------------------------------------------------------------------
  logic  free_release;
  task_t free_release_task;
  logic  free_available;
  task_t free_head;
  logic  free_take;
  logic  free_busy;
  logic  [$clog2(TaskCount+1)-1:0] free_count;

  cw_task_free_list u_free (
      .clk          (clk),
      .rst_n        (rst_n),
      .release_valid(free_release),
      .release_task (free_release_task),
      .ready        (free_ready),
      .available    (free_available),
      .head         (free_head),
      .take         (free_take),
      .count        (free_count),
      .busy         (free_busy)
  );

  // ---------------------------------------------------------------------------
  // Context mirrors
  // ---------------------------------------------------------------------------
  typedef struct packed {
    sess_t     index;
    sess_seq_t data;
  } sess_mirror_t;

  typedef struct packed {
    task_t     index;
    task_cmd_t data;
  } task_mirror_t;

  logic                sess_mirror_push;
  sess_mirror_t        sess_mirror_in;
  logic                sess_mirror_valid;
  sess_mirror_t        sess_mirror_head;
  logic         [ 2:0] sess_mirror_count;
  logic                sess_mirror_ready;
  logic         [15:0] sess_mirror_pushed_q;
  logic         [15:0] sess_mirror_done_q;
  logic                task_mirror_push;
  task_mirror_t        task_mirror_in;
  logic                task_mirror_valid;
  task_mirror_t        task_mirror_head;
  logic         [ 3:0] task_mirror_count;
  logic                task_mirror_ready;
  logic         [15:0] task_mirror_pushed_q;
  logic         [15:0] task_mirror_done_q;

  cw_fifo #(
      .Width($bits(sess_mirror_t)),
      .Depth(4)
  ) u_sess_mirror (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(sess_mirror_push),
      .push_ready(sess_mirror_ready),
      .push_data (sess_mirror_in),
      .pop_valid (sess_mirror_valid),
      .pop_ready (sess_seq.req_ready),
      .pop_data  (sess_mirror_head),
      .count     (sess_mirror_count)
  );

  cw_fifo #(
      .Width($bits(task_mirror_t)),
      .Depth(9)
  ) u_task_mirror (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(task_mirror_push),
      .push_ready(task_mirror_ready),
      .push_data (task_mirror_in),
      .pop_valid (task_mirror_valid),
      .pop_ready (task_cmd.req_ready),
      .pop_data  (task_mirror_head),
      .count     (task_mirror_count)
  );

  assign sess_seq.req_valid = sess_mirror_valid;
  assign sess_seq.req_write = 1'b1;
  assign sess_seq.req_index = sess_mirror_head.index;
  assign sess_seq.req_data  = sess_mirror_head.data;
  assign task_cmd.req_valid = task_mirror_valid;
  assign task_cmd.req_write = 1'b1;
  assign task_cmd.req_index = task_mirror_head.index;
  assign task_cmd.req_data  = task_mirror_head.data;

  // The engine keeps its own working copy, so only a reassignment reads its rebase point
  assign task_tx.req_write = 1'b0;
  assign task_tx.req_data  = '0;

  // Count mirror writes so later messages wait until readers can see them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sess_mirror_pushed_q <= '0;
      sess_mirror_done_q   <= '0;
      task_mirror_pushed_q <= '0;
      task_mirror_done_q   <= '0;
    end else begin
      sess_mirror_pushed_q <= sess_mirror_pushed_q + 16'(sess_mirror_push);
      sess_mirror_done_q   <= sess_mirror_done_q + 16'(sess_mirror_valid && sess_seq.req_ready);
      task_mirror_pushed_q <= task_mirror_pushed_q + 16'(task_mirror_push);
      task_mirror_done_q   <= task_mirror_done_q + 16'(task_mirror_valid && task_cmd.req_ready);
    end
  end

  // ---------------------------------------------------------------------------
  // Session starts
  // ---------------------------------------------------------------------------
  sess_start_t                 setup_in;
  logic                        setup_valid;
  logic                        setup_pop;
  sess_start_t                 setup_head;
  logic                  [1:0] setup_count;
  logic        [ConnCount-1:0] retain_listed;

  // Resolve the quota and the first connection as the configuration is written
  // Only the session identity, quota and connections are taken from the configuration
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    sess_cfg_t written;
    written = sess_setup.data.cfg;
    setup_in = '0;
    setup_in.session = sess_setup.data.session;
    setup_in.valid = written.valid;
    setup_in.tsih = written.tsih;
    setup_in.initial_cmd_sn = written.initial_cmd_sn;
    setup_in.quota = written.quota != '0 ? written.quota : config_now.default_quota[8:0];
    setup_in.erl = written.erl;
    for (int slot = ConnPerSess - 1; slot >= 0; slot--) begin
      if (written.conn_valid[slot]) begin
        setup_in.conn = written.conn_index[slot];
      end
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  cw_fifo #(
      .Width($bits(sess_start_t)),
      .Depth(2)
  ) u_setup (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(sess_setup.valid),
      .push_ready(sess_setup.ready),
      .push_data (setup_in),
      .pop_valid (setup_valid),
      .pop_ready (setup_pop),
      .pop_data  (setup_head),
      .count     (setup_count)
  );

  // ---------------------------------------------------------------------------
  // Window stage
  // ---------------------------------------------------------------------------
  logic      nop_push;
  tx_work_t  nop_work;
  logic      nop_space;
  logic      window_busy;
  sess_t     sess_mirror_index;
  sess_seq_t sess_mirror_data;

  assign sess_mirror_in = '{index: sess_mirror_index, data: sess_mirror_data};

  cw_task_window u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .head_valid      (head_valid),
      .head_accept     (head_accept),
      .head_kind       (head_kind),
      .head_conn       (head_conn),
      .head_session    (head_session),
      .head_immediate  (head_immediate),
      .head_cmd_sn     (head_cmd_sn),
      .head_itt        (head_itt),
      .head_ttt        (head_ttt),
      .head_exp_stat_sn(head_exp_stat_sn),
      .head_info       (head_info),
      .head_params     (head_params),
      .head_cfg        (head_cfg),
      .head_quota      (head_quota),
      .setup_valid     (setup_valid && free_ready),
      .setup_pop       (setup_pop),
      .setup_data      (setup_head),
      .event_valid     (event_valid),
      .event_pop       (event_pop),
      .event_data      (event_head),
      .release_pushed  (event_push && event_in.kind == SESS_RELEASE),
      .free_task       (free_head),
      .free_count      (free_count),
      .free_pop        (free_take),
      .retain_listed   (retain_listed),
      .engine_space    (request_count <= 3'd1),
      .engine_push     (request_push),
      .engine_request  (request_in),
      .mirror_space    (sess_mirror_count <= 3'd2),
      .mirror_push     (sess_mirror_push),
      .mirror_index    (sess_mirror_index),
      .mirror_data     (sess_mirror_data),
      .nop_space       (nop_space),
      .nop_push        (nop_push),
      .nop_work        (nop_work),
      .work_sent       (tx_work.valid && tx_work.ready),
      .work_sent_kind  (tx_work.data.kind),
      .work_sent_conn  (tx_work.data.conn),
      .busy            (window_busy)
  );

  // ---------------------------------------------------------------------------
  // Input queues of the engine
  // ---------------------------------------------------------------------------
  logic                 pdu_end_valid;
  logic                 pdu_end_pop;
  pdu_end_t             pdu_end_head;
  logic                 tx_done_valid;
  logic                 tx_done_pop;
  tx_done_t             tx_done_head;
  logic                 fw_done_valid;
  logic                 fw_done_pop;
  fw_completion_t       fw_done_head;
  logic                 recover_valid;
  logic                 recover_pop;
  recover_t             recover_head;
  logic           [1:0] pdu_end_count;
  logic           [1:0] tx_done_count;
  logic           [1:0] fw_done_count;
  logic           [1:0] recover_count;

  logic                 pdu_end_queued;
  pdu_end_t             pdu_end_queued_data;
  logic                 pdu_end_direct;

  cw_fifo #(
      .Width($bits(pdu_end_t)),
      .Depth(2)
  ) u_pdu_end (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pdu_end.valid && !pdu_end_direct),
      .push_ready(pdu_end.ready),
      .push_data (pdu_end.data),
      .pop_valid (pdu_end_queued),
      .pop_ready (pdu_end_pop && pdu_end_queued),
      .pop_data  (pdu_end_queued_data),
      .count     (pdu_end_count)
  );

  // Take a PDU end in its own cycle when none is queued
  assign pdu_end_valid  = pdu_end_queued || (pdu_end.valid && pdu_end.ready);
  assign pdu_end_head   = pdu_end_queued ? pdu_end_queued_data : pdu_end.data;
  assign pdu_end_direct = pdu_end.valid && pdu_end.ready && !pdu_end_queued && pdu_end_pop;

  cw_fifo #(
      .Width($bits(tx_done_t)),
      .Depth(2)
  ) u_tx_done (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tx_done.valid),
      .push_ready(tx_done.ready),
      .push_data (tx_done.data),
      .pop_valid (tx_done_valid),
      .pop_ready (tx_done_pop),
      .pop_data  (tx_done_head),
      .count     (tx_done_count)
  );

  cw_fifo #(
      .Width($bits(fw_completion_t)),
      .Depth(2)
  ) u_fw_done (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fw_completion.valid),
      .push_ready(fw_completion.ready),
      .push_data (fw_completion.data),
      .pop_valid (fw_done_valid),
      .pop_ready (fw_done_pop),
      .pop_data  (fw_done_head),
      .count     (fw_done_count)
  );

  cw_fifo #(
      .Width($bits(recover_t)),
      .Depth(2)
  ) u_recover (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(recover.valid),
      .push_ready(recover.ready),
      .push_data (recover.data),
      .pop_valid (recover_valid),
      .pop_ready (recover_pop),
      .pop_data  (recover_head),
      .count     (recover_count)
  );

  // ---------------------------------------------------------------------------
  // Engine and its output queues
  // ---------------------------------------------------------------------------
  logic                    backend_valid;
  logic                    backend_pop;
  backend_done_t           backend_head;
  logic                    hdr_rsp_push;
  hdr_rsp_t                hdr_rsp_in;
  logic                    work_push;
  tx_work_t                work_in;
  logic                    prefetch_push;
  tx_prefetch_t            prefetch_in;
  logic                    fw_request_push;
  fw_request_t             fw_request_in;
  logic                    submit_push;
  backend_request_t        submit_in;
  logic                    output_space;
  logic                    engine_busy;
  task_t                   task_mirror_index;
  task_cmd_t               task_mirror_data;
  logic             [15:0] task_tag;
  logic             [15:0] sess_tag;
  logic                    hdr_rsp_space;
  logic                    work_space;
  logic                    fw_request_space;
  logic                    hdr_rsp_busy;
  logic                    work_busy;
  logic                    nop_busy;
  logic                    fw_request_busy;
  logic                    work_valid;
  tx_work_t                work_head;
  logic                    work_pop;
  logic                    nop_valid;
  tx_work_t                nop_head;
  logic                    nop_pop;
  logic                    prefetch_valid;
  logic             [ 2:0] prefetch_count;
  logic                    prefetch_ready;
  logic                    submit_valid;
  logic                    submit_pop;
  backend_request_t        submit_head;
  submit_count_t           submit_count;
  logic                    submit_ready;

  assign task_mirror_in = '{index: task_mirror_index, data: task_mirror_data};
  assign task_tag = task_mirror_pushed_q + 16'(task_mirror_push);
  assign sess_tag = sess_mirror_pushed_q + 16'(sess_mirror_push);
  assign output_space = hdr_rsp_space && work_space && fw_request_space &&
      prefetch_count <= 3'd2 && submit_count <= submit_count_t'(SubmitDepth - 3) &&
      event_count <= 3'd2 && task_mirror_count <= 4'd6;

  // Recovery commands, with the Time2Retain ends of waiting tasks
  logic     engine_recover_valid;
  logic     engine_recover_pop;
  recover_t engine_recover;
  logic     orphan_push;
  conn_t    orphan_conn;
  logic     [15:0] orphan_seconds;
  logic     expire_valid;
  logic     expire_pop;
  conn_t    expire_conn;
  logic     reassign_busy;

  cw_task_orphan u_orphan (
      .free_clk     (free_clk),
      .rst_n        (rst_n),
      .now_us       (time_base.data.now_us),
      .start_valid  (orphan_push),
      .start_conn   (orphan_conn),
      .start_seconds(orphan_seconds),
      .expire_valid (expire_valid),
      .expire_conn  (expire_conn),
      .expire_pop   (expire_pop)
  );

  cw_task_reassign u_reassign (
      .clk          (clk),
      .rst_n        (rst_n),
      .command_valid(recover_valid),
      .command_pop  (recover_pop),
      .command      (recover_head),
      .expire_valid (expire_valid),
      .expire_pop   (expire_pop),
      .expire_conn  (expire_conn),
      .tx_req_valid (task_tx.req_valid),
      .tx_req_ready (task_tx.req_ready),
      .tx_req_index (task_tx.req_index),
      .tx_rsp_valid (task_tx.rsp_valid),
      .tx_rsp_data  (task_tx.rsp_data),
      .recover_valid(engine_recover_valid),
      .recover_pop  (engine_recover_pop),
      .recover      (engine_recover),
      .busy         (reassign_busy)
  );

  cw_task_engine u_engine (
      .clk            (clk),
      .free_clk       (free_clk),
      .rst_n          (rst_n),
      .cfg            (config_now),
      .request_valid  (request_valid),
      .request_pop    (request_pop),
      .request        (request_head),
      .pdu_end_queued (pdu_end_queued),
      .pdu_end_offered(pdu_end.valid && pdu_end.ready),
      .pdu_end_pop    (pdu_end_pop),
      .pdu_end        (pdu_end_head),
      .tx_done_valid  (tx_done_valid),
      .tx_done_pop    (tx_done_pop),
      .tx_done        (tx_done_head),
      .backend_valid  (backend_valid),
      .backend_pop    (backend_pop),
      .backend_done   (backend_head),
      .fw_done_valid  (fw_done_valid),
      .fw_done_pop    (fw_done_pop),
      .fw_done        (fw_done_head),
      .recover_valid  (engine_recover_valid),
      .recover_pop    (engine_recover_pop),
      .recover        (engine_recover),
      .output_space   (output_space),
      .hdr_rsp_push   (hdr_rsp_push),
      .hdr_rsp        (hdr_rsp_in),
      .work_push      (work_push),
      .work           (work_in),
      .prefetch_push  (prefetch_push),
      .prefetch       (prefetch_in),
      .fw_request_push(fw_request_push),
      .fw_request     (fw_request_in),
      .submit_push    (submit_push),
      .submit         (submit_in),
      .session_push   (event_push),
      .session_event  (event_in),
      .free_push      (free_release),
      .free_task      (free_release_task),
      .mirror_push    (task_mirror_push),
      .mirror_index   (task_mirror_index),
      .mirror_data    (task_mirror_data),
      .orphan_push    (orphan_push),
      .orphan_conn    (orphan_conn),
      .orphan_seconds (orphan_seconds),
      .retain_listed  (retain_listed),
      .busy           (engine_busy)
  );

  // Header answers, transmit work and firmware requests wait for the task mirror
  cw_task_gate #(
      .Width  ($bits(hdr_rsp_t)),
      .Depth  (5),
      .Reserve(3)
  ) u_hdr_rsp (
      .clk          (clk),
      .rst_n        (rst_n),
      .push         (hdr_rsp_push),
      .push_data    (hdr_rsp_in),
      .push_tag     (task_tag),
      .space        (hdr_rsp_space),
      .pop_valid    (hdr_rsp.valid),
      .pop_ready    (hdr_rsp.ready),
      .pop_data     (hdr_rsp.data),
      .mirror_done  (task_mirror_done_q),
      .mirror_accept(task_mirror_valid && task_cmd.req_ready),
      .busy         (hdr_rsp_busy)
  );

  cw_task_gate #(
      .Width  ($bits(tx_work_t)),
      .Depth  (5),
      .Reserve(3)
  ) u_work (
      .clk          (clk),
      .rst_n        (rst_n),
      .push         (work_push),
      .push_data    (work_in),
      .push_tag     (task_tag),
      .space        (work_space),
      .pop_valid    (work_valid),
      .pop_ready    (work_pop),
      .pop_data     (work_head),
      .mirror_done  (task_mirror_done_q),
      .mirror_accept(task_mirror_valid && task_cmd.req_ready),
      .busy         (work_busy)
  );

  cw_task_gate #(
      .Width($bits(tx_work_t)),
      .Depth(4)
  ) u_nop (
      .clk          (clk),
      .rst_n        (rst_n),
      .push         (nop_push),
      .push_data    (nop_work),
      .push_tag     (sess_tag),
      .space        (nop_space),
      .pop_valid    (nop_valid),
      .pop_ready    (nop_pop),
      .pop_data     (nop_head),
      .mirror_done  (sess_mirror_done_q),
      .mirror_accept(sess_mirror_valid && sess_seq.req_ready),
      .busy         (nop_busy)
  );

  // Hold a request for every task entry and every connection's login slot, so the engine never
  // waits for firmware to pop the exception queue
  cw_task_gate #(
      .Width  ($bits(fw_request_t)),
      .Depth  (FwRequestDepth),
      .Reserve(3),
      .Macro  (1'b1)
  ) u_fw_request (
      .clk          (clk),
      .rst_n        (rst_n),
      .push         (fw_request_push),
      .push_data    (fw_request_in),
      .push_tag     (task_tag),
      .space        (fw_request_space),
      .pop_valid    (fw_request.valid),
      .pop_ready    (fw_request.ready),
      .pop_data     (fw_request.data),
      .mirror_done  (task_mirror_done_q),
      .mirror_accept(task_mirror_valid && task_cmd.req_ready),
      .busy         (fw_request_busy)
  );

  // Merge task work and NOP-In work into one held output register
  logic     work_out_q;
  tx_work_t work_out_data_q;
  logic     work_load;

  assign work_load = (!work_out_q || tx_work.ready) && (work_valid || nop_valid);
  assign work_pop  = work_load && work_valid;
  assign nop_pop   = work_load && !work_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      work_out_q <= 1'b0;
    end else if (work_load) begin
      work_out_q <= 1'b1;
    end else if (tx_work.ready) begin
      work_out_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (work_load) begin
      work_out_data_q <= work_valid ? work_head : nop_head;
    end
  end

  assign tx_work.valid = work_out_q;
  assign tx_work.data  = work_out_data_q;

  cw_fifo #(
      .Width($bits(tx_prefetch_t)),
      .Depth(5)
  ) u_prefetch (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(prefetch_push),
      .push_ready(prefetch_ready),
      .push_data (prefetch_in),
      .pop_valid (prefetch_valid),
      .pop_ready (tx_prefetch.ready),
      .pop_data  (tx_prefetch.data),
      .count     (prefetch_count)
  );
  assign tx_prefetch.valid = prefetch_valid;

  // ---------------------------------------------------------------------------
  // Backend submission and completion
  // ---------------------------------------------------------------------------
  logic        submit_busy;
  logic        submit_stopped;
  logic        complete_busy;
  logic        complete_failed;
  logic [15:0] sq_head;
  logic          complete_valid;
  logic          complete_pop;
  backend_done_t complete_head;
  logic          sense_valid;
  logic          sense_pop;
  backend_done_t sense_head;

  // Sense entries written for the engine's own CHECK CONDITION answer like backend completions
  assign backend_valid = complete_valid || sense_valid;
  assign backend_head = complete_valid ? complete_head : sense_head;
  assign complete_pop = backend_pop && complete_valid;
  assign sense_pop = backend_pop && !complete_valid;

  // Queue a request for every task, so a full backend ring never holds up the headers behind it
  cw_fifo #(
      .Width($bits(backend_request_t)),
      .Depth(SubmitDepth)
  ) u_submit_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(submit_push),
      .push_ready(submit_ready),
      .push_data (submit_in),
      .pop_valid (submit_valid),
      .pop_ready (submit_pop),
      .pop_data  (submit_head),
      .count     (submit_count)
  );

  cw_task_submit u_submit (
      .clk          (clk),
      .free_clk     (free_clk),
      .rst_n        (rst_n),
      .cfg          (config_now),
      .request_valid(submit_valid),
      .request_pop  (submit_pop),
      .request      (submit_head),
      .sq_head      (sq_head),
      .sq_tail      (sq_tail.data),
      .stopped      (submit_stopped),
      .sense_valid  (sense_valid),
      .sense_pop    (sense_pop),
      .sense_done   (sense_head),
      .dma_wr       (dma_wr),
      .busy         (submit_busy)
  );

  cw_task_complete u_complete (
      .clk           (clk),
      .free_clk      (free_clk),
      .rst_n         (rst_n),
      .cfg           (config_now),
      .doorbell_valid(cq_doorbell.valid),
      .doorbell_ready(cq_doorbell.ready),
      .doorbell_tail (cq_doorbell.data),
      .dma_rd        (dma_rd),
      .done_valid    (complete_valid),
      .done_pop      (complete_pop),
      .done          (complete_head),
      .sq_head       (sq_head),
      .cq_head       (cq_head.data),
      .failed        (complete_failed),
      .busy          (complete_busy)
  );

  // A stopped submission queue keeps busy high only while entries wait in it
  assign busy = hdr_busy || window_busy || engine_busy || free_busy || submit_busy ||
      complete_busy || request_valid || event_valid || sess_mirror_valid || task_mirror_valid ||
      pdu_end_valid || tx_done_valid || fw_done_valid || recover_valid || hdr_rsp_busy ||
      reassign_busy || expire_valid ||
      work_busy || nop_busy || fw_request_busy || work_out_q || prefetch_valid || setup_valid ||
      (submit_valid && !submit_stopped);

  logic unused;
  assign unused = ^{setup_count, free_available, request_ready, event_ready, sess_mirror_ready, task_mirror_ready,
                    prefetch_ready, submit_ready, pdu_end_count, tx_done_count, fw_done_count,
                    recover_count, complete_failed, sess_seq.rsp_valid, sess_seq.rsp_data,
                    task_cmd.rsp_valid, task_cmd.rsp_data, sess_tag};

endmodule
