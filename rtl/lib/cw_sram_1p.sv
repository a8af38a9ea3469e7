// Single-port RAM

module cw_sram_1p #(
    parameter int Depth = 64,
    parameter int Width = 256,
    // Build a table below the flop limit from a macro too
    parameter bit Macro = 1'b0
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write,
    input  logic [$clog2(Depth)-1:0] address,
    input  logic [        Width-1:0] write_data,
    output logic [        Width-1:0] read_data
);

  localparam int AddressWidth = $clog2(Depth);
  localparam int FlopBitsMax = 4096;

  // Count a macro as this many extra bits to favour fewer, larger macros
  localparam int MacroOverheadBits = 4096;
  localparam int ShapeCount = 15;

  function automatic int shape_depth(int shape);
    case (shape)
      0: return 64;
      1: return 256;
      2: return 128;
      3: return 256;
      4: return 256;
      5: return 2048;
      6: return 64;
      7: return 64;
      8: return 64;
      9: return 256;
      10: return 256;
      11: return 32;
      12: return 512;
      13: return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int shape_width(int shape);
    case (shape)
      0: return 256;
      1: return 256;
      2: return 64;
      3: return 32;
      4: return 34;
      5: return 39;
      6: return 21;
      7: return 25;
      8: return 28;
      9: return 128;
      10: return 64;
      11: return 46;
      12: return 8;
      13: return 20;
      default: return 22;
    endcase
  endfunction

  function automatic int shape_cost(int shape);
    int rows;
    int columns;
    rows = (Depth + shape_depth(shape) - 1) / shape_depth(shape);
    columns = (Width + shape_width(shape) - 1) / shape_width(shape);
    return rows * columns * (shape_depth(shape) * shape_width(shape) + MacroOverheadBits);
  endfunction

  function automatic int cheapest_shape();
    int best;
    best = 0;
    for (int shape = 1; shape < ShapeCount; shape++) begin
      if (shape_cost(shape) < shape_cost(best)) begin
        best = shape;
      end
    end
    return best;
  endfunction

`ifdef SYNTHESIS
  localparam bit Synthesis = 1'b1;
`else
  localparam bit Synthesis = 1'b0;
`endif

  localparam bit UseMacros = Synthesis && (Depth * Width > FlopBitsMax || Macro);

  if (UseMacros) begin : g_macros
    localparam int Shape = cheapest_shape();
    localparam int MacroDepth = shape_depth(Shape);
    localparam int MacroWidth = shape_width(Shape);
    localparam int MacroAddressWidth = $clog2(MacroDepth);
    localparam int Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int RowWidth = Rows > 1 ? $clog2(Rows) : 1;
    localparam int PaddedWidth = Columns * MacroWidth;

    logic [MacroAddressWidth-1:0] macro_address;
    logic [         RowWidth-1:0] row;
    logic                         read_pending_q;
    logic [      PaddedWidth-1:0] write_padded;
    // Padding bits of the last column carry no data
    // verilator lint_off UNUSEDSIGNAL
    logic [      PaddedWidth-1:0] row_data       [Rows];
    // verilator lint_on UNUSEDSIGNAL
    logic [            Width-1:0] macro_data;
    logic [            Width-1:0] hold_q;

    // Split the address into row and macro word
    if (Rows > 1) begin : g_rows
      logic [RowWidth-1:0] read_row_q;

      assign macro_address = address[MacroAddressWidth-1:0];
      assign row = RowWidth'(address[AddressWidth-1:MacroAddressWidth]);

      always_ff @(posedge clk) begin
        if (enable && !write) begin
          read_row_q <= row;
        end
      end

      assign macro_data = row_data[read_row_q][Width-1:0];
    end else begin : g_single_row
      assign macro_address = MacroAddressWidth'(address);
      assign row = '0;
      assign macro_data = row_data[0][Width-1:0];
    end

    assign write_padded = PaddedWidth'(write_data);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        cw_sram_1p_macro #(
            .MacroDepth(MacroDepth),
            .MacroWidth(MacroWidth)
        ) u_macro (
            .clk       (clk),
            .enable    (enable && (int'(row) == r)),
            .write     (write),
            .address   (macro_address),
            .write_data(write_padded[c*MacroWidth+:MacroWidth]),
            .read_data (row_data[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    // Track the last read so its data can be held
    always_ff @(posedge clk) begin
      read_pending_q <= enable && !write;
      if (read_pending_q) begin
        hold_q <= macro_data;
      end
    end

    // Macro outputs are not relied on after a write or an idle cycle
    assign read_data = read_pending_q ? macro_data : hold_q;
  end else begin : g_flops
    logic [Width-1:0] memory[Depth];

    always_ff @(posedge clk) begin
      if (enable) begin
        if (write) begin
          memory[address] <= write_data;
        end else begin
          read_data <= memory[address];
        end
      end
    end
  end

endmodule
