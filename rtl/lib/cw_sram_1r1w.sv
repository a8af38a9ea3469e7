// Two-port RAM, one read and one write

module cw_sram_1r1w #(
    parameter int Depth = 64,
    parameter int Width = 64,
    // Build a table below the flop limit from a macro too
    parameter bit Macro = 1'b0,
    // Hold the read data after the cycle that follows the read. A reader that
    // takes the data only in that cycle can clear it to save Width flops.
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

  localparam int AddressWidth = $clog2(Depth);
  localparam int FlopBitsMax = 4096;

  // Count a macro as this many extra bits to favour fewer, larger macros
  localparam int MacroOverheadBits = 4096;
  localparam int ShapeCount = 3;

  function automatic int shape_depth(int shape);
    case (shape)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int shape_width(int shape);
    case (shape)
      0: return 64;
      1: return 64;
      default: return 46;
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

    logic [MacroAddressWidth-1:0] macro_write_address;
    logic [MacroAddressWidth-1:0] macro_read_address;
    logic [         RowWidth-1:0] write_row;
    logic [         RowWidth-1:0] read_row;
    logic [      PaddedWidth-1:0] write_padded;
    // Padding bits of the last column carry no data
    // verilator lint_off UNUSEDSIGNAL
    logic [      PaddedWidth-1:0] row_data            [Rows];
    // verilator lint_on UNUSEDSIGNAL
    logic [            Width-1:0] macro_data;

    // Split the addresses into row and macro word
    if (Rows > 1) begin : g_rows
      logic [RowWidth-1:0] read_row_q;

      assign macro_write_address = write_address[MacroAddressWidth-1:0];
      assign macro_read_address = read_address[MacroAddressWidth-1:0];
      assign write_row = RowWidth'(write_address[AddressWidth-1:MacroAddressWidth]);
      assign read_row = RowWidth'(read_address[AddressWidth-1:MacroAddressWidth]);

      always_ff @(posedge clk) begin
        if (read_enable) begin
          read_row_q <= read_row;
        end
      end

      assign macro_data = row_data[read_row_q][Width-1:0];
    end else begin : g_single_row
      assign macro_write_address = MacroAddressWidth'(write_address);
      assign macro_read_address = MacroAddressWidth'(read_address);
      assign write_row = '0;
      assign read_row = '0;
      assign macro_data = row_data[0][Width-1:0];
    end

    assign write_padded = PaddedWidth'(write_data);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        cw_sram_1r1w_macro #(
            .MacroDepth(MacroDepth),
            .MacroWidth(MacroWidth)
        ) u_macro (
            .clk          (clk),
            .write_enable (write_enable && (int'(write_row) == r)),
            .write_address(macro_write_address),
            .write_data   (write_padded[c*MacroWidth+:MacroWidth]),
            .read_enable  (read_enable && (int'(read_row) == r)),
            .read_address (macro_read_address),
            .read_data    (row_data[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    // Track the last read so its data can be held
    if (Hold) begin : g_hold
      logic             read_pending_q;
      logic [Width-1:0] hold_q;

      always_ff @(posedge clk) begin
        read_pending_q <= read_enable;
        if (read_pending_q) begin
          hold_q <= macro_data;
        end
      end

      // Macro outputs are not relied on after an idle cycle
      assign read_data = read_pending_q ? macro_data : hold_q;
    end else begin : g_no_hold
      assign read_data = macro_data;
    end
  end else begin : g_flops
    logic [Width-1:0] memory[Depth];

    // Read before write, so a read of the address being written returns the old word
    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_address] <= write_data;
      end
      if (read_enable) begin
        read_data <= memory[read_address];
      end
    end
  end

endmodule
