// Unmatched frames to firmware

module cw_rxparse_fwout
  import cw_pkg::*;
  import cw_rxparse_pkg::*;
#(
    parameter int unsigned WaitCycles = 512
) (
    input logic clk,
    input logic rst_n,

    // Frames to send, in verdict order
    input  logic    job_valid,
    output logic    job_ready,
    input  fw_job_t job,

    // Store port
    output logic        word_request,
    output word_addr_t  word_address,
    input  logic        word_grant,
    input  logic        word_valid,
    input  store_word_t word_data,

    cw_msg_if.tx fw_frame,

    // Ring full report and release
    output logic      drop_valid,
    input  logic      drop_grant,
    output logic      release_valid,
    output frame_id_t release_id,

    output logic busy
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned WaitWidth = $clog2(WaitCycles);

  typedef enum logic [2:0] {
    FW_IDLE    = 3'd0,
    FW_START   = 3'd1,
    FW_WAIT    = 3'd2,
    FW_SEND    = 3'd3,
    FW_DISCARD = 3'd4
  } fw_state_e;

  fw_state_e                       state_q;
  fw_job_t                         current_q;
  logic      [      WaitWidth-1:0] wait_q;
  logic                            drop_pending_q;

  logic                            queue_pop_valid;
  fw_job_t                         queue_head;
  logic      [QueueCountWidth-1:0] queue_count;
  logic                            queue_pop;

  logic                            reader_request_valid;
  logic                            reader_request_ready;
  logic                            reader_out_valid;
  logic                            reader_out_ready;
  mac_data_t                       reader_out_data;
  mac_keep_t                       reader_out_keep;
  logic                            reader_out_last;
  logic                            reader_busy;
  logic                            frame_end;

  cw_fifo #(
      .Width($bits(fw_job_t)),
      .Depth(QueueDepth)
  ) u_job_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(job_valid),
      .push_ready(job_ready),
      .push_data (job),
      .pop_valid (queue_pop_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_head),
      .count     (queue_count)
  );

  assign queue_pop = state_q == FW_IDLE && queue_pop_valid && !drop_pending_q;

  // Frames start on a store word, so two words ahead keep the beats flowing
  cw_rxparse_reader #(
      .WordAligned(1'b1),
      .BufferDepth(2)
  ) u_reader (
      .clk          (clk),
      .rst_n        (rst_n),
      .request_valid(reader_request_valid),
      .request_ready(reader_request_ready),
      .request_addr (fs_addr_t'({current_q.start_word, 5'b00000})),
      .request_len  (current_q.frame_len),
      .word_request (word_request),
      .word_address (word_address),
      .word_grant   (word_grant),
      .word_valid   (word_valid),
      .word_data    (word_data),
      .out_valid    (reader_out_valid),
      .out_ready    (reader_out_ready),
      .out_data     (reader_out_data),
      .out_keep     (reader_out_keep),
      .out_last     (reader_out_last),
      .busy         (reader_busy)
  );

  assign reader_request_valid = state_q == FW_START;

  // Forward beats once firmware has shown room, or discard them after the wait
  assign fw_frame.valid = state_q == FW_SEND && reader_out_valid;
  assign fw_frame.data = '{
          data: reader_out_data,
          keep: reader_out_keep,
          last: reader_out_last,
          len: current_q.frame_len
      };
  assign reader_out_ready = (state_q == FW_SEND && fw_frame.ready) || state_q == FW_DISCARD;
  assign frame_end = reader_out_valid && reader_out_ready && reader_out_last;

  assign drop_valid = drop_pending_q;
  assign release_valid = frame_end;
  assign release_id = current_q.frame_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= FW_IDLE;
      wait_q         <= '0;
      drop_pending_q <= 1'b0;
    end else begin
      if (drop_grant) begin
        drop_pending_q <= 1'b0;
      end
      case (state_q)
        FW_IDLE: begin
          if (queue_pop) begin
            state_q <= FW_START;
          end
        end
        FW_START: begin
          wait_q <= '0;
          if (reader_request_ready) begin
            state_q <= FW_WAIT;
          end
        end
        FW_WAIT: begin
          if (fw_frame.ready) begin
            state_q <= FW_SEND;
          end else if (wait_q == WaitWidth'(WaitCycles - 1)) begin
            state_q        <= FW_DISCARD;
            drop_pending_q <= 1'b1;
          end else begin
            wait_q <= wait_q + 1'b1;
          end
        end
        FW_SEND: begin
          if (frame_end) begin
            state_q <= FW_IDLE;
          end
        end
        FW_DISCARD: begin
          if (frame_end) begin
            state_q <= FW_IDLE;
          end
        end
        default: state_q <= FW_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      current_q <= queue_head;
    end
  end

  assign busy = state_q != FW_IDLE || queue_count != '0 || reader_busy || drop_pending_q;

endmodule
