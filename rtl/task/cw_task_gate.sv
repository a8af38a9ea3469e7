// Output queue held behind the context mirror

module cw_task_gate #(
    parameter int Width = 32,
    parameter int Depth = 4,
    // Entries that may still be pushed after space was seen
    parameter int Reserve = 2,
    // Keep the entries in a RAM macro although they are below the flop limit
    parameter bit Macro = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic [Width-1:0] push_data,
    input  logic [     15:0] push_tag,
    output logic             space,
    output logic             pop_valid,
    input  logic             pop_ready,
    output logic [Width-1:0] pop_data,
    input  logic [     15:0] mirror_done,
    input  logic             mirror_accept,
    output logic             busy
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic                  fifo_valid;
  logic                  fifo_ready;
  logic [    Width+15:0] fifo_data;
  logic [CountWidth-1:0] count;
  logic [          15:0] tag;
  // Only the sign of the distance matters
  // verilator lint_off UNUSEDSIGNAL
  logic [          15:0] distance;
  logic [          15:0] distance_next;
  // verilator lint_on UNUSEDSIGNAL
  logic                  released_q;
  logic                  released;

  cw_fifo #(
      .Width(Width + 16),
      .Depth(Depth),
      .Macro(Macro)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push),
      .push_ready(fifo_ready),
      .push_data ({push_tag, push_data}),
      .pop_valid (fifo_valid),
      .pop_ready (pop_valid && pop_ready),
      .pop_data  (fifo_data),
      .count     (count)
  );

  // Release the head once the mirror has written everything up to its tag, counting a write
  // that ctx accepts in this cycle. Both distances come from registers, so the accept only
  // selects between them.
  assign tag = fifo_data[Width+15:Width];
  assign distance = mirror_done - tag;
  assign distance_next = mirror_done + 16'h1 - tag;
  assign released = released_q || !distance[15] || (mirror_accept && !distance_next[15]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released_q <= 1'b0;
    end else if (pop_valid && pop_ready) begin
      released_q <= 1'b0;
    end else if (fifo_valid && released) begin
      released_q <= 1'b1;
    end
  end

  assign pop_valid = fifo_valid && released;
  assign pop_data = fifo_data[Width-1:0];
  assign space = count <= CountWidth'(unsigned'(Depth - Reserve));
  assign busy = fifo_valid;

  logic unused;
  assign unused = fifo_ready;

endmodule
