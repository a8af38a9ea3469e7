// PDU transmit

module cw_pdutx
  import cw_pkg::*;
  import cw_pdutx_pkg::*;
(
    input  logic               clk,
    input  logic               free_clk,
    input  logic               rst_n,
           cw_cfg_if.sink      cfg,
    output logic               busy,
    output logic               fw_sent,
    output logic [ConnCount-1:0] answer_backlog,
           cw_msg_if.rx        task_work,
           cw_msg_if.rx        erl_work,
           cw_msg_if.rx        fw_pdu,
           cw_msg_if.tx        tx_hint,
           cw_level_if.tx      slot_writes,
           cw_msg_if.rx        tx_acked,
           cw_msg_if.tx        tx_done,
           cw_msg_if.rx        conn_cmd,
           cw_msg_if.rx        reject_header,
           cw_ctx_if.client    pdu_tx,
           cw_ctx_if.client    task_tx,
           cw_ctx_if.client    task_cmd,
           cw_ctx_if.client    sess_cfg,
           cw_ctx_if.client    sess_seq,
           cw_ctx_if.client    conn_cfg,
           cw_dma_rd_if.client dma_rd,
           cw_dma_wr_if.client dma_wr
);

  // Register the configuration for the build and the header reads, so that their address adders
  // and the block size shift start at flops. The copy runs on the free-running clock to follow
  // the configuration while the unit's clock is stopped.
  cw_cfg_t cfg_q;

  always_ff @(posedge free_clk) begin
    cfg_q <= cfg.cfg;
  end

  // Queue erl work, so that its ready does not depend on the kind it carries
  tx_work_t   erl_head;
  logic       erl_head_valid;
  logic       erl_head_ready;
  logic [1:0] erl_count;

  cw_fifo #(
      .Width($bits(tx_work_t)),
      .Depth(2)
  ) u_erl (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(erl_work.valid),
      .push_ready(erl_work.ready),
      .push_data (erl_work.data),
      .pop_valid (erl_head_valid),
      .pop_ready (erl_head_ready),
      .pop_data  (erl_head),
      .count     (erl_count)
  );

  // Status replays and Rejects go to the header buffers, other erl work to the lists
  logic replay_work;
  logic reject_work;
  logic replay_ready;
  logic reject_ready;
  logic erl_list_ready;

  assign replay_work = erl_head.kind == TXW_STATUS_REPLAY;
  assign reject_work = erl_head.kind == TXW_REJECT;
  assign erl_head_ready = replay_work ? replay_ready : reject_work ? reject_ready : erl_list_ready;
  assign reject_header.ready = reject_ready;

  // Work lists
  logic                       fw_item_valid;
  logic                       fw_item_ready;
  item_t                      fw_item;
  logic                       ack_clear;
  conn_t                      ack_clear_conn;
  logic                       step_valid;
  logic                       step_ready;
  step_t                      step;
  logic                       finish_valid;
  finish_t                    finish;

  // Context and build
  logic                       bundle_valid;
  logic                       bundle_ready;
  bundle_t                    bundle;
  logic                       pdu_write_valid;
  logic                       pdu_write_ready;
  conn_t                      pdu_write_index;
  pdu_tx_ctx_t                pdu_write_data;
  logic                       task_write_valid;
  logic                       task_write_ready;
  task_t                      task_write_index;
  task_tx_t                   task_write_data;
  fw_buffer_t                 fw_select;
  logic        [BhsWidth-1:0] fw_bhs;
  logic                       fw_release;
  fw_buffer_t                 fw_release_buffer;
  logic                       fw_counted;

  // Outputs of a step
  logic                       slot_valid;
  logic                       slot_ready;
  slot_job_t                  slot_job;
  logic                       credit_valid;
  logic                       credit_ready;
  tx_done_t                   credit;
  logic                       append_valid;
  ack_entry_t                 append;
  logic                       drain_valid;
  logic                       drain_ready;
  drain_job_t                 drain;
  logic                       acked_done_valid;
  logic                       acked_done_ready;
  tx_done_t                   acked_done;
  logic                       done_push_ready;
  logic        [         2:0] done_count;

  logic                       lists_busy;
  logic                       fwread_busy;
  logic                       context_busy;
  logic                       build_busy;
  logic                       slot_busy;
  logic                       ack_busy;

  // Queue connection commands, so that the acknowledgement ready does not depend on the command port
  conn_cmd_t                  cmd_data;
  logic                       cmd_valid;
  logic                       cmd_ready;
  logic [1:0]                 cmd_count;

  cw_fifo #(
      .Width($bits(conn_cmd_t)),
      .Depth(2)
  ) u_cmd (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(conn_cmd.valid),
      .push_ready(conn_cmd.ready),
      .push_data (conn_cmd.data),
      .pop_valid (cmd_valid),
      .pop_ready (cmd_ready),
      .pop_data  (cmd_data),
      .count     (cmd_count)
  );

  // Queue acknowledgements, so that their ready does not depend on the connection they name
  tx_acked_t acked_data;
  logic      acked_valid;
  logic      acked_ready;
  logic [1:0] acked_count;

  cw_fifo #(
      .Width($bits(tx_acked_t)),
      .Depth(2)
  ) u_acked (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tx_acked.valid),
      .push_ready(tx_acked.ready),
      .push_data (tx_acked.data),
      .pop_valid (acked_valid),
      .pop_ready (acked_ready),
      .pop_data  (acked_data),
      .count     (acked_count)
  );

  open_count_t open_count[ConnCount];

  cw_pdutx_lists u_lists (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (cfg.init_done),
      .task_valid    (task_work.valid),
      .task_ready    (task_work.ready),
      .task_data     (task_work.data),
      .erl_valid     (erl_head_valid && !replay_work && !reject_work),
      .erl_ready     (erl_list_ready),
      .erl_data      (erl_head),
      .fw_valid      (fw_item_valid),
      .fw_ready      (fw_item_ready),
      .fw_data       (fw_item),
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
      .busy          (lists_busy)
  );

  cw_pdutx_fwread u_fwread (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (cfg.init_done),
      .pdu_valid       (fw_pdu.valid),
      .pdu_ready       (fw_pdu.ready),
      .pdu_data        (fw_pdu.data),
      .status_ring_base(cfg_q.status_ring_base),
      .replay_valid    (erl_head_valid && replay_work),
      .replay_ready    (replay_ready),
      .replay_data     (erl_head),
      .reject_valid    (erl_head_valid && reject_work && reject_header.valid),
      .reject_ready    (reject_ready),
      .reject_work     (erl_head),
      .reject_bhs      (reject_header.data.bhs),
      .writes_open     (slot_writes.data),
      .rd_req_valid    (dma_rd.req_valid),
      .rd_req_ready    (dma_rd.req_ready),
      .rd_req          (dma_rd.req),
      .rd_rsp_valid    (dma_rd.rsp_valid),
      .rd_rsp_ready    (dma_rd.rsp_ready),
      .rd_rsp          (dma_rd.rsp),
      .item_valid      (fw_item_valid),
      .item_ready      (fw_item_ready),
      .item            (fw_item),
      .bhs_select      (fw_select),
      .bhs             (fw_bhs),
      .release_valid   (fw_release),
      .release_buffer  (fw_release_buffer),
      .busy            (fwread_busy)
  );

  cw_pdutx_context u_context (
      .clk             (clk),
      .rst_n           (rst_n),
      .step_valid      (step_valid),
      .step_ready      (step_ready),
      .step            (step),
      .bundle_valid    (bundle_valid),
      .bundle_ready    (bundle_ready),
      .bundle          (bundle),
      .pdu_write_valid (pdu_write_valid),
      .pdu_write_ready (pdu_write_ready),
      .pdu_write_index (pdu_write_index),
      .pdu_write_data  (pdu_write_data),
      .task_write_valid(task_write_valid),
      .task_write_ready(task_write_ready),
      .task_write_index(task_write_index),
      .task_write_data (task_write_data),
      .pdu_tx          (pdu_tx),
      .task_tx         (task_tx),
      .conn_cfg        (conn_cfg),
      .task_cmd        (task_cmd),
      .sess_cfg        (sess_cfg),
      .sess_seq        (sess_seq),
      .busy            (context_busy)
  );

  cw_pdutx_build u_build (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg_q),
      .bundle_valid     (bundle_valid),
      .bundle_ready     (bundle_ready),
      .bundle           (bundle),
      .fw_select        (fw_select),
      .fw_bhs           (fw_bhs),
      .fw_release       (fw_release),
      .fw_release_buffer(fw_release_buffer),
      .fw_counted       (fw_counted),
      .pdu_write_valid  (pdu_write_valid),
      .pdu_write_ready  (pdu_write_ready),
      .pdu_write_index  (pdu_write_index),
      .pdu_write_data   (pdu_write_data),
      .task_write_valid (task_write_valid),
      .task_write_ready (task_write_ready),
      .task_write_index (task_write_index),
      .task_write_data  (task_write_data),
      .finish_valid     (finish_valid),
      .finish           (finish),
      .slot_valid       (slot_valid),
      .slot_ready       (slot_ready),
      .slot_job         (slot_job),
      .done_valid       (credit_valid),
      .done_ready       (credit_ready),
      .done             (credit),
      .append_valid     (append_valid),
      .append           (append),
      .drain_valid      (drain_valid),
      .drain_ready      (drain_ready),
      .drain            (drain),
      .busy             (build_busy)
  );

  cw_pdutx_slot u_slot (
      .clk          (clk),
      .open_count   (open_count),
      .rst_n        (rst_n),
      .job_valid    (slot_valid),
      .job_ready    (slot_ready),
      .job          (slot_job),
      .wr_req_valid (dma_wr.req_valid),
      .wr_req_ready (dma_wr.req_ready),
      .wr_req       (dma_wr.req),
      .wr_data_valid(dma_wr.data_valid),
      .wr_data_ready(dma_wr.data_ready),
      .wr_data      (dma_wr.data),
      .wr_done_valid(dma_wr.done_valid),
      .wr_done      (dma_wr.done),
      .hint_valid   (tx_hint.valid),
      .hint_ready   (tx_hint.ready),
      .hint         (tx_hint.data),
      .writes_open  (slot_writes.data),
      .busy         (slot_busy)
  );

  cw_pdutx_ack u_ack (
      .clk         (clk),
      .rst_n       (rst_n),
      .append_valid(append_valid),
      .append      (append),
      .clear_valid (ack_clear),
      .clear_conn  (ack_clear_conn),
      .drain_valid (drain_valid),
      .drain_ready (drain_ready),
      .drain       (drain),
      .done_valid  (acked_done_valid),
      .done_ready  (acked_done_ready),
      .done        (acked_done),
      .busy        (ack_busy)
  );

  // Merge task notices, commit stage first
  assign credit_ready = done_push_ready;
  assign acked_done_ready = done_push_ready && !credit_valid;

  cw_fifo #(
      .Width($bits(tx_done_t)),
      .Depth(4)
  ) u_done (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(credit_valid || acked_done_valid),
      .push_ready(done_push_ready),
      .push_data (credit_valid ? credit : acked_done),
      .pop_valid (tx_done.valid),
      .pop_ready (tx_done.ready),
      .pop_data  (tx_done.data),
      .count     (done_count)
  );

  // Report a firmware PDU once its slot is committed to the ring
  // A status replay frees its header buffer but is not a firmware PDU
  assign fw_sent = fw_release && fw_counted;

  assign busy = lists_busy || fwread_busy || context_busy || build_busy || slot_busy ||
      ack_busy || done_count != '0 || cmd_count != '0 || erl_count != '0 ||
      acked_count != '0;

endmodule
