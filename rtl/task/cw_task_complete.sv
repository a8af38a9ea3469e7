// Backend completion fetch

module cw_task_complete
  import cw_pkg::*;
  import cw_task_pkg::*;
(
    input  logic                      clk,
    input  logic                      free_clk,
    input  logic                      rst_n,
    // Each stage reads only its own configuration fields
    // verilator lint_off UNUSEDSIGNAL
    input  cw_cfg_t                   cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      doorbell_valid,
    output logic                      doorbell_ready,
    input  logic               [15:0] doorbell_tail,
           cw_dma_rd_if.client        dma_rd,
    output logic                      done_valid,
    input  logic                      done_pop,
    output backend_done_t             done,
    output logic               [15:0] sq_head,
    output logic               [15:0] cq_head,
    output logic                      failed,
    output logic                      busy
);

  localparam int unsigned OutDepth = 4;
  localparam logic [15:0] MaxBatch = 16'd64;

  logic         [15:0] mask;
  logic         [15:0] tail_q;
  logic         [15:0] head_q;
  logic         [15:0] sq_head_q;
  logic                reading_q;
  logic                request_q;
  dma_req_t            request_data_q;
  logic                batch_error_q;
  logic                retried_q;
  logic                failed_q;
  logic         [15:0] pending;
  logic         [15:0] to_end;
  logic         [15:0] batch;
  backend_cqe_t        entry;

  // Register the ring mask, because busy is formed from it and leaves the unit in the same cycle.
  // The free-running clock keeps it current while the unit's clock is stopped, so the doorbell
  // that wakes the unit is masked with the ring size of the present configuration.
  always_ff @(posedge free_clk) begin
    mask <= (16'h1 << cfg.backend_cq_shift) - 16'h1;
  end

  assign doorbell_ready = 1'b1;

  // Read up to the new tail, the ring end or the batch limit, whichever is first
  assign pending = (tail_q - head_q) & mask;
  assign to_end = (mask - head_q) + 16'h1;
  always_comb begin
    batch = pending;
    if (to_end < batch) begin
      batch = to_end;
    end
    if (MaxBatch < batch) begin
      batch = MaxBatch;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_q <= '0;
      head_q <= '0;
      sq_head_q <= '0;
      reading_q <= 1'b0;
      request_q <= 1'b0;
      batch_error_q <= 1'b0;
      retried_q <= 1'b0;
      failed_q <= 1'b0;
    end else begin
      if (doorbell_valid) begin
        tail_q <= doorbell_tail & mask;
      end

      // Start a batch read
      if (!reading_q && !failed_q && !cfg.stop && pending != '0) begin
        reading_q <= 1'b1;
        request_q <= 1'b1;
        batch_error_q <= 1'b0;
      end else if (request_q && dma_rd.req_ready) begin
        request_q <= 1'b0;
      end

      // Take each entry; the head moves only over entries read without error
      if (dma_rd.rsp_valid && dma_rd.rsp_ready) begin
        if (dma_rd.rsp.error) begin
          batch_error_q <= 1'b1;
        end else if (!batch_error_q) begin
          head_q <= (head_q + 16'h1) & mask;
          if (entry.tag.epoch == cfg.epoch) begin
            sq_head_q <= entry.sq_head;
          end
        end
        if (dma_rd.rsp.last) begin
          reading_q <= 1'b0;
          if (dma_rd.rsp.error || batch_error_q) begin
            retried_q <= 1'b1;
            failed_q  <= retried_q;
          end else begin
            retried_q <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!reading_q && !failed_q && !cfg.stop && pending != '0) begin
      request_data_q.addr <= cfg.backend_cq_base + (addr_t'(head_q) << 4);
      request_data_q.len <= dma_len_t'(batch << 4);
      request_data_q.tag <= '0;
      request_data_q.region <= REGION_BACKEND_CQ;
      request_data_q.conn <= '0;
    end
  end

  assign dma_rd.req_valid = request_q;
  assign dma_rd.req = request_data_q;

  // Drop entries from before the last reset by their epoch
  backend_done_t                          decoded;
  logic                                   out_ready;
  logic          [$clog2(OutDepth+1)-1:0] out_count;
  logic                                   keep;

  assign entry = backend_cqe_t'(dma_rd.rsp.data);
  assign decoded = '{
          task_index: entry.tag.task_index,
          generation: entry.tag.generation,
          status: entry.status,
          sense_len: entry.sense_len,
          residual: entry.residual
      };
  assign keep = dma_rd.rsp_valid && !dma_rd.rsp.error && !batch_error_q &&
      entry.tag.epoch == cfg.epoch;
  assign dma_rd.rsp_ready = out_ready;

  cw_fifo #(
      .Width($bits(backend_done_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(keep && out_ready),
      .push_ready(out_ready),
      .push_data (decoded),
      .pop_valid (done_valid),
      .pop_ready (done_pop),
      .pop_data  (done),
      .count     (out_count)
  );

  assign sq_head = sq_head_q;
  assign cq_head = head_q;
  assign failed = failed_q;
  assign busy = reading_q || done_valid || (pending != '0 && !failed_q);

  logic unused;
  assign unused = ^{out_count, entry.reserved, dma_rd.rsp.tag};

endmodule
