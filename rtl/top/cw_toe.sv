// Cicada-TOE top level

module cw_toe
  import cw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // MAC receive
    input  mac_data_t s_axis_rx_tdata,
    input  mac_keep_t s_axis_rx_tkeep,
    input  logic      s_axis_rx_tlast,
    input  logic      s_axis_rx_tuser,
    input  logic      s_axis_rx_tvalid,
    output logic      s_axis_rx_tready,

    // MAC transmit
    output mac_data_t m_axis_tx_tdata,
    output mac_keep_t m_axis_tx_tkeep,
    output logic      m_axis_tx_tlast,
    output logic      m_axis_tx_tuser,
    output logic      m_axis_tx_tvalid,
    input  logic      m_axis_tx_tready,

    // DRAM
    output axi_id_t                     m_axi_awid,
    output addr_t                       m_axi_awaddr,
    output logic      [AxiLenWidth-1:0] m_axi_awlen,
    output logic      [            2:0] m_axi_awsize,
    output logic      [            1:0] m_axi_awburst,
    output logic                        m_axi_awvalid,
    input  logic                        m_axi_awready,
    output axi_data_t                   m_axi_wdata,
    output axi_strb_t                   m_axi_wstrb,
    output logic                        m_axi_wlast,
    output logic                        m_axi_wvalid,
    input  logic                        m_axi_wready,
    input  axi_id_t                     m_axi_bid,
    input  logic      [            1:0] m_axi_bresp,
    input  logic                        m_axi_bvalid,
    output logic                        m_axi_bready,
    output axi_id_t                     m_axi_arid,
    output addr_t                       m_axi_araddr,
    output logic      [AxiLenWidth-1:0] m_axi_arlen,
    output logic      [            2:0] m_axi_arsize,
    output logic      [            1:0] m_axi_arburst,
    output logic                        m_axi_arvalid,
    input  logic                        m_axi_arready,
    input  axi_id_t                     m_axi_rid,
    input  axi_data_t                   m_axi_rdata,
    input  logic      [            1:0] m_axi_rresp,
    input  logic                        m_axi_rlast,
    input  logic                        m_axi_rvalid,
    output logic                        m_axi_rready,

    // Registers
    input  apb_addr_t       paddr,
    input  logic            psel,
    input  logic            penable,
    input  logic            pwrite,
    input  apb_data_t       pwdata,
    input  logic      [3:0] pstrb,
    input  logic      [2:0] pprot,
    output apb_data_t       prdata,
    output logic            pready,
    output logic            pslverr,

    output logic irq
);

  // --------------------------------------------------------------------------
  // Configuration, time base and status levels
  // --------------------------------------------------------------------------
  cw_cfg_if cfg_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_level_if #(
      .T(time_base_t)
  ) time_base (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_level_if #(
      .T(logic)
  ) ctx_ready (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_level_if #(
      .T(logic)
  ) dma_idle (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_level_if #(
      .T(logic [UnitCount-1:0])
  ) unit_clock_on (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_level_if #(
      .T(cw_fw_pkg::fw_activity_t)
  ) activity (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_level_if #(
      .T(logic [ConnCount-1:0])
  ) slot_writes (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_level_if #(
      .T(logic [15:0])
  ) backend_sq_tail (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_level_if #(
      .T(logic [15:0])
  ) backend_cq_head (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // --------------------------------------------------------------------------
  // Receive path messages
  // --------------------------------------------------------------------------
  cw_msg_if #(
      .T(conn_table_cmd_t)
  ) ctab_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(conn_table_rsp_t)
  ) ctab_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(rx_segment_t)
  ) rx_segment (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(fs_read_req_t)
  ) fs_read_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(fs_read_data_t)
  ) fs_read_data (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(fs_release_t)
  ) fs_release (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(fw_frame_beat_t)
  ) fw_frame (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(drop_reason_e)
  ) rxparse_drop (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(drop_reason_e)
  ) tcprx_drop (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(rx_chunk_t)
  ) rx_chunk (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(ack_fields_t)
  ) ack_fields (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(rx_event_t)
  ) rx_event (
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
      .T(rx_error_t)
  ) rx_error (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // --------------------------------------------------------------------------
  // Timer messages
  // --------------------------------------------------------------------------
  cw_msg_if #(
      .T(timer_cmd_t)
  ) tcprx_timer (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(timer_cmd_t)
  ) tcptx_timer (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(timer_expiry_t)
  ) timer_expiry (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // --------------------------------------------------------------------------
  // Transmit path messages
  // --------------------------------------------------------------------------
  cw_msg_if #(
      .T(tx_work_t)
  ) task_work (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(tx_work_t)
  ) erl_work (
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
      .T(tx_hint_t)
  ) tx_hint (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(tx_acked_t)
  ) tx_acked (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(tx_done_t)
  ) tx_done (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // --------------------------------------------------------------------------
  // Firmware, recovery and event messages
  // --------------------------------------------------------------------------
  cw_msg_if #(
      .T(fw_request_t)
  ) fw_request (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(fw_header_t)
  ) fw_header (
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
      .T(fw_pdu_t)
  ) fw_pdu (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(raw_frame_t)
  ) raw_frame (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(conn_cmd_t)
  ) conn_cmd_tcprx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(conn_cmd_t)
  ) conn_cmd_tcptx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(conn_cmd_t)
  ) conn_cmd_pdurx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(conn_cmd_t)
  ) conn_cmd_pdutx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(conn_cmd_t)
  ) erl_tcptx_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(conn_cmd_t)
  ) erl_tcprx_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(conn_cmd_t)
  ) erl_pdurx_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(conn_t)
  ) pdurx_stopped (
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
  cw_msg_if #(
      .T(recover_t)
  ) fw_erl_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(conn_event_t)
  ) tcprx_event (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(conn_event_t)
  ) tcptx_event (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(conn_event_t)
  ) erl_event (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(dma_error_t)
  ) dma_error (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(dma_error_t)
  ) dma_error_erl (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(reject_header_t)
  ) reject_header (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(ctx_access_req_t)
  ) ctx_access_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(ctx_access_rsp_t)
  ) ctx_access_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // --------------------------------------------------------------------------
  // Context ports
  // --------------------------------------------------------------------------
  cw_ctx_if #(
      .T(conn_cfg_t),
      .Depth(ConnCount)
  ) conn_cfg_rxparse (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(conn_cfg_t),
      .Depth(ConnCount)
  ) conn_cfg_tcprx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(conn_cfg_t),
      .Depth(ConnCount)
  ) conn_cfg_tcptx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(conn_cfg_t),
      .Depth(ConnCount)
  ) conn_cfg_pdurx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(conn_cfg_t),
      .Depth(ConnCount)
  ) conn_cfg_pdutx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(tcp_rx_ctx_t),
      .Depth(ConnCount)
  ) tcp_rx_own (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(tcp_rx_ctx_t),
      .Depth(ConnCount)
  ) tcp_rx_tcptx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(tcp_tx_ctx_t),
      .Depth(ConnCount)
  ) tcp_tx_own (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(tcp_tx_ctx_t),
      .Depth(ConnCount)
  ) tcp_tx_tcprx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(pdu_rx_ctx_t),
      .Depth(ConnCount)
  ) pdu_rx_own (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(pdu_tx_ctx_t),
      .Depth(ConnCount)
  ) pdu_tx_own (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(pdu_tx_ctx_t),
      .Depth(ConnCount)
  ) pdu_tx_erl (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(sess_cfg_t),
      .Depth(SessCount)
  ) sess_cfg_task (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(sess_cfg_t),
      .Depth(SessCount)
  ) sess_cfg_pdurx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(sess_cfg_t),
      .Depth(SessCount)
  ) sess_cfg_pdutx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(sess_cfg_t),
      .Depth(SessCount)
  ) sess_cfg_erl (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(sess_seq_t),
      .Depth(SessCount)
  ) sess_seq_own (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(sess_seq_t),
      .Depth(SessCount)
  ) sess_seq_pdutx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(sess_seq_t),
      .Depth(SessCount)
  ) sess_seq_erl (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(task_cmd_t),
      .Depth(TaskCount)
  ) task_cmd_own (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(task_cmd_t),
      .Depth(TaskCount)
  ) task_cmd_pdurx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(task_cmd_t),
      .Depth(TaskCount)
  ) task_cmd_pdutx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(task_cmd_t),
      .Depth(TaskCount)
  ) task_cmd_erl (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(task_tx_t),
      .Depth(TaskCount)
  ) task_tx_own (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(task_tx_t),
      .Depth(TaskCount)
  ) task_tx_task (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(task_tx_t),
      .Depth(TaskCount)
  ) task_tx_erl (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // --------------------------------------------------------------------------
  // DMA client ports
  // --------------------------------------------------------------------------
  cw_dma_rd_if dma_rd_tcptx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_dma_rd_if dma_rd_tcprx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_dma_rd_if dma_rd_fw (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_dma_rd_if dma_rd_task (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_dma_rd_if dma_rd_pdutx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_dma_wr_if dma_wr_pdurx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_dma_wr_if dma_wr_tcprx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_dma_wr_if dma_wr_tcptx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_dma_wr_if dma_wr_pdutx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_dma_wr_if dma_wr_task (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_dma_wr_if dma_wr_fw (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // --------------------------------------------------------------------------
  // Activity pulses for the statistics and the sent counters
  // --------------------------------------------------------------------------
  cw_fw_pkg::fw_activity_t activity_now;
  cw_fw_pkg::fw_activity_t activity_q;
  logic                    raw_sent;
  logic                    retransmit;
  logic                    fw_pdu_sent;

  assign activity_now.rx_frame = s_axis_rx_tvalid && s_axis_rx_tready && s_axis_rx_tlast;
  assign activity_now.tx_frame = m_axis_tx_tvalid && m_axis_tx_tready && m_axis_tx_tlast &&
      !m_axis_tx_tuser;
  assign activity_now.rx_pdu = hdr_req.valid && hdr_req.ready;
  assign activity_now.rx_snack = rx_error.valid && rx_error.ready && rx_error.data.kind == RXERR_SNACK;
  assign activity_now.tx_pdu = tx_hint.valid && tx_hint.ready;
  assign activity_now.retransmit = retransmit;
  assign activity_now.digest_error = rx_error.valid && rx_error.ready &&
      (rx_error.data.kind == RXERR_HEADER_DIGEST || rx_error.data.kind == RXERR_DATA_DIGEST);
  assign activity_now.raw_sent = raw_sent;
  assign activity_now.pdu_sent = fw_pdu_sent;

  // Register the pulses on the free-running clock, so fw wakes from a flop a cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      activity_q <= '0;
    end else begin
      activity_q <= activity_now;
    end
  end

  assign activity.data = activity_q;

  // --------------------------------------------------------------------------
  // Clock gates
  // --------------------------------------------------------------------------
  logic [UnitCount-1:0] unit_busy;
  logic [UnitCount-1:0] unit_wake;
  logic [UnitCount-1:0] unit_enable;
  logic [UnitCount-1:0] unit_clk;

  // Requests into ctx and dma, gathered for their wake terms
  logic [         25:0] ctx_request_valid;
  logic [         12:0] dma_request_valid;

  // Wake each unit on any valid at its inputs, so a first transfer is never lost
  assign unit_wake[UNIT_RXPARSE] = s_axis_rx_tvalid | ctab_cmd.valid | fs_read_req.valid |
      fs_release.valid | conn_cfg_rxparse.rsp_valid;
  assign unit_wake[UNIT_TCPRX] = rx_segment.valid | fs_read_data.valid | conn_cmd_tcprx.valid |
      erl_tcprx_cmd.valid | tcp_rx_own.rsp_valid | tcp_tx_tcprx.rsp_valid | conn_cfg_tcprx.rsp_valid |
      dma_rd_tcprx.rsp_valid | dma_wr_tcprx.done_valid;
  assign unit_wake[UNIT_TCPTX] = ack_fields.valid | rx_event.valid | timer_expiry.valid |
      tx_prefetch.valid | tx_hint.valid | raw_frame.valid | conn_cmd_tcptx.valid |
      erl_tcptx_cmd.valid | tcp_tx_own.rsp_valid | tcp_rx_tcptx.rsp_valid |
      conn_cfg_tcptx.rsp_valid | dma_rd_tcptx.rsp_valid | dma_wr_tcptx.done_valid;
  assign unit_wake[UNIT_TIMER] = tcprx_timer.valid | tcptx_timer.valid;
  assign unit_wake[UNIT_CTX] = ctx_access_req.valid | (|ctx_request_valid);
  assign unit_wake[UNIT_PDURX] = rx_chunk.valid | hdr_rsp.valid | conn_cmd_pdurx.valid |
      erl_pdurx_cmd.valid | pdu_rx_own.rsp_valid | conn_cfg_pdurx.rsp_valid |
      sess_cfg_pdurx.rsp_valid | task_cmd_pdurx.rsp_valid | dma_wr_pdurx.done_valid;
  assign unit_wake[UNIT_TASK] = hdr_req.valid | pdu_end.valid | tx_done.valid |
      fw_completion.valid | cq_doorbell.valid | recover.valid | sess_setup.valid |
      sess_seq_own.rsp_valid |
      task_cmd_own.rsp_valid | sess_cfg_task.rsp_valid | task_tx_task.rsp_valid |
      dma_rd_task.rsp_valid | dma_wr_task.done_valid;
  assign unit_wake[UNIT_PDUTX] = task_work.valid | erl_work.valid | reject_header.valid |
      fw_pdu.valid | tx_acked.valid | conn_cmd_pdutx.valid | pdu_tx_own.rsp_valid | task_tx_own.rsp_valid |
      task_cmd_pdutx.rsp_valid | sess_cfg_pdutx.rsp_valid | sess_seq_pdutx.rsp_valid |
      conn_cfg_pdutx.rsp_valid | dma_rd_pdutx.rsp_valid | dma_wr_pdutx.done_valid;
  assign unit_wake[UNIT_ERL] = rx_error.valid | fw_erl_cmd.valid | tcprx_event.valid |
      tcptx_event.valid | pdurx_stopped.valid | pdu_tx_erl.rsp_valid | sess_cfg_erl.rsp_valid |
      sess_seq_erl.rsp_valid | task_cmd_erl.rsp_valid | task_tx_erl.rsp_valid |
      dma_error_erl.valid;
  assign unit_wake[UNIT_DMA] = (|dma_request_valid) | m_axi_bvalid | m_axi_rvalid;
  assign unit_wake[UNIT_FW] = psel | ctab_rsp.valid | fw_frame.valid | rxparse_drop.valid |
      tcprx_drop.valid | erl_event.valid | dma_error.valid | fw_request.valid | fw_header.valid |
      ctx_access_rsp.valid | dma_wr_fw.done_valid | dma_rd_fw.rsp_valid | (|activity.data);

  assign ctx_request_valid = {
    conn_cfg_rxparse.req_valid,
    conn_cfg_tcprx.req_valid,
    conn_cfg_tcptx.req_valid,
    conn_cfg_pdurx.req_valid,
    conn_cfg_pdutx.req_valid,
    tcp_rx_own.req_valid,
    tcp_rx_tcptx.req_valid,
    tcp_tx_own.req_valid,
    tcp_tx_tcprx.req_valid,
    pdu_rx_own.req_valid,
    pdu_tx_own.req_valid,
    pdu_tx_erl.req_valid,
    sess_cfg_task.req_valid,
    sess_cfg_pdurx.req_valid,
    sess_cfg_pdutx.req_valid,
    sess_cfg_erl.req_valid,
    sess_seq_own.req_valid,
    sess_seq_pdutx.req_valid,
    sess_seq_erl.req_valid,
    task_cmd_own.req_valid,
    task_cmd_pdurx.req_valid,
    task_cmd_pdutx.req_valid,
    task_cmd_erl.req_valid,
    task_tx_own.req_valid,
    task_tx_task.req_valid,
    task_tx_erl.req_valid
  };

  assign dma_request_valid = {
    dma_rd_tcptx.req_valid,
    dma_rd_tcprx.req_valid,
    dma_rd_task.req_valid,
    dma_rd_pdutx.req_valid,
    dma_rd_fw.req_valid,
    dma_wr_pdurx.req_valid,
    dma_wr_tcprx.req_valid,
    dma_wr_tcptx.req_valid,
    dma_wr_pdutx.req_valid,
    dma_wr_task.req_valid,
    dma_wr_fw.req_valid,
    dma_wr_pdurx.data_valid | dma_wr_tcprx.data_valid | dma_wr_tcptx.data_valid,
    dma_wr_pdutx.data_valid | dma_wr_task.data_valid | dma_wr_fw.data_valid
  };

  // Keep every gate open during reset so the units see it
  assign unit_enable = unit_busy | unit_wake | cfg_bus.cfg.unit_clock_force |
      {UnitCount{cfg_bus.cfg.force_clock_on | ~rst_n}};
  assign unit_clock_on.data = unit_enable;

  for (genvar unit = 0; unit < UnitCount; unit++) begin : g_gate
    cw_clock_gate u_gate (
        .clk        (clk),
        .enable     (unit_enable[unit]),
        .test_enable(1'b0),
        .gated_clk  (unit_clk[unit])
    );
  end

  // --------------------------------------------------------------------------
  // Units
  // --------------------------------------------------------------------------
  cw_rxparse u_rxparse (
      .clk             (unit_clk[UNIT_RXPARSE]),
      .rst_n           (rst_n),
      .cfg             (cfg_bus),
      .busy            (unit_busy[UNIT_RXPARSE]),
      .s_axis_rx_tdata (s_axis_rx_tdata),
      .s_axis_rx_tkeep (s_axis_rx_tkeep),
      .s_axis_rx_tlast (s_axis_rx_tlast),
      .s_axis_rx_tuser (s_axis_rx_tuser),
      .s_axis_rx_tvalid(s_axis_rx_tvalid),
      .s_axis_rx_tready(s_axis_rx_tready),
      .ctab_cmd        (ctab_cmd),
      .ctab_rsp        (ctab_rsp),
      .rx_segment      (rx_segment),
      .fs_read_req     (fs_read_req),
      .fs_read_data    (fs_read_data),
      .fs_release      (fs_release),
      .fw_frame        (fw_frame),
      .drop            (rxparse_drop),
      .conn_cfg        (conn_cfg_rxparse)
  );

  // Connections whose answers are backed up, held back by their receive window
  logic [ConnCount-1:0] answer_backlog;
  logic [ConnCount-1:0] error_backlog;
  logic [ConnCount-1:0] rx_hold;

  assign rx_hold = answer_backlog | error_backlog;

  cw_tcprx u_tcprx (
      .clk         (unit_clk[UNIT_TCPRX]),
      .free_clk    (clk),
      .rst_n       (rst_n),
      .cfg         (cfg_bus),
      .time_base   (time_base),
      .busy        (unit_busy[UNIT_TCPRX]),
      .rx_hold     (rx_hold),
      .rx_segment  (rx_segment),
      .fs_read_req (fs_read_req),
      .fs_read_data(fs_read_data),
      .fs_release  (fs_release),
      .rx_chunk    (rx_chunk),
      .ack_fields  (ack_fields),
      .rx_event    (rx_event),
      .timer_cmd   (tcprx_timer),
      .conn_cmd    (conn_cmd_tcprx),
      .erl_cmd     (erl_tcprx_cmd),
      .event_out   (tcprx_event),
      .drop        (tcprx_drop),
      .tcp_rx      (tcp_rx_own),
      .tcp_tx      (tcp_tx_tcprx),
      .conn_cfg    (conn_cfg_tcprx),
      .dma_rd      (dma_rd_tcprx),
      .dma_wr      (dma_wr_tcprx)
  );

  cw_tcptx u_tcptx (
      .clk             (unit_clk[UNIT_TCPTX]),
      .free_clk        (clk),
      .rst_n           (rst_n),
      .cfg             (cfg_bus),
      .time_base       (time_base),
      .busy            (unit_busy[UNIT_TCPTX]),
      .raw_sent        (raw_sent),
      .retransmit      (retransmit),
      .ack_fields      (ack_fields),
      .rx_event        (rx_event),
      .timer_expiry    (timer_expiry),
      .timer_cmd       (tcptx_timer),
      .tx_prefetch     (tx_prefetch),
      .tx_hint         (tx_hint),
      .slot_writes     (slot_writes),
      .tx_acked        (tx_acked),
      .raw_frame       (raw_frame),
      .conn_cmd        (conn_cmd_tcptx),
      .erl_cmd         (erl_tcptx_cmd),
      .event_out       (tcptx_event),
      .tcp_tx          (tcp_tx_own),
      .tcp_rx          (tcp_rx_tcptx),
      .conn_cfg        (conn_cfg_tcptx),
      .dma_rd          (dma_rd_tcptx),
      .dma_wr          (dma_wr_tcptx),
      .m_axis_tx_tdata (m_axis_tx_tdata),
      .m_axis_tx_tkeep (m_axis_tx_tkeep),
      .m_axis_tx_tlast (m_axis_tx_tlast),
      .m_axis_tx_tuser (m_axis_tx_tuser),
      .m_axis_tx_tvalid(m_axis_tx_tvalid),
      .m_axis_tx_tready(m_axis_tx_tready)
  );

  cw_timer u_timer (
      .clk      (unit_clk[UNIT_TIMER]),
      .free_clk (clk),
      .rst_n    (rst_n),
      .cfg      (cfg_bus),
      .busy     (unit_busy[UNIT_TIMER]),
      .time_base(time_base),
      .tcprx_cmd(tcprx_timer),
      .tcptx_cmd(tcptx_timer),
      .expiry   (timer_expiry)
  );

  cw_ctx u_ctx (
      .clk             (unit_clk[UNIT_CTX]),
      .rst_n           (rst_n),
      .busy            (unit_busy[UNIT_CTX]),
      .ready           (ctx_ready),
      .access_req      (ctx_access_req),
      .access_rsp      (ctx_access_rsp),
      .conn_cfg_rxparse(conn_cfg_rxparse),
      .conn_cfg_tcprx  (conn_cfg_tcprx),
      .conn_cfg_tcptx  (conn_cfg_tcptx),
      .conn_cfg_pdurx  (conn_cfg_pdurx),
      .conn_cfg_pdutx  (conn_cfg_pdutx),
      .tcp_rx_own      (tcp_rx_own),
      .tcp_rx_tcptx    (tcp_rx_tcptx),
      .tcp_tx_own      (tcp_tx_own),
      .tcp_tx_tcprx    (tcp_tx_tcprx),
      .pdu_rx_own      (pdu_rx_own),
      .pdu_tx_own      (pdu_tx_own),
      .pdu_tx_erl      (pdu_tx_erl),
      .sess_cfg_task   (sess_cfg_task),
      .sess_cfg_pdurx  (sess_cfg_pdurx),
      .sess_cfg_pdutx  (sess_cfg_pdutx),
      .sess_cfg_erl    (sess_cfg_erl),
      .sess_setup      (sess_setup),
      .sess_seq_own    (sess_seq_own),
      .sess_seq_pdutx  (sess_seq_pdutx),
      .sess_seq_erl    (sess_seq_erl),
      .task_cmd_own    (task_cmd_own),
      .task_cmd_pdurx  (task_cmd_pdurx),
      .task_cmd_pdutx  (task_cmd_pdutx),
      .task_cmd_erl    (task_cmd_erl),
      .task_tx_own     (task_tx_own),
      .task_tx_task    (task_tx_task),
      .task_tx_erl     (task_tx_erl)
  );

  cw_pdurx u_pdurx (
      .clk      (unit_clk[UNIT_PDURX]),
      .rst_n    (rst_n),
      .cfg      (cfg_bus),
      .busy     (unit_busy[UNIT_PDURX]),
      .error_backlog(error_backlog),
      .rx_chunk (rx_chunk),
      .hdr_req  (hdr_req),
      .hdr_rsp  (hdr_rsp),
      .pdu_end  (pdu_end),
      .rx_error (rx_error),
      .fw_header(fw_header),
      .conn_cmd (conn_cmd_pdurx),
      .erl_cmd  (erl_pdurx_cmd),
      .stopped  (pdurx_stopped),
      .pdu_rx   (pdu_rx_own),
      .conn_cfg (conn_cfg_pdurx),
      .sess_cfg (sess_cfg_pdurx),
      .task_cmd (task_cmd_pdurx),
      .dma_wr   (dma_wr_pdurx)
  );

  cw_task u_task (
      .clk          (unit_clk[UNIT_TASK]),
      .free_clk     (clk),
      .rst_n        (rst_n),
      .cfg          (cfg_bus),
      .time_base    (time_base),
      .busy         (unit_busy[UNIT_TASK]),
      .sq_tail      (backend_sq_tail),
      .cq_head      (backend_cq_head),
      .hdr_req      (hdr_req),
      .hdr_rsp      (hdr_rsp),
      .pdu_end      (pdu_end),
      .tx_work      (task_work),
      .tx_prefetch  (tx_prefetch),
      .tx_done      (tx_done),
      .fw_request   (fw_request),
      .fw_completion(fw_completion),
      .cq_doorbell  (cq_doorbell),
      .recover      (recover),
      .sess_setup   (sess_setup),
      .sess_seq     (sess_seq_own),
      .task_cmd     (task_cmd_own),
      .sess_cfg     (sess_cfg_task),
      .task_tx      (task_tx_task),
      .dma_rd       (dma_rd_task),
      .dma_wr       (dma_wr_task)
  );

  cw_pdutx u_pdutx (
      .clk          (unit_clk[UNIT_PDUTX]),
      .free_clk     (clk),
      .rst_n        (rst_n),
      .cfg          (cfg_bus),
      .busy         (unit_busy[UNIT_PDUTX]),
      .fw_sent      (fw_pdu_sent),
      .answer_backlog(answer_backlog),
      .task_work    (task_work),
      .erl_work     (erl_work),
      .fw_pdu       (fw_pdu),
      .tx_hint      (tx_hint),
      .slot_writes  (slot_writes),
      .tx_acked     (tx_acked),
      .tx_done      (tx_done),
      .conn_cmd     (conn_cmd_pdutx),
      .reject_header(reject_header),
      .pdu_tx       (pdu_tx_own),
      .task_tx      (task_tx_own),
      .task_cmd     (task_cmd_pdutx),
      .sess_cfg     (sess_cfg_pdutx),
      .sess_seq     (sess_seq_pdutx),
      .conn_cfg     (conn_cfg_pdutx),
      .dma_rd       (dma_rd_pdutx),
      .dma_wr       (dma_wr_pdutx)
  );

  // erl watches the AXI error reports too, and never blocks them
  assign dma_error_erl.valid = dma_error.valid;
  assign dma_error_erl.data  = dma_error.data;

  cw_erl u_erl (
      .clk          (unit_clk[UNIT_ERL]),
      .rst_n        (rst_n),
      .cfg          (cfg_bus),
      .busy         (unit_busy[UNIT_ERL]),
      .rx_error     (rx_error),
      .fw_cmd       (fw_erl_cmd),
      .tcprx_event  (tcprx_event),
      .tcptx_event  (tcptx_event),
      .pdurx_stopped(pdurx_stopped),
      .axi_error    (dma_error_erl),
      .tx_work      (erl_work),
      .reject_header(reject_header),
      .recover      (recover),
      .tcptx_cmd    (erl_tcptx_cmd),
      .pdurx_cmd    (erl_pdurx_cmd),
      .tcprx_cmd    (erl_tcprx_cmd),
      .event_out    (erl_event),
      .pdu_tx       (pdu_tx_erl),
      .sess_cfg     (sess_cfg_erl),
      .sess_seq     (sess_seq_erl),
      .task_cmd     (task_cmd_erl),
      .task_tx      (task_tx_erl)
  );

  cw_dma u_dma (
      .clk          (unit_clk[UNIT_DMA]),
      .rst_n        (rst_n),
      .cfg          (cfg_bus),
      .busy         (unit_busy[UNIT_DMA]),
      .idle         (dma_idle),
      .error_out    (dma_error),
      .rd_tcptx     (dma_rd_tcptx),
      .rd_tcprx     (dma_rd_tcprx),
      .rd_task      (dma_rd_task),
      .rd_pdutx     (dma_rd_pdutx),
      .rd_fw        (dma_rd_fw),
      .wr_pdurx     (dma_wr_pdurx),
      .wr_tcprx     (dma_wr_tcprx),
      .wr_tcptx     (dma_wr_tcptx),
      .wr_pdutx     (dma_wr_pdutx),
      .wr_task      (dma_wr_task),
      .wr_fw        (dma_wr_fw),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  cw_fw u_fw (
      .clk           (unit_clk[UNIT_FW]),
      .free_clk      (clk),
      .rst_n         (rst_n),
      .cfg           (cfg_bus),
      .busy          (unit_busy[UNIT_FW]),
      .time_base     (time_base),
      .ctx_ready     (ctx_ready),
      .dma_idle      (dma_idle),
      .clock_on      (unit_clock_on),
      .activity      (activity),
      .sq_tail       (backend_sq_tail),
      .cq_head       (backend_cq_head),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq),
      .ctab_cmd      (ctab_cmd),
      .ctab_rsp      (ctab_rsp),
      .fw_frame      (fw_frame),
      .rxparse_drop  (rxparse_drop),
      .tcprx_drop    (tcprx_drop),
      .conn_event    (erl_event),
      .dma_error     (dma_error),
      .fw_request    (fw_request),
      .fw_header     (fw_header),
      .fw_completion (fw_completion),
      .cq_doorbell   (cq_doorbell),
      .fw_pdu        (fw_pdu),
      .raw_frame     (raw_frame),
      .conn_cmd_tcprx(conn_cmd_tcprx),
      .conn_cmd_tcptx(conn_cmd_tcptx),
      .conn_cmd_pdurx(conn_cmd_pdurx),
      .conn_cmd_pdutx(conn_cmd_pdutx),
      .erl_cmd       (fw_erl_cmd),
      .ctx_access_req(ctx_access_req),
      .ctx_access_rsp(ctx_access_rsp),
      .dma_wr        (dma_wr_fw),
      .dma_rd        (dma_rd_fw)
  );

endmodule
