// DMA read client

module cw_dma_read_client
  import cw_pkg::*;
  import cw_dma_pkg::*;
#(
    parameter  int unsigned Slots     = ReadSlots,
    localparam int unsigned SlotWidth = $clog2(Slots)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           accept,
    input  logic                           req_valid,
    output logic                           req_ready,
    input  dma_req_t                       req,
    output logic                           rsp_valid,
    input  logic                           rsp_ready,
    output dma_read_data_t                 rsp,
    output logic                           ar_valid,
    output logic                           ar_retry,
    output dma_burst_t                     ar_burst,
    output logic           [SlotWidth-1:0] ar_slot,
    input  logic                           ar_take,
    input  logic                           r_valid,
    input  logic           [SlotWidth-1:0] r_slot,
    input  axi_data_t                      r_data,
    input  logic           [          1:0] r_resp,
    input  logic                           r_last,
    output logic                           r_finished,
    output logic                           report_valid,
    output dma_error_t                     report,
    input  logic                           report_take,
    output logic                           busy
);

  localparam int unsigned OutputCountWidth = $clog2(ReadOutputDepth + 1);
  localparam int unsigned BufferDepth = Slots * (1 << BurstLenWidth);

  logic                                                   split_valid;
  dma_burst_t                                             split_burst;
  logic                                                   split_take;
  logic                                                   split_busy;

  // Slot state, one slot per ID of this client
  logic           [           Slots-1:0]                  slot_busy_q;
  dma_burst_t     [           Slots-1:0]                  slot_burst_q;
  logic           [           Slots-1:0][BurstLenWidth:0] slot_received_q;
  logic           [           Slots-1:0]                  slot_final_q;
  logic           [           Slots-1:0]                  slot_error_q;
  logic           [           Slots-1:0]                  slot_retried_q;
  logic           [           Slots-1:0]                  slot_retry_q;
  logic           [           Slots-1:0]                  slot_delivered_q;
  logic           [           Slots-1:0]                  slot_report_q;
  logic           [       SlotWidth-1:0]                  allocate_q;

  logic                                                   retry_any;
  logic           [       SlotWidth-1:0]                  retry_slot;
  logic                                                   report_any;
  logic           [       SlotWidth-1:0]                  report_slot;

  logic                                                   beat_error;
  logic                                                   burst_error;
  logic                                                   retry_now;
  logic           [   BurstLenWidth-1:0]                  beat_index;

  logic           [       SlotWidth-1:0]                  head_q;
  logic           [   BurstLenWidth-1:0]                  out_beat_q;
  burst_len_t                                             head_len;
  logic                                                   head_last;
  dma_tag_t                                               head_tag;
  logic                                                   head_hold;
  logic                                                   head_ready;
  logic                                                   head_end;
  logic                                                   out_read;
  logic                                                   pending_q;
  logic                                                   pending_last_q;
  logic                                                   pending_failed_q;
  logic                                                   head_whole;
  dma_tag_t                                               pending_tag_q;
  read_beat_t                                             buffer_beat;
  logic           [OutputCountWidth-1:0]                  output_count;
  logic                                                   output_push_ready;
  dma_read_data_t                                         output_push;

  cw_dma_splitter u_splitter (
      .clk        (clk),
      .rst_n      (rst_n),
      .accept     (accept),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .req        (req),
      .burst_valid(split_valid),
      .burst      (split_burst),
      .burst_take (split_take),
      .busy       (split_busy)
  );

  // Find the lowest slot waiting for a retry and the lowest report
  always_comb begin
    retry_any   = 1'b0;
    retry_slot  = '0;
    report_any  = 1'b0;
    report_slot = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (slot_retry_q[slot] && !retry_any) begin
        retry_any  = 1'b1;
        retry_slot = SlotWidth'(slot);
      end
      if (slot_report_q[slot] && !report_any) begin
        report_any  = 1'b1;
        report_slot = SlotWidth'(slot);
      end
    end
  end

  // Offer a retry first, else the next burst if its slot is free
  assign ar_retry = retry_any;
  assign ar_valid = retry_any || (split_valid && !slot_busy_q[allocate_q]);
  assign ar_burst = retry_any ? slot_burst_q[retry_slot] : split_burst;
  assign ar_slot = retry_any ? retry_slot : allocate_q;
  assign split_take = ar_take && !retry_any;

  // Sort the R beat into its slot
  assign beat_error = r_resp != AXI_RESP_OKAY;
  assign burst_error = slot_error_q[r_slot] || beat_error;
  assign beat_index = BurstLenWidth'(slot_received_q[r_slot]);
  assign retry_now = burst_error && slot_burst_q[r_slot].region == REGION_BACKEND_CQ &&
      !slot_retried_q[r_slot];
  assign r_finished = r_valid && r_last && !retry_now;

  // Report the failing burst once its last attempt has finished
  assign report_valid = report_any;
  assign report.region = slot_burst_q[report_slot].region;
  assign report.conn = slot_burst_q[report_slot].conn;
  assign report.write = 1'b0;
  assign report.addr = slot_burst_q[report_slot].addr;

  // Return beats in slot order, holding a completion-ring burst until it can no longer be retried.
  // A reassembly burst is held too and fails as a whole, so tcprx never passes on a byte of it.
  assign head_len = slot_burst_q[head_q].len;
  assign head_last = slot_burst_q[head_q].last;
  assign head_tag = slot_burst_q[head_q].tag;
  assign head_whole = slot_burst_q[head_q].region == REGION_REASSEMBLY;
  assign head_hold = slot_burst_q[head_q].region == REGION_BACKEND_CQ || head_whole;
  assign head_ready = head_hold ? slot_final_q[head_q] :
      slot_received_q[head_q] > (BurstLenWidth + 1)'(out_beat_q);
  assign head_end = out_beat_q == head_len;
  assign out_read = slot_busy_q[head_q] && !slot_delivered_q[head_q] && head_ready &&
      output_push_ready && !(pending_q && output_count == OutputCountWidth'(ReadOutputDepth - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy_q <= '0;
      slot_retry_q <= '0;
      slot_delivered_q <= '0;
      slot_report_q <= '0;
      allocate_q <= '0;
      head_q <= '0;
      out_beat_q <= '0;
      pending_q <= 1'b0;
    end else begin
      // Allocate a slot or start a retry
      if (ar_take && retry_any) begin
        slot_retry_q[retry_slot] <= 1'b0;
      end
      if (split_take) begin
        slot_busy_q[allocate_q] <= 1'b1;
        allocate_q <= allocate_q + 1'b1;
      end

      // Close a burst on its last beat
      if (r_valid && r_last) begin
        if (retry_now) begin
          slot_retry_q[r_slot] <= 1'b1;
        end else begin
          slot_report_q[r_slot] <= burst_error;
        end
      end

      // Advance through the head burst
      pending_q <= out_read;
      if (out_read) begin
        if (head_end) begin
          out_beat_q <= '0;
          slot_delivered_q[head_q] <= 1'b1;
          head_q <= head_q + 1'b1;
        end else begin
          out_beat_q <= out_beat_q + 1'b1;
        end
      end

      if (report_take) begin
        slot_report_q[report_slot] <= 1'b0;
      end

      // Free a slot once its beats and its report have left
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (slot_delivered_q[slot] && !slot_report_q[slot]) begin
          slot_busy_q[slot] <= 1'b0;
          slot_delivered_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (split_take) begin
      slot_burst_q[allocate_q] <= split_burst;
      slot_received_q[allocate_q] <= '0;
      slot_final_q[allocate_q] <= 1'b0;
      slot_error_q[allocate_q] <= 1'b0;
      slot_retried_q[allocate_q] <= 1'b0;
    end
    if (r_valid) begin
      if (r_last && retry_now) begin
        slot_received_q[r_slot] <= '0;
        slot_error_q[r_slot] <= 1'b0;
        slot_retried_q[r_slot] <= 1'b1;
      end else begin
        slot_received_q[r_slot] <= slot_received_q[r_slot] + 1'b1;
        slot_error_q[r_slot] <= burst_error;
        slot_final_q[r_slot] <= r_last;
      end
    end
    if (out_read) begin
      pending_last_q   <= head_end && head_last;
      pending_tag_q    <= head_tag;
      pending_failed_q <= head_whole && slot_error_q[head_q];
    end
  end

  // Hold the beats of every slot
  cw_sram_1r1w #(
      .Depth(BufferDepth),
      .Width($bits(read_beat_t))
  ) u_buffer (
      .clk          (clk),
      .write_enable (r_valid),
      .write_address({r_slot, beat_index}),
      .write_data   ({r_data, beat_error}),
      .read_enable  (out_read),
      .read_address ({head_q, out_beat_q}),
      .read_data    (buffer_beat)
  );

  // Queue the beats for the client, with room reserved before each buffer read
  assign output_push.data  = buffer_beat.data;
  assign output_push.error = buffer_beat.error || pending_failed_q;
  assign output_push.last  = pending_last_q;
  assign output_push.tag   = pending_tag_q;

  cw_fifo #(
      .Width($bits(dma_read_data_t)),
      .Depth(ReadOutputDepth)
  ) u_output (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pending_q),
      .push_ready(output_push_ready),
      .push_data (output_push),
      .pop_valid (rsp_valid),
      .pop_ready (rsp_ready),
      .pop_data  (rsp),
      .count     (output_count)
  );

  assign busy = split_busy || slot_busy_q != '0 || pending_q || output_count != '0;

endmodule
