// DMA read client checker

module cw_dma_read_client_checker
  import cw_pkg::*;
  import cw_dma_pkg::*;
#(
    parameter  int unsigned Slots     = ReadSlots,
    localparam int unsigned SlotWidth = $clog2(Slots)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           rsp_valid,
    input logic                           rsp_ready,
    input dma_read_data_t                 rsp,
    input logic                           ar_valid,
    input logic                           ar_retry,
    input dma_burst_t                     ar_burst,
    input logic           [SlotWidth-1:0] ar_slot,
    input logic                           ar_take,
    input logic                           r_valid,
    input logic           [SlotWidth-1:0] r_slot,
    input axi_data_t                      r_data,
    input logic           [          1:0] r_resp,
    input logic                           r_last,
    input logic                           r_finished,
    input logic                           busy
);

  localparam int BeatCount = 1 << BurstLenWidth;
  // Round the queue up to a power of two, so its pointers wrap with it
  localparam int QueueDepth = 1 << $clog2(2 * (Slots + ReadOutputDepth));
  localparam int QueueWidth = $clog2(QueueDepth);

  typedef struct packed {
    burst_len_t len;
    logic       last;
    dma_tag_t   tag;
  } expected_t;

  logic                                        running_q;
  logic                                        allocate;
  logic                                        reissue;
  logic                                        retry_next;
  logic                                        popped;
  logic                                        burst_done;

  logic       [     Slots-1:0]                 open_q;
  logic       [     Slots-1:0]                 retry_wait_q;
  logic       [     Slots-1:0]                 retried_q;
  logic       [     Slots-1:0]                 failed_q;
  logic       [     Slots-1:0]                 held_q;
  burst_len_t [     Slots-1:0]                 received_q;
  logic       [     Slots-1:0][QueueWidth-1:0] entry_q;

  expected_t  [QueueDepth-1:0]                 queue_q;
  axi_data_t                                   data_q        [QueueDepth][BeatCount];
  logic       [QueueWidth-1:0]                 queue_head_q;
  logic       [QueueWidth-1:0]                 queue_tail_q;
  logic       [  QueueWidth:0]                 queue_count_q;
  burst_len_t                                  out_beat_q;
  expected_t                                   expected;

  assign allocate = ar_valid && ar_take && !ar_retry;
  assign reissue = ar_valid && ar_take && ar_retry;
  assign retry_next = r_valid && r_last && held_q[r_slot] && !retried_q[r_slot] &&
      (failed_q[r_slot] || r_resp != AXI_RESP_OKAY);
  assign expected = queue_q[queue_head_q];
  assign popped = rsp_valid && rsp_ready;
  assign burst_done = popped && out_beat_q == expected.len;

  // Track each AXI ID and the data that its burst brought
  always_ff @(posedge clk) begin
    running_q <= rst_n;
    if (!rst_n) begin
      open_q <= '0;
      retry_wait_q <= '0;
      queue_head_q <= '0;
      queue_tail_q <= '0;
      queue_count_q <= '0;
      out_beat_q <= '0;
    end else begin
      if (allocate) begin
        open_q[ar_slot] <= 1'b1;
        received_q[ar_slot] <= '0;
        retried_q[ar_slot] <= 1'b0;
        failed_q[ar_slot] <= 1'b0;
        held_q[ar_slot] <= ar_burst.region == REGION_BACKEND_CQ;
        entry_q[ar_slot] <= queue_tail_q;
        queue_q[queue_tail_q] <= '{len: ar_burst.len, last: ar_burst.last, tag: ar_burst.tag};
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      if (reissue) begin
        open_q[ar_slot] <= 1'b1;
        retry_wait_q[ar_slot] <= 1'b0;
      end
      if (r_valid) begin
        data_q[entry_q[r_slot]][received_q[r_slot]] <= r_data;
        received_q[r_slot] <= r_last ? '0 : received_q[r_slot] + 1'b1;
        failed_q[r_slot] <= failed_q[r_slot] || r_resp != AXI_RESP_OKAY;
        if (r_last) begin
          open_q[r_slot] <= 1'b0;
        end
        if (retry_next) begin
          retry_wait_q[r_slot] <= 1'b1;
          retried_q[r_slot] <= 1'b1;
          failed_q[r_slot] <= 1'b0;
        end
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

  // Check that an ID is handed out only while closed, and reissued only when it waits for a retry
  assert property (@(posedge clk) disable iff (!rst_n) running_q && allocate |->
      !open_q[ar_slot] && !retry_wait_q[ar_slot])
  else $error("cw_dma_read_client: slot %0d handed out while in use", ar_slot);

  assert property (@(posedge clk) disable iff (!rst_n) running_q && reissue |-> retry_wait_q[ar_slot])
  else $error("cw_dma_read_client: slot %0d retried without a failed attempt", ar_slot);

  assert property (@(posedge clk) disable iff (!rst_n) running_q && r_valid |-> open_q[r_slot])
  else $error("cw_dma_read_client: beat for closed slot %0d", r_slot);

  assert property (@(posedge clk) disable iff (!rst_n) running_q && r_valid && r_last |->
      r_finished == !retry_next)
  else $error("cw_dma_read_client: slot %0d closed with the wrong retry decision", r_slot);

  // Check that every beat leaves once, in allocation order, with its own data
  assert property (@(posedge clk) disable iff (!rst_n) running_q |->
      queue_count_q < (QueueWidth + 1)'(QueueDepth))
  else $error("cw_dma_read_client: more bursts open than the checker holds");

  assert property (@(posedge clk) disable iff (!rst_n) running_q && rsp_valid |-> queue_count_q != '0)
  else $error("cw_dma_read_client: beat returned with no burst open");

  assert property (@(posedge clk) disable iff (!rst_n) running_q && rsp_valid && queue_count_q != '0 |->
      rsp.tag == expected.tag && rsp.last == (expected.last && out_beat_q == expected.len))
  else
    $error(
        "cw_dma_read_client: beat %0d returned with tag %0d, expected tag %0d",
        out_beat_q,
        rsp.tag,
        expected.tag
    );

  assert property (@(posedge clk) disable iff (!rst_n) running_q && rsp_valid && queue_count_q != '0 |->
      rsp.data == data_q[queue_head_q][out_beat_q])
  else
    $error(
        "cw_dma_read_client: beat %0d of tag %0d returned with the wrong data", out_beat_q, rsp.tag
    );

  assert property (@(posedge clk) disable iff (!rst_n) running_q && queue_count_q != '0 |-> busy)
  else $error("cw_dma_read_client: idle with a burst open");

endmodule

bind cw_dma_read_client cw_dma_read_client_checker #(
    .Slots(Slots)
) u_cw_dma_read_client_checker (.*);
