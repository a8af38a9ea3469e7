// DMA engine, AXI4 master

module cw_dma
  import cw_pkg::*;
  import cw_dma_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
           cw_cfg_if.sink                     cfg,
    output logic                              busy,
           cw_level_if.tx                     idle,
           cw_msg_if.tx                       error_out,
           cw_dma_rd_if.dma                   rd_tcptx,
           cw_dma_rd_if.dma                   rd_tcprx,
           cw_dma_rd_if.dma                   rd_task,
           cw_dma_rd_if.dma                   rd_pdutx,
           cw_dma_rd_if.dma                   rd_fw,
           cw_dma_wr_if.dma                   wr_pdurx,
           cw_dma_wr_if.dma                   wr_tcprx,
           cw_dma_wr_if.dma                   wr_tcptx,
           cw_dma_wr_if.dma                   wr_pdutx,
           cw_dma_wr_if.dma                   wr_task,
           cw_dma_wr_if.dma                   wr_fw,
    output axi_id_t                           m_axi_awid,
    output addr_t                             m_axi_awaddr,
    output logic            [AxiLenWidth-1:0] m_axi_awlen,
    output logic            [            2:0] m_axi_awsize,
    output logic            [            1:0] m_axi_awburst,
    output logic                              m_axi_awvalid,
    input  logic                              m_axi_awready,
    output axi_data_t                         m_axi_wdata,
    output axi_strb_t                         m_axi_wstrb,
    output logic                              m_axi_wlast,
    output logic                              m_axi_wvalid,
    input  logic                              m_axi_wready,
    input  axi_id_t                           m_axi_bid,
    input  logic            [            1:0] m_axi_bresp,
    input  logic                              m_axi_bvalid,
    output logic                              m_axi_bready,
    output axi_id_t                           m_axi_arid,
    output addr_t                             m_axi_araddr,
    output logic            [AxiLenWidth-1:0] m_axi_arlen,
    output logic            [            2:0] m_axi_arsize,
    output logic            [            1:0] m_axi_arburst,
    output logic                              m_axi_arvalid,
    input  logic                              m_axi_arready,
    input  axi_id_t                           m_axi_rid,
    input  axi_data_t                         m_axi_rdata,
    input  logic            [            1:0] m_axi_rresp,
    input  logic                              m_axi_rlast,
    input  logic                              m_axi_rvalid,
    output logic                              m_axi_rready
);

  localparam int unsigned ReportSources = DmaReadClients + DmaWriteClients;
  localparam int unsigned OutstandingWidth = $clog2(AxiMaxOutstanding + 1);
  localparam int unsigned OrderDepth = AxiMaxOutstanding;
  localparam int unsigned WriteClientIndexWidth = $clog2(DmaWriteClients);
  localparam int unsigned ReadClientIndexWidth = $clog2(DmaReadClients);

  typedef struct packed {
    logic [WriteClientIndexWidth-1:0] client;
    burst_len_t                       len;
  } order_t;

  logic                                                            accept;

  // Client ports gathered into arrays
  logic            [       DmaReadClients-1:0]                     rd_req_valid;
  logic            [       DmaReadClients-1:0]                     rd_req_ready;
  dma_req_t        [       DmaReadClients-1:0]                     rd_req;
  logic            [       DmaReadClients-1:0]                     rd_rsp_valid;
  logic            [       DmaReadClients-1:0]                     rd_rsp_ready;
  dma_read_data_t  [       DmaReadClients-1:0]                     rd_rsp;
  logic            [      DmaWriteClients-1:0]                     wr_req_valid;
  logic            [      DmaWriteClients-1:0]                     wr_req_ready;
  dma_req_t        [      DmaWriteClients-1:0]                     wr_req;
  logic            [      DmaWriteClients-1:0]                     wr_data_valid;
  logic            [      DmaWriteClients-1:0]                     wr_data_ready;
  dma_write_data_t [      DmaWriteClients-1:0]                     wr_data;
  logic            [      DmaWriteClients-1:0]                     wr_done_valid;
  dma_write_done_t [      DmaWriteClients-1:0]                     wr_done;

  // Read side
  logic            [       DmaReadClients-1:0]                     ar_candidate;
  logic            [       DmaReadClients-1:0]                     ar_retry;
  dma_burst_t      [       DmaReadClients-1:0]                     ar_burst;
  axi_id_t         [       DmaReadClients-1:0]                     ar_id;
  logic            [       DmaReadClients-1:0]                     ar_request;
  logic            [       DmaReadClients-1:0]                     ar_grant;
  logic            [ ReadClientIndexWidth-1:0]                     ar_grant_index;
  logic                                                            ar_grant_valid;
  logic                                                            ar_load;
  logic                                                            ar_new;
  logic            [       DmaReadClients-1:0]                     r_valid;
  logic            [       DmaReadClients-1:0]                     r_finished;
  logic                                                            ar_valid_q;

  // Write side
  logic            [      DmaWriteClients-1:0]                     aw_candidate;
  dma_burst_t      [      DmaWriteClients-1:0]                     aw_burst;
  logic            [      DmaWriteClients-1:0][WriteSlotWidth-1:0] aw_slot;
  logic            [      DmaWriteClients-1:0]                     aw_request;
  logic            [      DmaWriteClients-1:0]                     aw_grant;
  logic            [WriteClientIndexWidth-1:0]                     aw_grant_index;
  logic                                                            aw_grant_valid;
  logic                                                            aw_room;
  logic                                                            aw_load;
  logic                                                            aw_valid_q;
  logic            [      DmaWriteClients-1:0]                     w_held;
  write_beat_t     [      DmaWriteClients-1:0]                     w_beat;
  logic            [      DmaWriteClients-1:0]                     w_take;
  logic            [      DmaWriteClients-1:0]                     b_valid;
  logic                                                            order_ready;
  logic                                                            order_valid;
  order_t                                                          order_push;
  order_t                                                          order_head;
  order_t                                                          w_order;
  logic                                                            w_bypass;
  logic            [ $clog2(OrderDepth+1)-1:0]                     order_count;
  logic                                                            w_load;
  logic                                                            w_end;
  logic            [        BurstLenWidth-1:0]                     w_beat_q;
  logic                                                            w_valid_q;

  // Error reports
  logic            [        ReportSources-1:0]                     report_valid;
  dma_error_t      [        ReportSources-1:0]                     report;
  logic            [        ReportSources-1:0]                     report_take;
  logic            [        ReportSources-1:0]                     report_grant;
  logic            [$clog2(ReportSources)-1:0]                     report_grant_index;
  logic                                                            report_grant_valid;
  logic                                                            report_load;
  logic                                                            error_valid_q;

  logic            [     OutstandingWidth-1:0]                     outstanding_q;
  logic            [     OutstandingWidth-1:0]                     in_flight_q;
  logic            [       DmaReadClients-1:0]                     read_busy;
  logic            [      DmaWriteClients-1:0]                     write_busy;

  // Take requests only after the init sweep and while not stopping
  assign accept = cfg.init_done && !cfg.cfg.stop;

  // Gather the client ports
  assign rd_req_valid[ReadClientIndexWidth'(DMA_RD_TCPTX)] = rd_tcptx.req_valid;
  assign rd_req[ReadClientIndexWidth'(DMA_RD_TCPTX)] = rd_tcptx.req;
  assign rd_rsp_ready[ReadClientIndexWidth'(DMA_RD_TCPTX)] = rd_tcptx.rsp_ready;
  assign rd_tcptx.req_ready = rd_req_ready[ReadClientIndexWidth'(DMA_RD_TCPTX)];
  assign rd_tcptx.rsp_valid = rd_rsp_valid[ReadClientIndexWidth'(DMA_RD_TCPTX)];
  assign rd_tcptx.rsp = rd_rsp[ReadClientIndexWidth'(DMA_RD_TCPTX)];

  assign rd_req_valid[ReadClientIndexWidth'(DMA_RD_TCPRX)] = rd_tcprx.req_valid;
  assign rd_req[ReadClientIndexWidth'(DMA_RD_TCPRX)] = rd_tcprx.req;
  assign rd_rsp_ready[ReadClientIndexWidth'(DMA_RD_TCPRX)] = rd_tcprx.rsp_ready;
  assign rd_tcprx.req_ready = rd_req_ready[ReadClientIndexWidth'(DMA_RD_TCPRX)];
  assign rd_tcprx.rsp_valid = rd_rsp_valid[ReadClientIndexWidth'(DMA_RD_TCPRX)];
  assign rd_tcprx.rsp = rd_rsp[ReadClientIndexWidth'(DMA_RD_TCPRX)];

  assign rd_req_valid[ReadClientIndexWidth'(DMA_RD_TASK)] = rd_task.req_valid;
  assign rd_req[ReadClientIndexWidth'(DMA_RD_TASK)] = rd_task.req;
  assign rd_rsp_ready[ReadClientIndexWidth'(DMA_RD_TASK)] = rd_task.rsp_ready;
  assign rd_task.req_ready = rd_req_ready[ReadClientIndexWidth'(DMA_RD_TASK)];
  assign rd_task.rsp_valid = rd_rsp_valid[ReadClientIndexWidth'(DMA_RD_TASK)];
  assign rd_task.rsp = rd_rsp[ReadClientIndexWidth'(DMA_RD_TASK)];

  assign rd_req_valid[ReadClientIndexWidth'(DMA_RD_PDUTX)] = rd_pdutx.req_valid;
  assign rd_req[ReadClientIndexWidth'(DMA_RD_PDUTX)] = rd_pdutx.req;
  assign rd_rsp_ready[ReadClientIndexWidth'(DMA_RD_PDUTX)] = rd_pdutx.rsp_ready;
  assign rd_pdutx.req_ready = rd_req_ready[ReadClientIndexWidth'(DMA_RD_PDUTX)];
  assign rd_pdutx.rsp_valid = rd_rsp_valid[ReadClientIndexWidth'(DMA_RD_PDUTX)];
  assign rd_pdutx.rsp = rd_rsp[ReadClientIndexWidth'(DMA_RD_PDUTX)];

  assign rd_req_valid[ReadClientIndexWidth'(DMA_RD_FW)] = rd_fw.req_valid;
  assign rd_req[ReadClientIndexWidth'(DMA_RD_FW)] = rd_fw.req;
  assign rd_rsp_ready[ReadClientIndexWidth'(DMA_RD_FW)] = rd_fw.rsp_ready;
  assign rd_fw.req_ready = rd_req_ready[ReadClientIndexWidth'(DMA_RD_FW)];
  assign rd_fw.rsp_valid = rd_rsp_valid[ReadClientIndexWidth'(DMA_RD_FW)];
  assign rd_fw.rsp = rd_rsp[ReadClientIndexWidth'(DMA_RD_FW)];

  assign wr_req_valid[WriteClientIndexWidth'(DMA_WR_PDURX)] = wr_pdurx.req_valid;
  assign wr_req[WriteClientIndexWidth'(DMA_WR_PDURX)] = wr_pdurx.req;
  assign wr_data_valid[WriteClientIndexWidth'(DMA_WR_PDURX)] = wr_pdurx.data_valid;
  assign wr_data[WriteClientIndexWidth'(DMA_WR_PDURX)] = wr_pdurx.data;
  assign wr_pdurx.req_ready = wr_req_ready[WriteClientIndexWidth'(DMA_WR_PDURX)];
  assign wr_pdurx.data_ready = wr_data_ready[WriteClientIndexWidth'(DMA_WR_PDURX)];
  assign wr_pdurx.done_valid = wr_done_valid[WriteClientIndexWidth'(DMA_WR_PDURX)];
  assign wr_pdurx.done = wr_done[WriteClientIndexWidth'(DMA_WR_PDURX)];

  assign wr_req_valid[WriteClientIndexWidth'(DMA_WR_TCPRX)] = wr_tcprx.req_valid;
  assign wr_req[WriteClientIndexWidth'(DMA_WR_TCPRX)] = wr_tcprx.req;
  assign wr_data_valid[WriteClientIndexWidth'(DMA_WR_TCPRX)] = wr_tcprx.data_valid;
  assign wr_data[WriteClientIndexWidth'(DMA_WR_TCPRX)] = wr_tcprx.data;
  assign wr_tcprx.req_ready = wr_req_ready[WriteClientIndexWidth'(DMA_WR_TCPRX)];
  assign wr_tcprx.data_ready = wr_data_ready[WriteClientIndexWidth'(DMA_WR_TCPRX)];
  assign wr_tcprx.done_valid = wr_done_valid[WriteClientIndexWidth'(DMA_WR_TCPRX)];
  assign wr_tcprx.done = wr_done[WriteClientIndexWidth'(DMA_WR_TCPRX)];

  assign wr_req_valid[WriteClientIndexWidth'(DMA_WR_TCPTX)] = wr_tcptx.req_valid;
  assign wr_req[WriteClientIndexWidth'(DMA_WR_TCPTX)] = wr_tcptx.req;
  assign wr_data_valid[WriteClientIndexWidth'(DMA_WR_TCPTX)] = wr_tcptx.data_valid;
  assign wr_data[WriteClientIndexWidth'(DMA_WR_TCPTX)] = wr_tcptx.data;
  assign wr_tcptx.req_ready = wr_req_ready[WriteClientIndexWidth'(DMA_WR_TCPTX)];
  assign wr_tcptx.data_ready = wr_data_ready[WriteClientIndexWidth'(DMA_WR_TCPTX)];
  assign wr_tcptx.done_valid = wr_done_valid[WriteClientIndexWidth'(DMA_WR_TCPTX)];
  assign wr_tcptx.done = wr_done[WriteClientIndexWidth'(DMA_WR_TCPTX)];

  assign wr_req_valid[WriteClientIndexWidth'(DMA_WR_PDUTX)] = wr_pdutx.req_valid;
  assign wr_req[WriteClientIndexWidth'(DMA_WR_PDUTX)] = wr_pdutx.req;
  assign wr_data_valid[WriteClientIndexWidth'(DMA_WR_PDUTX)] = wr_pdutx.data_valid;
  assign wr_data[WriteClientIndexWidth'(DMA_WR_PDUTX)] = wr_pdutx.data;
  assign wr_pdutx.req_ready = wr_req_ready[WriteClientIndexWidth'(DMA_WR_PDUTX)];
  assign wr_pdutx.data_ready = wr_data_ready[WriteClientIndexWidth'(DMA_WR_PDUTX)];
  assign wr_pdutx.done_valid = wr_done_valid[WriteClientIndexWidth'(DMA_WR_PDUTX)];
  assign wr_pdutx.done = wr_done[WriteClientIndexWidth'(DMA_WR_PDUTX)];

  assign wr_req_valid[WriteClientIndexWidth'(DMA_WR_TASK)] = wr_task.req_valid;
  assign wr_req[WriteClientIndexWidth'(DMA_WR_TASK)] = wr_task.req;
  assign wr_data_valid[WriteClientIndexWidth'(DMA_WR_TASK)] = wr_task.data_valid;
  assign wr_data[WriteClientIndexWidth'(DMA_WR_TASK)] = wr_task.data;
  assign wr_task.req_ready = wr_req_ready[WriteClientIndexWidth'(DMA_WR_TASK)];
  assign wr_task.data_ready = wr_data_ready[WriteClientIndexWidth'(DMA_WR_TASK)];
  assign wr_task.done_valid = wr_done_valid[WriteClientIndexWidth'(DMA_WR_TASK)];
  assign wr_task.done = wr_done[WriteClientIndexWidth'(DMA_WR_TASK)];

  assign wr_req_valid[WriteClientIndexWidth'(DMA_WR_FW)] = wr_fw.req_valid;
  assign wr_req[WriteClientIndexWidth'(DMA_WR_FW)] = wr_fw.req;
  assign wr_data_valid[WriteClientIndexWidth'(DMA_WR_FW)] = wr_fw.data_valid;
  assign wr_data[WriteClientIndexWidth'(DMA_WR_FW)] = wr_fw.data;
  assign wr_fw.req_ready = wr_req_ready[WriteClientIndexWidth'(DMA_WR_FW)];
  assign wr_fw.data_ready = wr_data_ready[WriteClientIndexWidth'(DMA_WR_FW)];
  assign wr_fw.done_valid = wr_done_valid[WriteClientIndexWidth'(DMA_WR_FW)];
  assign wr_fw.done = wr_done[WriteClientIndexWidth'(DMA_WR_FW)];

  // Read clients, each owning an aligned block of IDs
  for (genvar client = 0; client < DmaReadClients; client++) begin : g_read
    localparam int unsigned Slots = read_slots(client);
    localparam int unsigned SlotWidth = $clog2(Slots);
    localparam int unsigned IdBase = read_id_base(client);

    logic [SlotWidth-1:0] slot;

    assign r_valid[client] = m_axi_rvalid &&
        m_axi_rid[AxiIdWidth-1:SlotWidth] == (AxiIdWidth - SlotWidth)'(IdBase >> SlotWidth);
    assign ar_id[client] = axi_id_t'(IdBase) | axi_id_t'(slot);

    cw_dma_read_client #(
        .Slots(Slots)
    ) u_client (
        .clk         (clk),
        .rst_n       (rst_n),
        .accept      (accept),
        .req_valid   (rd_req_valid[client]),
        .req_ready   (rd_req_ready[client]),
        .req         (rd_req[client]),
        .rsp_valid   (rd_rsp_valid[client]),
        .rsp_ready   (rd_rsp_ready[client]),
        .rsp         (rd_rsp[client]),
        .ar_valid    (ar_candidate[client]),
        .ar_retry    (ar_retry[client]),
        .ar_burst    (ar_burst[client]),
        .ar_slot     (slot),
        .ar_take     (ar_load && ar_grant[client]),
        .r_valid     (r_valid[client]),
        .r_slot      (m_axi_rid[SlotWidth-1:0]),
        .r_data      (m_axi_rdata),
        .r_resp      (m_axi_rresp),
        .r_last      (m_axi_rlast),
        .r_finished  (r_finished[client]),
        .report_valid(report_valid[client]),
        .report      (report[client]),
        .report_take (report_take[client]),
        .busy        (read_busy[client])
    );
  end

  // Write clients, IDs {client, slot}
  for (genvar client = 0; client < DmaWriteClients; client++) begin : g_write
    assign b_valid[client] = m_axi_bvalid &&
        m_axi_bid[AxiIdWidth-1:WriteSlotWidth] == WriteClientWidth'(unsigned'(client));
    assign w_take[client] = w_load && w_order.client == WriteClientIndexWidth'(unsigned'(client));

    // Only task sends every beat of a request on consecutive cycles
    cw_dma_write_client #(
        .EarlyIssue(client == int'(DMA_WR_TASK))
    ) u_client (
        .clk         (clk),
        .rst_n       (rst_n),
        .accept      (accept),
        .req_valid   (wr_req_valid[client]),
        .req_ready   (wr_req_ready[client]),
        .req         (wr_req[client]),
        .data_valid  (wr_data_valid[client]),
        .data_ready  (wr_data_ready[client]),
        .data        (wr_data[client]),
        .done_valid  (wr_done_valid[client]),
        .done        (wr_done[client]),
        .aw_valid    (aw_candidate[client]),
        .aw_burst    (aw_burst[client]),
        .aw_slot     (aw_slot[client]),
        .aw_take     (aw_load && aw_grant[client]),
        .w_valid     (w_held[client]),
        .w_beat      (w_beat[client]),
        .w_take      (w_take[client]),
        .b_valid     (b_valid[client]),
        .b_slot      (m_axi_bid[WriteSlotWidth-1:0]),
        .b_resp      (m_axi_bresp),
        .report_valid(report_valid[DmaReadClients+client]),
        .report      (report[DmaReadClients+client]),
        .report_take (report_take[DmaReadClients+client]),
        .busy        (write_busy[client])
    );
  end

  // Limit new bursts to the outstanding budget, which a retry already holds
  for (genvar client = 0; client < DmaReadClients; client++) begin : g_ar_request
    assign ar_request[client] = ar_candidate[client] &&
        (ar_retry[client] || outstanding_q < OutstandingWidth'(AxiMaxOutstanding));
  end

  // Leave room for a read issued in the same cycle
  assign aw_room = outstanding_q < OutstandingWidth'(AxiMaxOutstanding - 1);
  assign aw_request = aw_candidate & {DmaWriteClients{aw_room}};

  // AR channel
  cw_arbiter #(
      .Count(DmaReadClients)
  ) u_ar_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ar_request),
      .advance    (ar_load),
      .grant      (ar_grant),
      .grant_index(ar_grant_index),
      .grant_valid(ar_grant_valid)
  );

  // Load no AR while stopped, so idle holds once reached. Retries and later bursts of a split
  // request wait here too.
  assign ar_load = ar_grant_valid && !cfg.cfg.stop && (!ar_valid_q || m_axi_arready);
  assign ar_new  = ar_load && !ar_retry[ar_grant_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
    end else if (m_axi_arready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      m_axi_arid   <= ar_id[ar_grant_index];
      m_axi_araddr <= ar_burst[ar_grant_index].addr;
      m_axi_arlen  <= AxiLenWidth'(ar_burst[ar_grant_index].len);
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_arsize  = AxiSize16;
  assign m_axi_arburst = AxiBurstIncr;
  assign m_axi_rready  = 1'b1;

  // AW channel
  cw_arbiter #(
      .Count(DmaWriteClients)
  ) u_aw_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (aw_request),
      .advance    (aw_load),
      .grant      (aw_grant),
      .grant_index(aw_grant_index),
      .grant_valid(aw_grant_valid)
  );

  assign aw_load = aw_grant_valid && !cfg.cfg.stop && (!aw_valid_q || m_axi_awready) &&
      order_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
    end else if (m_axi_awready) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      m_axi_awid   <= {WriteClientWidth'(aw_grant_index), aw_slot[aw_grant_index]};
      m_axi_awaddr <= aw_burst[aw_grant_index].addr;
      m_axi_awlen  <= AxiLenWidth'(aw_burst[aw_grant_index].len);
    end
  end

  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awsize = AxiSize16;
  assign m_axi_awburst = AxiBurstIncr;

  // W channel follows the AW order
  assign order_push.client = aw_grant_index;
  assign order_push.len = aw_burst[aw_grant_index].len;

  cw_fifo #(
      .Width($bits(order_t)),
      .Depth(OrderDepth)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_load && !(w_bypass && w_load && w_end)),
      .push_ready(order_ready),
      .push_data (order_push),
      .pop_valid (order_valid),
      .pop_ready (order_valid && w_load && w_end),
      .pop_data  (order_head),
      .count     (order_count)
  );

  // Start the beats of a burst in the cycle its AW is loaded when no earlier burst waits for W.
  // A one-beat burst that starts so is never queued.
  assign w_bypass = !order_valid && aw_load;
  assign w_order = order_valid ? order_head : order_push;
  assign w_end = w_beat_q == w_order.len;
  assign w_load = (order_valid || aw_load) && w_held[w_order.client] &&
      (!w_valid_q || m_axi_wready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_beat_q  <= '0;
    end else begin
      if (w_load) begin
        w_valid_q <= 1'b1;
        w_beat_q  <= w_end ? '0 : w_beat_q + 1'b1;
      end else if (m_axi_wready) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      m_axi_wdata <= w_beat[w_order.client].data;
      m_axi_wstrb <= w_beat[w_order.client].strb;
      m_axi_wlast <= w_end;
    end
  end

  assign m_axi_wvalid = w_valid_q;
  assign m_axi_bready = 1'b1;

  // Count bursts from issue to their last response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingWidth'(ar_new) + OutstandingWidth'(aw_load) -
          OutstandingWidth'(r_finished != '0) - OutstandingWidth'(m_axi_bvalid);
    end
  end

  // Count bursts on AXI, retries included, from their AR or AW to their last R beat or B
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + OutstandingWidth'(ar_load) + OutstandingWidth'(aw_load) -
          OutstandingWidth'(m_axi_rvalid && m_axi_rlast) - OutstandingWidth'(m_axi_bvalid);
    end
  end

  // Error reports to firmware
  cw_arbiter #(
      .Count(ReportSources)
  ) u_report_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (report_valid),
      .advance    (report_load),
      .grant      (report_grant),
      .grant_index(report_grant_index),
      .grant_valid(report_grant_valid)
  );

  assign report_load = report_grant_valid && (!error_valid_q || error_out.ready);
  assign report_take = report_load ? report_grant : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_valid_q <= 1'b0;
    end else if (report_load) begin
      error_valid_q <= 1'b1;
    end else if (error_out.ready) begin
      error_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (report_load) begin
      error_out.data <= report[report_grant_index];
    end
  end

  assign error_out.valid = error_valid_q;

  // Busy while anything is queued, held or outstanding
  assign busy = read_busy != '0 || write_busy != '0 || ar_valid_q || aw_valid_q || w_valid_q ||
      order_count != '0 || error_valid_q || outstanding_q != '0;

  // Idle once stopped with nothing on AXI. Work held for clients, write beats of bursts not yet
  // issued and queued error reports do not count, because the stop keeps them from AXI.
  assign idle.data = cfg.cfg.stop && !ar_valid_q && !aw_valid_q && !w_valid_q &&
      order_count == '0 && in_flight_q == '0;

endmodule
