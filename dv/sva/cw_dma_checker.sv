// DMA checker

module cw_dma_checker
  import cw_pkg::*;
  import cw_dma_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  stop,
    input logic                                  init_done,
    input logic                                  busy,
    input logic                                  idle,
    input logic                                  error_valid,
    input logic                                  error_ready,
    input dma_error_t                            error_data,
    input logic            [ DmaReadClients-1:0] rd_req_valid,
    input logic            [ DmaReadClients-1:0] rd_req_ready,
    input dma_req_t        [ DmaReadClients-1:0] rd_req,
    input logic            [ DmaReadClients-1:0] rd_rsp_valid,
    input logic            [ DmaReadClients-1:0] rd_rsp_ready,
    input dma_read_data_t  [ DmaReadClients-1:0] rd_rsp,
    input logic            [DmaWriteClients-1:0] wr_req_valid,
    input logic            [DmaWriteClients-1:0] wr_req_ready,
    input dma_req_t        [DmaWriteClients-1:0] wr_req,
    input logic            [DmaWriteClients-1:0] wr_data_valid,
    input logic            [DmaWriteClients-1:0] wr_data_ready,
    input dma_write_data_t [DmaWriteClients-1:0] wr_data,
    input logic            [DmaWriteClients-1:0] wr_done_valid,
    input dma_write_done_t [DmaWriteClients-1:0] wr_done,
    input logic            [ DmaReadClients-1:0] output_room,
    input axi_id_t                               awid,
    input addr_t                                 awaddr,
    input logic            [    AxiLenWidth-1:0] awlen,
    input logic            [                2:0] awsize,
    input logic            [                1:0] awburst,
    input logic                                  awvalid,
    input logic                                  awready,
    input axi_data_t                             wdata,
    input axi_strb_t                             wstrb,
    input logic                                  wlast,
    input logic                                  wvalid,
    input logic                                  wready,
    input axi_id_t                               bid,
    input logic                                  bvalid,
    input logic                                  bready,
    input axi_id_t                               arid,
    input addr_t                                 araddr,
    input logic            [    AxiLenWidth-1:0] arlen,
    input logic            [                2:0] arsize,
    input logic            [                1:0] arburst,
    input logic                                  arvalid,
    input logic                                  arready,
    input axi_id_t                               rid,
    input logic                                  rlast,
    input logic                                  rvalid,
    input logic                                  rready
);

  localparam int IdCount = 1 << AxiIdWidth;
  localparam int PageBeats = AxiBoundary / AxiStrbWidth;
  localparam int BeatShift = $clog2(AxiStrbWidth);

  // Beats of a client request, counted from the aligned start
  function automatic int request_beats(dma_req_t request);
    return (int'(request.addr[BeatShift-1:0]) + int'(request.len) + AxiStrbWidth - 1) /
        AxiStrbWidth;
  endfunction

  // --------------------------------------------------------------------------
  // AXI handshakes
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ))
  else $error("cw_dma: AR changed before its transfer");

  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ))
  else $error("cw_dma: AW changed before its transfer");

  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("cw_dma: W changed before its transfer");

  // Check burst shape: 16-byte beats, INCR, at most 16 beats, inside one 4 KiB page
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |->
      arsize == AxiSize16 && arburst == AxiBurstIncr && int'(arlen) < AxiMaxBeats &&
      araddr[BeatShift-1:0] == '0 && int'(araddr[11:BeatShift]) + int'(arlen) < PageBeats)
  else $error("cw_dma: bad AR burst addr %h len %0d", araddr, arlen);

  assert property (@(posedge clk) disable iff (!rst_n) awvalid |->
      awsize == AxiSize16 && awburst == AxiBurstIncr && int'(awlen) < AxiMaxBeats &&
      awaddr[BeatShift-1:0] == '0 && int'(awaddr[11:BeatShift]) + int'(awlen) < PageBeats)
  else $error("cw_dma: bad AW burst addr %h len %0d", awaddr, awlen);

  // Check that R and B are never stalled
  assert property (@(posedge clk) disable iff (!rst_n) rready && bready)
  else $error("cw_dma: R or B channel stalled");

  // Check that nothing is started or accepted during reset or before the init sweep
  assert property (@(posedge clk) !rst_n |=> !arvalid && !awvalid && !wvalid)
  else $error("cw_dma: AXI request out of reset");

  assert property (@(posedge clk) disable iff (!rst_n) (stop || !init_done) |->
      rd_req_ready == '0 && wr_req_ready == '0)
  else $error("cw_dma: client request accepted while stopped or before init");

  // Check client response handshakes
  for (genvar client = 0; client < DmaReadClients; client++) begin : g_read_hold
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_rsp_valid[client] && !rd_rsp_ready[client] |=>
        rd_rsp_valid[client] && $stable(
        rd_rsp[client]
    ))
    else $error("cw_dma: read client %0d response changed before its transfer", client);

    assert property (@(posedge clk) disable iff (!rst_n) output_room[client])
    else $error("cw_dma: read client %0d output queue overflow", client);
  end

  assert property (@(posedge clk) disable iff (!rst_n) error_valid && !error_ready |=>
      error_valid && $stable(
      error_data
  ))
  else $error("cw_dma: error report changed before its transfer");

  // Check idle against the AXI channels
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> stop && !arvalid && !awvalid &&
      !wvalid)
  else $error("cw_dma: idle without stop or with an AXI valid");

  // Check that idle holds and nothing starts on AXI while the stop stays set
  assert property (@(posedge clk) disable iff (!rst_n) idle |=> !stop || (idle && !arvalid &&
      !awvalid))
  else $error("cw_dma: AXI burst started or idle fell while stopped");

  // Check that no control is unknown out of reset
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        busy,
        idle,
        arvalid,
        awvalid,
        wvalid,
        rready,
        bready,
        error_valid,
        rd_req_ready,
        rd_rsp_valid,
        wr_req_ready,
        wr_data_ready,
        wr_done_valid
      }
  ))
  else $error("cw_dma: unknown control");

  // --------------------------------------------------------------------------
  // Outstanding bursts and write beat order
  // --------------------------------------------------------------------------
  int read_open[IdCount];
  int write_open[IdCount];
  int open_total;
  int w_lengths[$];
  int w_beat;
  logic aw_held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < IdCount; id++) begin
        read_open[id]  <= 0;
        write_open[id] <= 0;
      end
      open_total <= 0;
      w_lengths.delete();
      w_beat <= 0;
      aw_held_q <= 1'b0;
    end else begin
      automatic int total = open_total;
      if (arvalid && arready) begin
        read_open[arid] <= read_open[arid] + 1;
        total++;
      end
      // W may run ahead of the AW handshake but never ahead of AW valid
      if (awvalid && !aw_held_q) begin
        w_lengths.push_back(int'(awlen));
      end
      aw_held_q <= awvalid && !awready;
      if (awvalid && awready) begin
        write_open[awid] <= write_open[awid] + 1;
        total++;
      end
      if (rvalid && rready) begin
        if (read_open[rid] == 0) begin
          $error("cw_dma: R beat for ID %0d with no burst outstanding", rid);
        end
        if (rlast) begin
          read_open[rid] <= read_open[rid] - 1 + ((arvalid && arready && arid == rid) ? 1 : 0);
          total--;
        end
      end
      if (bvalid && bready) begin
        if (write_open[bid] == 0) begin
          $error("cw_dma: B response for ID %0d with no burst outstanding", bid);
        end
        write_open[bid] <= write_open[bid] - 1 + ((awvalid && awready && awid == bid) ? 1 : 0);
        total--;
      end
      if (total > AxiMaxOutstanding) begin
        $error("cw_dma: %0d bursts outstanding", total);
      end
      open_total <= total;

      if (wvalid && wready) begin
        if (w_lengths.size() == 0) begin
          $error("cw_dma: W beat ahead of its AW valid");
        end else begin
          if (wlast != (w_beat == w_lengths[0])) begin
            $error("cw_dma: wlast %0d on beat %0d of a %0d-beat burst", wlast, w_beat,
                   w_lengths[0] + 1);
          end
          if (wlast) begin
            void'(w_lengths.pop_front());
            w_beat <= 0;
          end else begin
            w_beat <= w_beat + 1;
          end
        end
      end

      if (idle && open_total != 0) begin
        $error("cw_dma: idle with %0d bursts outstanding", open_total);
      end
      if (idle && w_lengths.size() != 0) begin
        $error("cw_dma: idle with W beats owed for %0d bursts", w_lengths.size());
      end
    end
  end

  // --------------------------------------------------------------------------
  // Client request framing
  // --------------------------------------------------------------------------
  for (genvar client = 0; client < DmaReadClients; client++) begin : g_read_frame
    int beats[$];
    dma_tag_t tags[$];
    int beat;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        beats.delete();
        tags.delete();
        beat <= 0;
      end else begin
        if (rd_req_valid[client] && rd_req_ready[client]) begin
          if (rd_req[client].len == '0) begin
            $error("cw_dma: read client %0d request of length 0", client);
          end
          beats.push_back(request_beats(rd_req[client]));
          tags.push_back(rd_req[client].tag);
        end
        if (rd_rsp_valid[client] && rd_rsp_ready[client]) begin
          if (beats.size() == 0) begin
            $error("cw_dma: read client %0d beat with no request", client);
          end else begin
            if (rd_rsp[client].tag != tags[0] ||
                rd_rsp[client].last != (beat == beats[0] - 1)) begin
              $error("cw_dma: read client %0d beat %0d of %0d: tag %0d last %0d, want tag %0d",
                     client, beat, beats[0], rd_rsp[client].tag, rd_rsp[client].last, tags[0]);
            end
            if (beat == beats[0] - 1) begin
              void'(beats.pop_front());
              void'(tags.pop_front());
              beat <= 0;
            end else begin
              beat <= beat + 1;
            end
          end
        end
      end
    end
  end

  // A client's beats may enter its data buffer ahead of their request, so beats wait here until
  // the request they belong to is known and are then framed in order
  for (genvar client = 0; client < DmaWriteClients; client++) begin : g_write_frame
    dma_req_t        requests[$];
    dma_tag_t        tags    [$];
    dma_write_data_t beats   [$];
    int              beat;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        requests.delete();
        tags.delete();
        beats.delete();
        beat = 0;
      end else begin
        if (wr_req_valid[client] && wr_req_ready[client]) begin
          if (wr_req[client].len == '0) begin
            $error("cw_dma: write client %0d request of length 0", client);
          end
          requests.push_back(wr_req[client]);
          tags.push_back(wr_req[client].tag);
        end
        if (wr_data_valid[client] && wr_data_ready[client]) begin
          beats.push_back(wr_data[client]);
        end

        // Check each beat against its request: last on the final beat, strobes only inside
        while (requests.size() != 0 && beats.size() != 0) begin
          automatic dma_req_t        request = requests[0];
          automatic dma_write_data_t data = beats.pop_front();
          automatic int              total = request_beats(request);
          automatic longint          first = longint'(request.addr);
          automatic longint          start;
          start = longint'({request.addr[AxiAddrWidth-1:BeatShift], BeatShift'(0)}) +
              longint'(beat) * AxiStrbWidth;
          for (int lane = 0; lane < AxiStrbWidth; lane++) begin
            automatic longint byte_addr = start + longint'(lane);
            automatic logic   in_range;
            in_range = byte_addr >= first && byte_addr < first + longint'(request.len);
            if (data.strb[lane] != in_range) begin
              $error("cw_dma: write client %0d beat %0d strobe %0d is %0d", client, beat, lane,
                     data.strb[lane]);
            end
          end
          if (data.last != (beat == total - 1)) begin
            $error("cw_dma: write client %0d last %0d on beat %0d of %0d", client, data.last, beat,
                   total);
          end
          if (beat == total - 1) begin
            void'(requests.pop_front());
            beat = 0;
          end else begin
            beat++;
          end
        end

        // Check that beats ahead of their request fit the client's data buffer
        if (beats.size() > WriteBufferDepth) begin
          $error("cw_dma: write client %0d holds %0d beats ahead of their request", client,
                 beats.size());
        end

        // Check that completions come in request order
        if (wr_done_valid[client]) begin
          if (tags.size() == 0) begin
            $error("cw_dma: write client %0d done with no request", client);
          end else begin
            if (wr_done[client].tag != tags[0]) begin
              $error("cw_dma: write client %0d done tag %0d, want %0d", client,
                     wr_done[client].tag, tags[0]);
            end
            void'(tags.pop_front());
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Task writes: a doorbell waits for every earlier B, and beats come back to back
  // --------------------------------------------------------------------------
  localparam int unsigned TaskClient = int'(DMA_WR_TASK);

  dram_region_e task_regions        [$];
  int           task_open;
  logic         task_aw;
  logic         task_doorbell_offer;

  assign task_aw = awvalid && int'(awid[AxiIdWidth-1:WriteSlotWidth]) == TaskClient;
  assign task_doorbell_offer = task_aw && task_regions.size() != 0 &&
      task_regions[0] == REGION_BACKEND_DB;

  // Every task request fits one burst (a 64-byte entry or a 4-byte doorbell)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      task_regions.delete();
      task_open <= 0;
    end else begin
      automatic int open = task_open;
      if (wr_req_valid[TaskClient] && wr_req_ready[TaskClient]) begin
        task_regions.push_back(wr_req[TaskClient].region);
      end
      if (task_aw && awready) begin
        void'(task_regions.pop_front());
        open++;
      end
      if (bvalid && bready && int'(bid[AxiIdWidth-1:WriteSlotWidth]) == TaskClient) begin
        open--;
      end
      task_open <= open;
    end
  end

  a_doorbell_after_b :
  assert property (@(posedge clk) disable iff (!rst_n) task_doorbell_offer |-> task_open == 0)
  else $error("cw_dma: doorbell AW with %0d earlier task writes still without B", task_open);

  a_task_beats_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_data_valid[TaskClient] && wr_data_ready[TaskClient] && !wr_data[TaskClient].last)
      |=> wr_data_valid[TaskClient])
  else $error("cw_dma: task write beats not back to back");

endmodule

bind cw_dma cw_dma_checker u_cw_dma_checker (
    .clk(clk),
    .rst_n(rst_n),
    .stop(cfg.cfg.stop),
    .init_done(cfg.init_done),
    .busy(busy),
    .idle(idle.data),
    .error_valid(error_out.valid),
    .error_ready(error_out.ready),
    .error_data(error_out.data),
    .rd_req_valid(rd_req_valid),
    .rd_req_ready(rd_req_ready),
    .rd_req(rd_req),
    .rd_rsp_valid(rd_rsp_valid),
    .rd_rsp_ready(rd_rsp_ready),
    .rd_rsp(rd_rsp),
    .wr_req_valid(wr_req_valid),
    .wr_req_ready(wr_req_ready),
    .wr_req(wr_req),
    .wr_data_valid(wr_data_valid),
    .wr_data_ready(wr_data_ready),
    .wr_data(wr_data),
    .wr_done_valid(wr_done_valid),
    .wr_done(wr_done),
    .output_room({
      !g_read[4].u_client.pending_q || g_read[4].u_client.output_push_ready,
      !g_read[3].u_client.pending_q || g_read[3].u_client.output_push_ready,
      !g_read[2].u_client.pending_q || g_read[2].u_client.output_push_ready,
      !g_read[1].u_client.pending_q || g_read[1].u_client.output_push_ready,
      !g_read[0].u_client.pending_q || g_read[0].u_client.output_push_ready
    }),
    .awid(m_axi_awid),
    .awaddr(m_axi_awaddr),
    .awlen(m_axi_awlen),
    .awsize(m_axi_awsize),
    .awburst(m_axi_awburst),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wdata(m_axi_wdata),
    .wstrb(m_axi_wstrb),
    .wlast(m_axi_wlast),
    .wvalid(m_axi_wvalid),
    .wready(m_axi_wready),
    .bid(m_axi_bid),
    .bvalid(m_axi_bvalid),
    .bready(m_axi_bready),
    .arid(m_axi_arid),
    .araddr(m_axi_araddr),
    .arlen(m_axi_arlen),
    .arsize(m_axi_arsize),
    .arburst(m_axi_arburst),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .rid(m_axi_rid),
    .rlast(m_axi_rlast),
    .rvalid(m_axi_rvalid),
    .rready(m_axi_rready)
);
