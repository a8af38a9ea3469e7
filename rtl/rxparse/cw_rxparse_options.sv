// TCP option walker

module cw_rxparse_options
  import cw_pkg::*;
  import cw_rxparse_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic           in_valid,
    output logic           in_ready,
    input  option_pos_t    in_len,
    input  option_window_t in_window,

    output logic           out_valid,
    input  logic           out_ready,
    output option_result_t out_result,

    output logic busy
);

  localparam int unsigned Positions = OptionBytes;
  localparam int unsigned Groups = (Positions + 7) / 8;
  localparam option_pos_t EndPos = option_pos_t'(Positions);
  localparam logic [7:0] KindEol = 8'd0;
  localparam logic [7:0] KindNop = 8'd1;
  localparam logic [7:0] KindSack = 8'd5;
  localparam logic [7:0] KindTimestamp = 8'd8;
  localparam logic [7:0] TimestampLength = 8'd10;

  // Classification of every position, straight from the record
  option_pos_t    [  Positions:0]      skip_d;
  option_pos_t    [Positions-1:0]      next_d;
  logic           [Positions-1:0]      eol_d;
  logic           [Positions-1:0]      bad_d;
  logic           [Positions-1:0]      timestamp_d;
  logic           [Positions-1:0]      sack_d;
  logic           [Positions-1:0][2:0] sack_count_d;

  // Walk stage, which holds the classification until the walk ends
  logic                                walk_valid_q;
  option_pos_t                         walk_len_q;
  option_window_t                      walk_window_q;
  option_pos_t                         walk_cur_q;
  option_pos_t    [  Positions:0]      skip_q;
  option_pos_t    [Positions-1:0]      next_q;
  logic           [Positions-1:0]      eol_q;
  logic           [Positions-1:0]      bad_q;
  logic           [Positions-1:0]      timestamp_q;
  logic           [Positions-1:0]      sack_q;
  logic           [Positions-1:0][2:0] sack_count_q;
  logic                                found_ts_q;
  option_pos_t                         ts_pos_q;
  logic                                found_sack_q;
  option_pos_t                         sack_pos_q;
  logic           [          2:0]      sack_n_q;

  // Output stage
  logic                                out_valid_q;
  option_result_t                      out_result_q;
  option_result_t                      result_d;

  // Walk step results
  logic                                walk_done;
  logic                                walk_bad;
  option_pos_t                         walk_next;
  logic                                visit_ts;
  option_pos_t                         visit_ts_pos;
  logic                                visit_sack;
  option_pos_t                         visit_sack_pos;
  logic           [          2:0]      visit_sack_n;

  logic                                out_free;
  logic                                walk_advance;
  logic                                walk_free;
  logic                                in_take;

  function automatic logic [7:0] window_byte(option_window_t window, int unsigned index);
    if (index >= Positions) begin
      return 8'h00;
    end
    return window[8*index+:8];
  endfunction

  function automatic logic [2:0] first_set(logic [7:0] bits);
    for (int unsigned index = 0; index < 8; index++) begin
      if (bits[index]) begin
        return 3'(index);
      end
    end
    return 3'd0;
  endfunction

  // Advance the stages
  assign out_free     = !out_valid_q || out_ready;
  assign walk_advance = walk_valid_q && walk_done && out_free;
  assign walk_free    = !walk_valid_q || walk_advance;
  assign in_ready     = rst_n && walk_free;
  assign in_take      = in_valid && in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_valid_q <= 1'b0;
      out_valid_q  <= 1'b0;
    end else begin
      if (in_take) begin
        walk_valid_q <= 1'b1;
      end else if (walk_advance) begin
        walk_valid_q <= 1'b0;
      end
      if (walk_advance) begin
        out_valid_q <= 1'b1;
      end else if (out_ready) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // Classify every option position straight from the record
  always_comb begin
    logic [Groups*8-1:0] stop;
    logic [Groups-1:0] group_any;
    option_pos_t [Groups:0] group_next;
    logic [7:0] group_bits;
    logic [7:0] kind;
    logic [7:0] length;
    logic [8:0] option_end;
    logic last_position;

    // Mark the positions that are not NOP
    stop = '1;
    for (int unsigned index = 0; index < Positions; index++) begin
      stop[index] = !(option_pos_t'(index) < in_len &&
                      window_byte(in_window, index) == KindNop);
    end

    // Find the first non-NOP at or after each position, eight at a time
    for (int unsigned group = 0; group < Groups; group++) begin
      group_any[group] = |stop[8*group+:8];
    end
    group_next[Groups] = EndPos;
    for (int unsigned step = 0; step < Groups; step++) begin
      group_next[Groups-1-step] = group_any[Groups-1-step] ?
          option_pos_t'(8 * (Groups - 1 - step)) +
          option_pos_t'(first_set(stop[8*(Groups-1-step)+:8])) : group_next[Groups-step];
    end
    for (int unsigned index = 0; index < Positions; index++) begin
      group_bits = stop[8*(index/8)+:8] & (8'hFF << (index % 8));
      skip_d[index] = (group_bits != 8'h00) ?
          option_pos_t'(8 * (index / 8)) + option_pos_t'(first_set(group_bits)) :
          group_next[index/8+1];
      if (skip_d[index] > EndPos) begin
        skip_d[index] = EndPos;
      end
    end
    skip_d[Positions] = EndPos;

    // Check each option's length against the option space
    for (int unsigned index = 0; index < Positions; index++) begin
      kind = window_byte(in_window, index);
      length = window_byte(in_window, index + 1);
      option_end = 9'(index) + 9'(length);
      last_position = option_pos_t'(index + 1) >= in_len;
      eol_d[index] = kind == KindEol;
      bad_d[index] = kind != KindEol && kind != KindNop &&
          (last_position || length < 8'd2 || option_end > 9'(in_len));
      next_d[index] = (option_end > 9'(EndPos)) ? EndPos : option_pos_t'(option_end);
      timestamp_d[index] = kind == KindTimestamp && length == TimestampLength;
      sack_d[index] = kind == KindSack && (length == 8'd10 || length == 8'd18 ||
                                           length == 8'd26 || length == 8'd34);
      sack_count_d[index] = 3'((length - 8'd2) >> 3);
    end
  end

  // Step from an option to the next one past any NOPs. Only the two options
  // visited in a cycle are looked up, because a successor table for every
  // position costs a 41-way multiplexer per position.
  function automatic option_pos_t successor(option_pos_t [Positions:0] skip,
                                            option_pos_t [Positions-1:0] next,
                                            option_pos_t position);
    return skip[next[position]];
  endfunction

  // Visit two options a cycle
  always_comb begin
    option_pos_t first;
    option_pos_t second;
    logic first_end;
    logic second_end;

    first = walk_cur_q;
    first_end = first >= walk_len_q || eol_q[first] || bad_q[first];
    second = first_end ? first : successor(skip_q, next_q, first);
    second_end = second >= walk_len_q || eol_q[second] || bad_q[second];

    walk_done = first_end || second_end;
    walk_bad = (first < walk_len_q && bad_q[first]) ||
        (!first_end && second < walk_len_q && bad_q[second]);
    walk_next = second_end ? second : successor(skip_q, next_q, second);

    visit_ts = 1'b0;
    visit_ts_pos = first;
    visit_sack = 1'b0;
    visit_sack_pos = first;
    visit_sack_n = sack_count_q[first];
    if (!first_end && timestamp_q[first]) begin
      visit_ts = 1'b1;
    end else if (!first_end && !second_end && timestamp_q[second]) begin
      visit_ts = 1'b1;
      visit_ts_pos = second;
    end
    if (!first_end && sack_q[first]) begin
      visit_sack = 1'b1;
    end else if (!first_end && !second_end && sack_q[second]) begin
      visit_sack = 1'b1;
      visit_sack_pos = second;
      visit_sack_n = sack_count_q[second];
    end
  end

  always_ff @(posedge clk) begin
    if (in_take) begin
      walk_len_q    <= in_len;
      walk_window_q <= in_window;
      walk_cur_q    <= skip_d[0];
      skip_q        <= skip_d;
      next_q        <= next_d;
      eol_q         <= eol_d;
      bad_q         <= bad_d;
      timestamp_q   <= timestamp_d;
      sack_q        <= sack_d;
      sack_count_q  <= sack_count_d;
      found_ts_q    <= 1'b0;
      found_sack_q  <= 1'b0;
    end else if (walk_valid_q && !walk_done) begin
      walk_cur_q <= walk_next;
    end
    if (walk_valid_q && !in_take) begin
      if (visit_ts && !found_ts_q) begin
        found_ts_q <= 1'b1;
        ts_pos_q   <= visit_ts_pos;
      end
      if (visit_sack && !found_sack_q) begin
        found_sack_q <= 1'b1;
        sack_pos_q   <= visit_sack_pos;
        sack_n_q     <= visit_sack_n;
      end
    end
  end

  // Extract the timestamp and SACK blocks, including an option visited on the final cycle
  always_comb begin
    // Only the leading bytes of each shifted window are used
    // verilator lint_off UNUSEDSIGNAL
    option_window_t ts_bytes;
    option_window_t sack_bytes;
    // verilator lint_on UNUSEDSIGNAL
    logic ts_found;
    option_pos_t ts_pos;
    logic sack_found;
    option_pos_t sack_pos;
    logic [2:0] sack_n;

    ts_found            = found_ts_q || visit_ts;
    ts_pos              = found_ts_q ? ts_pos_q : visit_ts_pos;
    sack_found          = found_sack_q || visit_sack;
    sack_pos            = found_sack_q ? sack_pos_q : visit_sack_pos;
    sack_n              = found_sack_q ? sack_n_q : visit_sack_n;

    ts_bytes            = walk_window_q >> {ts_pos + option_pos_t'(2), 3'b000};
    sack_bytes          = walk_window_q >> {sack_pos + option_pos_t'(2), 3'b000};

    result_d.bad        = walk_bad;
    result_d.ts_present = ts_found;
    result_d.ts_val     = {ts_bytes[7:0], ts_bytes[15:8], ts_bytes[23:16], ts_bytes[31:24]};
    result_d.ts_ecr     = {ts_bytes[39:32], ts_bytes[47:40], ts_bytes[55:48], ts_bytes[63:56]};
    result_d.sack_count = sack_found ? sack_n : 3'd0;
    for (int unsigned block = 0; block < SackBlocks; block++) begin
      if (sack_found && 3'(block) < sack_n) begin
        result_d.sack[block].left = {
          sack_bytes[64*block+:8],
          sack_bytes[64*block+8+:8],
          sack_bytes[64*block+16+:8],
          sack_bytes[64*block+24+:8]
        };
        result_d.sack[block].right = {
          sack_bytes[64*block+32+:8],
          sack_bytes[64*block+40+:8],
          sack_bytes[64*block+48+:8],
          sack_bytes[64*block+56+:8]
        };
      end else begin
        result_d.sack[block] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_advance) begin
      out_result_q <= result_d;
    end
  end

  assign out_valid = out_valid_q;
  assign out_result = out_result_q;

  assign busy = walk_valid_q || out_valid_q;

endmodule
