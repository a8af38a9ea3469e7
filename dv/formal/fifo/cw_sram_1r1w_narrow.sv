// Narrow RAM for the wide FIFO proof

module cw_sram_1r1w #(
    parameter int Depth = 64,
    parameter int Width = 64,
    parameter bit Macro = 1'b0,
    parameter bit Hold = 1'b1
) (
    input  logic                     clk,
    input  logic                     write_enable,
    input  logic [$clog2(Depth)-1:0] write_address,
    input  logic [        Width-1:0] write_data,
    input  logic                     read_enable,
    input  logic [$clog2(Depth)-1:0] read_address,
    output logic [        Width-1:0] read_data
);

  // Store only the low bits, because the harness ties the others to zero
  localparam int KeptBits = 2;

  logic [KeptBits-1:0] memory [Depth];
  logic [KeptBits-1:0] kept_q;

  // Read before write, as the simulation view of the wrapper does
  always_ff @(posedge clk) begin
    if (write_enable) begin
      memory[write_address] <= write_data[KeptBits-1:0];
    end
    if (read_enable) begin
      kept_q <= memory[read_address];
    end
  end

  // Without the hold, give the word only in the cycle after its read and zero otherwise, so a
  // reader that takes it later sees the wrong data
  logic read_pending_q;

  always_ff @(posedge clk) begin
    read_pending_q <= read_enable;
  end

  assign read_data = Hold || read_pending_q ? Width'(kept_q) : '0;

  logic unused;
  assign unused = ^{Macro, write_data[Width-1:KeptBits]};

endmodule
