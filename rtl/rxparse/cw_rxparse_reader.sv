// Frame store reader with lane realignment

module cw_rxparse_reader
  import cw_pkg::*;
  import cw_rxparse_pkg::*;
#(
    // Every range starts on a store word, so no beat spans two words
    parameter bit WordAligned = 1'b0,
    // Store words fetched ahead, a power of two
    parameter int unsigned BufferDepth = 4
) (
    input logic clk,
    input logic rst_n,

    // Byte range to read
    input  logic       request_valid,
    output logic       request_ready,
    input  fs_addr_t   request_addr,
    input  frame_len_t request_len,

    // Store port
    output logic        word_request,
    output word_addr_t  word_address,
    input  logic        word_grant,
    input  logic        word_valid,
    input  store_word_t word_data,

    // Beats, first byte in lane 0
    output logic      out_valid,
    input  logic      out_ready,
    output mac_data_t out_data,
    output mac_keep_t out_keep,
    output logic      out_last,

    output logic busy
);

  localparam int unsigned PointerWidth = $clog2(BufferDepth);
  localparam int unsigned CountWidth = PointerWidth + 1;
  localparam int unsigned FetchWidth = FrameLenWidth - WordByteWidth + 1;

  logic                                        active_q;
  logic        [            WordByteWidth-1:0] byte_pos_q;
  frame_len_t                                  remaining_q;
  logic        [               FetchWidth-1:0] fetch_left_q;
  word_addr_t                                  fetch_addr_q;
  store_word_t [              BufferDepth-1:0] buffer_q;
  logic        [             PointerWidth-1:0] write_ptr_q;
  logic        [             PointerWidth-1:0] read_ptr_q;
  logic        [               CountWidth-1:0] count_q;
  logic                                        out_valid_q;
  mac_data_t                                   out_data_q;
  mac_keep_t                                   out_keep_q;
  logic                                        out_last_q;

  logic        [                          3:0] take;
  logic                                        need_next;
  logic                                        have_bytes;
  logic                                        last_beat;
  logic                                        emit;
  logic                                        word_crossed;
  // Only the low eight bytes of the shifted window form the beat
  // verilator lint_off UNUSEDSIGNAL
  logic        [         2*StoreWordWidth-1:0] window;
  // verilator lint_on UNUSEDSIGNAL
  logic        [              WordByteWidth:0] pos_after;
  logic        [               CountWidth-1:0] pops;
  logic        [WordByteWidth+FrameLenWidth:0] span;

  // Size the next beat
  assign take = (remaining_q < frame_len_t'(MacKeepWidth)) ? remaining_q[3:0] : 4'(MacKeepWidth);
  assign pos_after = {1'b0, byte_pos_q} + (WordByteWidth + 1)'(take);
  assign need_next = pos_after > (WordByteWidth + 1)'(StoreWordBytes);
  assign word_crossed = pos_after >= (WordByteWidth + 1)'(StoreWordBytes);
  assign have_bytes = count_q != '0 && (!need_next || count_q >= CountWidth'(2'd2));
  assign last_beat = remaining_q <= frame_len_t'(MacKeepWidth);
  assign emit = active_q && have_bytes && (!out_valid_q || out_ready);
  assign pops = !emit ? '0 : (last_beat ? count_q : CountWidth'(word_crossed));

  // Take eight bytes from the head word and the next, or one lane of the head word
  if (WordAligned) begin : g_lane
    assign window = (2 * StoreWordWidth)'(buffer_q[read_ptr_q] >>
        {byte_pos_q[WordByteWidth-1:3], 6'b000000});
  end else begin : g_bytes
    assign window = {buffer_q[read_ptr_q+1'b1], buffer_q[read_ptr_q]} >> {byte_pos_q, 3'b000};
  end

  // Fetch words while the buffer has room
  assign word_request = active_q && fetch_left_q != '0 &&
      (count_q + CountWidth'(word_valid)) < CountWidth'(BufferDepth);
  assign word_address = fetch_addr_q;

  assign request_ready = rst_n && !active_q;

  assign span = (WordByteWidth + FrameLenWidth + 1)'(request_addr[WordByteWidth-1:0]) +
      (WordByteWidth + FrameLenWidth + 1)'(request_len) +
      (WordByteWidth + FrameLenWidth + 1)'(StoreWordBytes - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      fetch_left_q <= '0;
      count_q      <= '0;
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      out_valid_q  <= 1'b0;
    end else begin
      if (request_valid && request_ready) begin
        active_q     <= 1'b1;
        fetch_left_q <= FetchWidth'(span >> WordByteWidth);
      end else if (word_request && word_grant) begin
        fetch_left_q <= fetch_left_q - 1'b1;
      end

      if (emit && last_beat) begin
        active_q <= 1'b0;
      end

      count_q <= count_q + CountWidth'(word_valid) - pops;
      if (word_valid) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      read_ptr_q <= read_ptr_q + PointerWidth'(pops);

      if (emit) begin
        out_valid_q <= 1'b1;
      end else if (out_ready) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (request_valid && request_ready) begin
      byte_pos_q   <= request_addr[WordByteWidth-1:0];
      remaining_q  <= request_len;
      fetch_addr_q <= request_addr[FsAddrWidth-1:WordByteWidth];
    end else begin
      if (word_request && word_grant) begin
        fetch_addr_q <= fetch_addr_q + 1'b1;
      end
      if (emit) begin
        byte_pos_q  <= pos_after[WordByteWidth-1:0];
        remaining_q <= remaining_q - frame_len_t'(take);
      end
    end
    if (word_valid) begin
      buffer_q[write_ptr_q] <= word_data;
    end
    if (emit) begin
      out_data_q <= window[MacDataWidth-1:0];
      out_keep_q <= mac_keep_t'((9'd1 << take) - 9'd1);
      out_last_q <= last_beat;
    end
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;
  assign out_keep  = out_keep_q;
  assign out_last  = out_last_q;

  assign busy      = active_q || out_valid_q;

endmodule
