// DMA read return proof harness

module cw_dma_read_client_formal
  import cw_pkg::*;
  import cw_dma_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         rsp_ready,
    input logic                         burst_valid,
    input dma_req_t                     burst,
    input logic                         ar_take,
    input logic                         r_valid,
    input logic     [ReadSlotWidth-1:0] r_slot,
    input logic     [              1:0] r_resp,
    input logic                         report_take
);

  localparam int QueueDepth = 8;
  localparam int IdentityBits = 1 + ReadSlotWidth + BurstLenWidth;
  localparam int QueueWidth = $clog2(QueueDepth);

  typedef struct packed {
    logic [ReadSlotWidth-1:0] slot;
    logic                     generation;
    burst_len_t               len;
    logic                     last;
    dma_tag_t                 tag;
  } expected_t;

  logic                               rsp_valid;
  dma_read_data_t                     rsp;
  logic                               ar_valid;
  logic                               ar_retry;
  dma_burst_t                         ar_burst;
  logic           [ReadSlotWidth-1:0] ar_slot;
  axi_data_t                          r_data;
  logic                               r_last;
  logic                               r_finished;
  logic                               report_valid;
  dma_error_t                         report;
  logic                               req_ready;
  logic                               busy;

  cw_dma_read_client u_client (
      .clk         (clk),
      .rst_n       (rst_n),
      .accept      (1'b1),
      .req_valid   (burst_valid),
      .req_ready   (req_ready),
      .req         (burst),
      .rsp_valid   (rsp_valid),
      .rsp_ready   (rsp_ready),
      .rsp         (rsp),
      .ar_valid    (ar_valid),
      .ar_retry    (ar_retry),
      .ar_burst    (ar_burst),
      .ar_slot     (ar_slot),
      .ar_take     (ar_take),
      .r_valid     (r_valid),
      .r_slot      (r_slot),
      .r_data      (r_data),
      .r_resp      (r_resp),
      .r_last      (r_last),
      .r_finished  (r_finished),
      .report_valid(report_valid),
      .report      (report),
      .report_take (report_take),
      .busy        (busy)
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

  // Model each AXI ID of the client
  logic       [ReadSlots-1:0] open_q;
  logic       [ReadSlots-1:0] retry_wait_q;
  logic       [ReadSlots-1:0] generation_q;
  burst_len_t [ReadSlots-1:0] len_q;
  burst_len_t [ReadSlots-1:0] received_q;
  logic       [ReadSlots-1:0] retried_q;
  logic       [ReadSlots-1:0] failed_q;
  logic       [ReadSlots-1:0] held_q;
  logic                       allocate;
  logic                       reissue;
  logic                       beat_failed;
  logic                       will_retry;

  assign allocate = ar_valid && ar_take && !ar_retry;
  assign reissue = ar_valid && ar_take && ar_retry;
  assign beat_failed = r_resp != AXI_RESP_OKAY;
  assign will_retry = r_valid && r_last && held_q[r_slot] && !retried_q[r_slot] &&
      (failed_q[r_slot] || beat_failed);

  // Send exactly len + 1 beats on an open ID, each carrying its identity
  assign r_last = received_q[r_slot] == len_q[r_slot];
  assign r_data = axi_data_t'({generation_q[r_slot], r_slot, received_q[r_slot]});

  always_comb begin
    if (rst_n && !first_q) begin
      assume (!ar_take || ar_valid);
      assume (!r_valid || open_q[r_slot]);
      assume (!report_take || report_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q       <= '0;
      retry_wait_q <= '0;
      generation_q <= '0;
    end else begin
      if (allocate) begin
        open_q[ar_slot] <= 1'b1;
        generation_q[ar_slot] <= !generation_q[ar_slot];
        len_q[ar_slot] <= ar_burst.len;
        received_q[ar_slot] <= '0;
        retried_q[ar_slot] <= 1'b0;
        failed_q[ar_slot] <= 1'b0;
        held_q[ar_slot] <= ar_burst.region == REGION_BACKEND_CQ;
      end
      if (reissue) begin
        open_q[ar_slot] <= 1'b1;
        retry_wait_q[ar_slot] <= 1'b0;
      end
      if (r_valid) begin
        received_q[r_slot] <= received_q[r_slot] + 1'b1;
        failed_q[r_slot]   <= failed_q[r_slot] || beat_failed;
        if (r_last) begin
          open_q[r_slot] <= 1'b0;
          received_q[r_slot] <= '0;
        end
        if (will_retry) begin
          retry_wait_q[r_slot] <= 1'b1;
          retried_q[r_slot] <= 1'b1;
          failed_q[r_slot] <= 1'b0;
        end
      end
    end
  end

  // Queue every allocated burst in the order it was handed out
  expected_t  [QueueDepth-1:0] queue_q;
  logic       [QueueWidth-1:0] queue_head_q;
  logic       [QueueWidth-1:0] queue_tail_q;
  logic       [  QueueWidth:0] queue_count_q;
  burst_len_t                  out_beat_q;
  expected_t                   expected;
  logic                        popped;
  logic                        burst_done;

  assign expected = queue_q[queue_head_q];
  assign popped = rsp_valid && rsp_ready;
  assign burst_done = popped && out_beat_q == expected.len;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
      out_beat_q    <= '0;
    end else begin
      if (allocate) begin
        queue_q[queue_tail_q] <= '{
            slot: ar_slot,
            generation: !generation_q[ar_slot],
            len: ar_burst.len,
            last: ar_burst.last,
            tag: ar_burst.tag
        };
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      if (popped) begin
        out_beat_q <= burst_done ? '0 : out_beat_q + 1'b1;
      end
      if (burst_done) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
      queue_count_q <= queue_count_q + (QueueWidth + 1)'(allocate) - (QueueWidth + 1)'(burst_done);
    end
  end

  // Hand out only an ID that is closed and waits for no retry, and reissue only one that waits
  always_comb begin
    if (rst_n && !first_q) begin
      assert (!allocate || (!open_q[ar_slot] && !retry_wait_q[ar_slot]));
      assert (!reissue || retry_wait_q[ar_slot]);
      assert (!(r_valid && r_last) || r_finished == !will_retry);
    end
  end

  // Return every beat once, in order, from the allocation it belongs to
  always_comb begin
    if (rst_n && !first_q) begin
      assert (queue_count_q < (QueueWidth + 1)'(QueueDepth));
      assert (!rsp_valid || queue_count_q != '0);
      assert (!rsp_valid || rsp.data[IdentityBits-1:0] == {expected.generation, expected.slot, out_beat_q});
      assert (!rsp_valid || rsp.tag == expected.tag);
      assert (!rsp_valid || rsp.last == (expected.last && out_beat_q == expected.len));
      assert (queue_count_q == '0 || busy);
    end
  end

  // Show a burst returned in full, one retried, and a slot reused
  always_comb begin
    if (rst_n && !first_q) begin
      cover (burst_done && expected.len == '1);
      cover (burst_done && retried_q[expected.slot]);
      cover (allocate && generation_q[ar_slot]);
    end
  end

endmodule
