// First-word fall-through FIFO

module cw_fifo #(
    parameter int Width = 32,
    parameter int Depth = 4,
    // Keep the words in a RAM macro although they are below the flop limit
    parameter bit Macro = 1'b0,
    // Words held past the RAM. One is enough for a queue that is popped at most
    // every second cycle, two keep a pop every cycle.
    parameter int OutputDepth = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [          Width-1:0] push_data,
    output logic                       pop_valid,
    input  logic                       pop_ready,
    output logic [          Width-1:0] pop_data,
    output logic [$clog2(Depth+1)-1:0] count
);

  localparam int FlopBitsMax = 4096;
  localparam int PointerWidth = Depth > 1 ? $clog2(Depth) : 1;
  localparam int CountWidth = $clog2(Depth + 1);
  localparam bit UseRam = Width * Depth > FlopBitsMax || Macro;
  localparam int LastIndex = Depth - 1;
  localparam logic [PointerWidth-1:0] LastPointer = LastIndex[PointerWidth-1:0];

  logic                  push;
  logic                  pop;
  logic [CountWidth-1:0] count_q;

  // Accept a push only out of reset and below Depth, never depending on pop_ready
  assign push_ready = rst_n && count_q != Depth[CountWidth-1:0];
  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;
  assign count = count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push && !pop) begin
      count_q <= count_q + 1'b1;
    end else if (pop && !push) begin
      count_q <= count_q - 1'b1;
    end
  end

  function automatic logic [PointerWidth-1:0] next_pointer(logic [PointerWidth-1:0] pointer);
    if (pointer == LastPointer) begin
      return '0;
    end
    return pointer + 1'b1;
  endfunction

  if (!UseRam) begin : g_flops
    logic [       Width-1:0] memory          [Depth];
    logic [PointerWidth-1:0] write_pointer_q;
    logic [PointerWidth-1:0] read_pointer_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_pointer_q <= '0;
        read_pointer_q  <= '0;
      end else begin
        if (push) begin
          write_pointer_q <= next_pointer(write_pointer_q);
        end
        if (pop) begin
          read_pointer_q <= next_pointer(read_pointer_q);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        memory[write_pointer_q] <= push_data;
      end
    end

    assign pop_valid = count_q != '0;
    assign pop_data  = memory[read_pointer_q];
  end else begin : g_ram
    localparam logic [1:0] OutputFull = OutputDepth[1:0];
    localparam bit TwoOutputs = OutputDepth > 1;

    logic [  CountWidth-1:0] ram_count_q;
    logic [PointerWidth-1:0] ram_write_pointer_q;
    logic [PointerWidth-1:0] ram_read_pointer_q;
    logic                    ram_write;
    logic                    ram_read;
    logic [       Width-1:0] ram_read_data;
    logic                    read_pending_q;
    logic                    bypass;
    logic [             1:0] output_count_q;
    logic [             1:0] output_kept;
    logic                    output_head_q;
    logic                    output_tail;
    logic [       Width-1:0] output_data_q       [OutputDepth];

    // Count the output words left after this cycle's pop and the returning read
    assign output_kept = output_count_q + 2'(read_pending_q) - 2'(pop);

    // Steer a push past the RAM while the RAM holds nothing older
    assign bypass = push && ram_count_q == '0 && output_kept != OutputFull;
    assign ram_write = push && !bypass;

    // Prefetch while the output stage has room for the returning word
    assign ram_read = rst_n && ram_count_q != '0 && output_kept != OutputFull;

    // The output stage takes each read word in the cycle after its read, so the
    // RAM need not hold it
    cw_sram_1r1w #(
        .Depth(Depth),
        .Width(Width),
        .Macro(Macro),
        .Hold(1'b0)
    ) u_ram (
        .clk          (clk),
        .write_enable (ram_write),
        .write_address(ram_write_pointer_q),
        .write_data   (push_data),
        .read_enable  (ram_read),
        .read_address (ram_read_pointer_q),
        .read_data    (ram_read_data)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ram_count_q <= '0;
        ram_write_pointer_q <= '0;
        ram_read_pointer_q <= '0;
        read_pending_q <= 1'b0;
      end else begin
        if (ram_write && !ram_read) begin
          ram_count_q <= ram_count_q + 1'b1;
        end else if (ram_read && !ram_write) begin
          ram_count_q <= ram_count_q - 1'b1;
        end
        if (ram_write) begin
          ram_write_pointer_q <= next_pointer(ram_write_pointer_q);
        end
        if (ram_read) begin
          ram_read_pointer_q <= next_pointer(ram_read_pointer_q);
        end
        read_pending_q <= ram_read;
      end
    end

    // Fill the output stage, returning read first, then the bypass. With one output word the
    // returning read and the bypass never meet.
    assign output_tail = TwoOutputs && (output_head_q ^ output_count_q[0]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        output_count_q <= '0;
        output_head_q  <= 1'b0;
      end else begin
        output_count_q <= output_kept + 2'(bypass);
        if (pop && TwoOutputs) begin
          output_head_q <= !output_head_q;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (read_pending_q) begin
        output_data_q[output_tail] <= ram_read_data;
      end
      if (bypass) begin
        output_data_q[TwoOutputs&&(output_tail^read_pending_q)] <= push_data;
      end
    end

    assign pop_valid = output_count_q != '0;
    assign pop_data  = output_data_q[output_head_q];
  end

endmodule
