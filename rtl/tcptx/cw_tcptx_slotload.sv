// TCP transmit slot cache and loader

module cw_tcptx_slotload
  import cw_pkg::*;
  import cw_tcptx_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input addr_t ring_base,

    // Connections whose slots pdutx is still writing
    input logic [ConnCount-1:0] slot_writes,

    // Hint copies
    input  logic        hint_write,
    input  cache_key_t  hint_key,
    input  slot_entry_t hint_entry,
    output logic        write_busy,

    // Cache read for the context pipeline
    input  logic              read,
    input  conn_t             read_conn,
    output slot_entry_t       read_entry     [2],
    output logic        [1:0] read_valid,
    input  logic              invalidate,
    input  conn_t             invalidate_conn,
    input  logic              open_valid,
    input  conn_t             open_conn,

    // Load requests
    input  logic       load_push,
    input  slot_load_t load,
    output logic       load_pop,
    output logic       load_done,
    output logic       load_ok,
    output cache_key_t load_key,

    // DMA reads of slots
    output logic           req_valid,
    input  logic           req_ready,
    output dma_req_t       req,
    input  logic           rsp_valid,
    output logic           rsp_ready,
    // The tag only routes the beat to this loader
    // verilator lint_off UNUSEDSIGNAL
    input  dma_read_data_t rsp,
    // verilator lint_on UNUSEDSIGNAL

    output logic busy
);

  logic spare_ready_1;

  localparam int unsigned LoadDepth = 4;
  localparam int unsigned SlotBeats = TxSlotBytes / 16;
  localparam int unsigned BeatWidth = AxiDataWidth;

  typedef struct packed {
    conn_t       conn;
    logic [15:0] slot;
    seq_t        seq;
    logic        seq_is_end;
  } pending_t;

  logic        [            2*ConnCount-1:0] valid_q;
  logic                                      head_valid;
  logic                                      held_valid_q;
  addr_t                                     held_addr_q;
  conn_t                                     held_conn_q;
  logic                                      direct_valid;
  slot_load_t                                head;
  logic                                      pending_ready;
  logic                                      pending_valid;
  pending_t                                  pending_head;
  logic                                      pending_pop;
  logic        [                        1:0] beat_q;
  logic                                      error_q;
  logic        [TxSlotBytes*8-BeatWidth-1:0] gather_q;
  logic                                      write_q;
  logic                                      write_ok;
  logic                                      ram_write;
  cache_key_t                                ram_write_key;
  slot_entry_t                               ram_write_entry;
  logic        [                       15:0] loaded_slot_q;
  tx_slot_t                                  loaded_contents_q;
  slot_entry_t                               loaded_entry;
  seq_t                                      loaded_seq_q;
  logic                                      loaded_from_end_q;
  cache_key_t                                loaded_key_q;
  logic        [    $clog2(LoadDepth+1)-1:0] unused_load_count;
  logic                                      issue_valid_q;
  slot_load_t                                issue_q;
  addr_t                                     issue_addr_q;
  logic                                      issue_load;
  logic                                      issue_move;
  logic        [    $clog2(LoadDepth+1)-1:0] unused_pending_count;

  // Queue load requests
  cw_fifo #(
      .Width($bits(slot_load_t)),
      .Depth(LoadDepth)
  ) u_load_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(load_push),
      .push_ready(spare_ready_1),
      .push_data (load),
      .pop_valid (head_valid),
      .pop_ready (issue_load),
      .pop_data  (head),
      .count     (unused_load_count)
  );

  // Add the ring base as a request leaves the load queue, and register the address, so no path
  // runs from the queue to the DMA port
  assign issue_load = head_valid && (!issue_valid_q || issue_move);
  assign load_pop = issue_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
    end else if (issue_load) begin
      issue_valid_q <= 1'b1;
    end else if (issue_move) begin
      issue_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_load) begin
      issue_q <= head;
      issue_addr_q <= ring_base + (addr_t'(head.index) << SlotShift);
    end
  end

  // Issue a 64-byte read per slot, once no write of the connection's slots is open. The read
  // leaves the issue register as it is presented, and one that is not taken waits in the held
  // register, so req_ready only loads held_valid_q. A held read stays up when a newer slot's
  // write opens, because its own slot was written before.
  assign direct_valid = issue_valid_q && pending_ready && !slot_writes[issue_q.conn] &&
      !held_valid_q;
  assign issue_move = direct_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
    end else begin
      held_valid_q <= req_valid && !req_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (!held_valid_q) begin
      held_addr_q <= issue_addr_q;
      held_conn_q <= issue_q.conn;
    end
  end

  assign req_valid = held_valid_q || direct_valid;
  assign req.addr = held_valid_q ? held_addr_q : issue_addr_q;
  assign req.len = dma_len_t'(TxSlotBytes);
  assign req.tag = '0;
  assign req.region = REGION_TX_RING;
  assign req.conn = held_valid_q ? held_conn_q : issue_q.conn;

  cw_fifo #(
      .Width($bits(pending_t)),
      .Depth(LoadDepth)
  ) u_pending_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue_move),
      .push_ready(pending_ready),
      .push_data ({issue_q.conn, issue_q.slot, issue_q.seq, issue_q.seq_is_end}),
      .pop_valid (pending_valid),
      .pop_ready (pending_pop),
      .pop_data  (pending_head),
      .count     (unused_pending_count)
  );

  // Gather the four beats of a slot
  assign rsp_ready   = !write_q;
  assign pending_pop = rsp_valid && rsp_ready && rsp.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q   <= '0;
      error_q  <= 1'b0;
      write_q  <= 1'b0;
      write_ok <= 1'b0;
    end else begin
      write_q <= 1'b0;
      if (rsp_valid && rsp_ready) begin
        beat_q  <= rsp.last ? '0 : beat_q + 1'b1;
        error_q <= rsp.last ? 1'b0 : error_q || rsp.error;
        if (rsp.last) begin
          write_q  <= 1'b1;
          write_ok <= !(error_q || rsp.error) && beat_q == 2'(SlotBeats - 1) && pending_valid;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid && rsp_ready) begin
      if (rsp.last) begin
        loaded_slot_q <= pending_head.slot;
        loaded_contents_q <= tx_slot_t'({rsp.data, gather_q});
        loaded_key_q <= {pending_head.conn, pending_head.slot[0]};
        loaded_seq_q <= pending_head.seq;
        loaded_from_end_q <= pending_head.seq_is_end;
      end else begin
        gather_q <= {rsp.data, gather_q[TxSlotBytes*8-BeatWidth-1:BeatWidth]};
      end
    end
  end

  assign write_busy = write_q;
  assign load_done = write_q;
  assign load_ok = write_ok;
  assign load_key = loaded_key_q;

  // Find where a slot read for the slot before snd_nxt starts, from its length
  always_comb begin
    loaded_entry.slot = loaded_slot_q;
    loaded_entry.contents = loaded_contents_q;
    loaded_entry.start = loaded_from_end_q ?
        loaded_seq_q - seq_t'(slot_wire_len(loaded_contents_q)) : loaded_seq_q;
  end

  // Write the loaded slot, else a hint copy
  assign ram_write = (write_q && write_ok) || hint_write;
  assign ram_write_key = write_q ? loaded_key_q : hint_key;
  assign ram_write_entry = write_q ? loaded_entry : hint_entry;

  for (genvar parity = 0; parity < 2; parity++) begin : g_cache
    localparam bit Parity = parity == 1;

    cw_sram_1r1w #(
        .Depth(ConnCount),
        .Width($bits(slot_entry_t))
    ) u_cache (
        .clk          (clk),
        .write_enable (ram_write && ram_write_key[0] == Parity),
        .write_address(ram_write_key[ConnWidth:1]),
        .write_data   (ram_write_entry),
        .read_enable  (read),
        .read_address (read_conn),
        .read_data    (read_entry[parity])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      if (ram_write) begin
        valid_q[ram_write_key] <= 1'b1;
      end
      if (invalidate) begin
        valid_q[{invalidate_conn, 1'b0}] <= 1'b0;
        valid_q[{invalidate_conn, 1'b1}] <= 1'b0;
      end
      if (open_valid) begin
        valid_q[{open_conn, 1'b0}] <= 1'b0;
        valid_q[{open_conn, 1'b1}] <= 1'b0;
      end
    end
  end

  // An open never meets a read of its connection, because no other operation of the
  // connection is in flight when it is issued
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= '0;
    end else if (read) begin
      read_valid[0] <= valid_q[{read_conn, 1'b0}] && !(invalidate && invalidate_conn == read_conn);
      read_valid[1] <= valid_q[{read_conn, 1'b1}] && !(invalidate && invalidate_conn == read_conn);
    end
  end

  assign busy = head_valid || issue_valid_q || held_valid_q || pending_valid || write_q;

  (* unused *) logic unused;
  assign unused = ^{spare_ready_1, unused_load_count, unused_pending_count, issue_q.index};

endmodule
