// DMA write client

module cw_dma_write_client
  import cw_pkg::*;
  import cw_dma_pkg::*;
#(
    parameter bit EarlyIssue = 1'b0
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 accept,
    input  logic                                 req_valid,
    output logic                                 req_ready,
    input  dma_req_t                             req,
    input  logic                                 data_valid,
    output logic                                 data_ready,
    // The beat count comes from the request, so the last flag is left to the checker
    // verilator lint_off UNUSEDSIGNAL
    input  dma_write_data_t                      data,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                 done_valid,
    output dma_write_done_t                      done,
    output logic                                 aw_valid,
    output dma_burst_t                           aw_burst,
    output logic            [WriteSlotWidth-1:0] aw_slot,
    input  logic                                 aw_take,
    output logic                                 w_valid,
    output write_beat_t                          w_beat,
    input  logic                                 w_take,
    input  logic                                 b_valid,
    input  logic            [WriteSlotWidth-1:0] b_slot,
    input  logic            [               1:0] b_resp,
    output logic                                 report_valid,
    output dma_error_t                           report,
    input  logic                                 report_take,
    output logic                                 busy
);

  localparam int unsigned HeldWidth = $clog2(WriteBufferDepth + 1);

  logic                             split_valid;
  dma_burst_t                       split_burst;
  logic                             split_busy;

  logic                             data_push;
  write_beat_t                      data_beat;
  logic        [     HeldWidth-1:0] buffer_count;
  logic        [     HeldWidth-1:0] held_q;
  logic                             burst_held;
  logic                             burst_ready;

  logic                             fenced;
  logic                             fence_open;
  logic                             fence_failed_q;
  logic                             fence_failed;
  logic        [    WriteSlots-1:0] b_mask;
  logic                             cancel;
  logic                             claim;
  logic                             discard;
  logic        [   BurstLenWidth:0] discard_left_q;

  logic        [    WriteSlots-1:0] slot_busy_q;
  dma_burst_t  [    WriteSlots-1:0] slot_burst_q;
  logic        [    WriteSlots-1:0] slot_responded_q;
  logic        [    WriteSlots-1:0] slot_error_q;
  logic        [    WriteSlots-1:0] slot_retired_q;
  logic        [    WriteSlots-1:0] slot_report_q;
  logic        [WriteSlotWidth-1:0] allocate_q;
  logic        [WriteSlotWidth-1:0] head_q;
  logic                             request_error_q;
  logic                             retire;

  logic                             report_any;
  logic        [WriteSlotWidth-1:0] report_slot;

  cw_dma_splitter u_splitter (
      .clk        (clk),
      .rst_n      (rst_n),
      .accept     (accept),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .req        (req),
      .burst_valid(split_valid),
      .burst      (split_burst),
      .burst_take (claim),
      .busy       (split_busy)
  );

  // Hold write beats
  assign data_push = data_valid && data_ready;
  assign data_beat.data = data.data;
  assign data_beat.strb = data.strb;

  cw_fifo #(
      .Width($bits(write_beat_t)),
      .Depth(WriteBufferDepth)
  ) u_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(data_valid),
      .push_ready(data_ready),
      .push_data (data_beat),
      .pop_valid (w_valid),
      .pop_ready (w_take || discard),
      .pop_data  (w_beat),
      .count     (buffer_count)
  );

  // Count the held beats that no issued burst has claimed yet
  assign claim = aw_take || cancel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HeldWidth'(data_push) - (claim ? HeldWidth'(split_burst.len) + 1'b1 : '0);
    end
  end

  // A client that sends the beats of a request on consecutive cycles may start its burst on the
  // first beat, because the W channel then never waits longer than the beats take to arrive
  assign burst_held = held_q > HeldWidth'(split_burst.len);
  if (EarlyIssue) begin : g_early
    assign burst_ready = held_q != '0;
  end else begin : g_held
    assign burst_ready = burst_held;
  end

  // Hold a doorbell write until every earlier burst of the client has its B response, so the
  // entries it announces are in DRAM. After a failed write no doorbell is sent again before reset,
  // because the backend would run the stale entry. The response of this cycle counts already, so
  // the doorbell's AW can follow its entry's B by one cycle.
  assign fenced = split_burst.region == REGION_BACKEND_DB;
  assign b_mask = b_valid ? WriteSlots'(1) << b_slot : '0;
  assign fence_open = (slot_busy_q & ~slot_responded_q & ~b_mask) == '0;
  assign fence_failed = fence_failed_q || (b_valid && b_resp != AXI_RESP_OKAY);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_failed_q <= 1'b0;
    end else if (b_valid && b_resp != AXI_RESP_OKAY) begin
      fence_failed_q <= 1'b1;
    end
  end

  // Offer the next burst once its data is held and its slot is free
  assign aw_valid = split_valid && burst_ready && !slot_busy_q[allocate_q] &&
      discard_left_q == '0 && (!fenced || (fence_open && !fence_failed));
  assign aw_burst = split_burst;
  assign aw_slot = allocate_q;

  // Drop a doorbell after a failure: its slot completes with an error and its beats are discarded
  assign cancel = split_valid && fenced && burst_held && !slot_busy_q[allocate_q] && fence_open &&
      fence_failed && discard_left_q == '0;
  assign discard = discard_left_q != '0 && w_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_left_q <= '0;
    end else if (cancel) begin
      discard_left_q <= (BurstLenWidth + 1)'(split_burst.len) + 1'b1;
    end else if (discard) begin
      discard_left_q <= discard_left_q - 1'b1;
    end
  end

  // Report the first failing burst
  always_comb begin
    report_any  = 1'b0;
    report_slot = '0;
    for (int unsigned slot = 0; slot < WriteSlots; slot++) begin
      if (slot_report_q[slot] && !report_any) begin
        report_any  = 1'b1;
        report_slot = WriteSlotWidth'(slot);
      end
    end
  end

  assign report_valid = report_any;
  assign report.region = slot_burst_q[report_slot].region;
  assign report.conn = slot_burst_q[report_slot].conn;
  assign report.write = 1'b1;
  assign report.addr = slot_burst_q[report_slot].addr;

  // Retire bursts in issue order as their responses arrive
  assign retire = slot_busy_q[head_q] && slot_responded_q[head_q] && !slot_retired_q[head_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy_q <= '0;
      slot_responded_q <= '0;
      slot_retired_q <= '0;
      slot_report_q <= '0;
      allocate_q <= '0;
      head_q <= '0;
      request_error_q <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      if (claim) begin
        slot_busy_q[allocate_q] <= 1'b1;
        allocate_q <= allocate_q + 1'b1;
      end

      if (cancel) begin
        slot_responded_q[allocate_q] <= 1'b1;
      end

      if (b_valid) begin
        slot_responded_q[b_slot] <= 1'b1;
        slot_report_q[b_slot] <= b_resp != AXI_RESP_OKAY;
      end

      // Complete the request after its last burst
      done_valid <= retire && slot_burst_q[head_q].last;
      if (retire) begin
        slot_retired_q[head_q] <= 1'b1;
        head_q <= head_q + 1'b1;
        request_error_q <= !slot_burst_q[head_q].last && (request_error_q || slot_error_q[head_q]);
      end

      if (report_take) begin
        slot_report_q[report_slot] <= 1'b0;
      end

      for (int unsigned slot = 0; slot < WriteSlots; slot++) begin
        if (slot_retired_q[slot] && !slot_report_q[slot]) begin
          slot_busy_q[slot] <= 1'b0;
          slot_responded_q[slot] <= 1'b0;
          slot_retired_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (claim) begin
      slot_burst_q[allocate_q] <= split_burst;
    end
    if (cancel) begin
      slot_error_q[allocate_q] <= 1'b1;
    end
    if (b_valid) begin
      slot_error_q[b_slot] <= b_resp != AXI_RESP_OKAY;
    end
    if (retire) begin
      done.tag   <= slot_burst_q[head_q].tag;
      done.error <= request_error_q || slot_error_q[head_q];
    end
  end

  assign busy = split_busy || slot_busy_q != '0 || buffer_count != '0 || done_valid ||
      discard_left_q != '0;

endmodule
