// Drain of reassembled bytes from DRAM

module cw_tcprx_drain
  import cw_pkg::*;
  import cw_tcprx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input addr_t       reassembly_base,
    input logic  [4:0] reassembly_shift,

    input logic [ConnCount-1:0] hold,
    input logic                 open_full,

    // Stop of a connection at commit, and the raw ready of rx_chunk
    input logic  stop_wait,
    input logic  stop_push,
    input conn_t stop_conn,
    input logic  chunk_open,

    input  logic          extent_push,
    output logic          extent_room,
    output logic          extent_merge,
    input  extent_entry_t extent,

    input logic deliver_done,
    input logic write_done,

    cw_dma_rd_if.client dma_rd,

    output logic      chunk_want,
    output logic      chunk_valid,
    input  logic      chunk_ready,
    output rx_chunk_t chunk,
    output logic      started,
    output conn_t     started_conn,

    output logic    report_valid,
    input  logic    report_ready,
    output report_t report,
    output logic    extent_lost,
    output logic [1:0] extent_dropped,

    output logic busy
);

  localparam int PieceDepth = 4;
  localparam int unsigned PieceSlots = PieceDepth;
  localparam int HoldWait = 16384;
  localparam int HoldWaitWidth = $clog2(HoldWait);
  localparam logic [HoldWaitWidth-1:0] HoldWaitLast = HoldWaitWidth'(HoldWait - 1);
  localparam int unsigned PieceBytes = 256;
  localparam int PieceLenWidth = $clog2(PieceBytes + 1);
  localparam int unsigned BufferBytes = 32;
  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam int unsigned LaneBytes = MacDataWidth / 8;
  localparam int PositionWidth = $clog2(BufferBytes + 1);

  typedef logic [BeatBytes-1:0][7:0] beat_bytes_t;

  typedef struct packed {
    logic [3:0]               skip;
    logic [PieceLenWidth-1:0] len;
    logic                     extent_last;
  } in_piece_t;

  typedef struct packed {
    conn_t                    conn;
    logic [PieceLenWidth-1:0] len;
    logic                     extent_last;
    seq_t                     stop;
  } out_piece_t;

  // --------------------------------------------------------------------------
  // Extents, started once the jobs committed before them are done
  // --------------------------------------------------------------------------
  extent_entry_t [          ExtentDepth-1:0] queue_q;
  extent_entry_t                             head;
  logic                                      head_valid;
  logic                                      load;
  logic                                      shift;
  logic          [          ExtentDepth-1:0] dead_q;
  logic                                      head_dead;
  logic                                      active_dead;
  logic                                      load_dead;
  logic          [$clog2(ExtentDepth+1)-1:0] extent_count;
  logic          [$clog2(ExtentDepth+1)-1:0] tail;
  logic          [          ExtentDepth-1:0] merge_hit;
  logic                                      queue_full;
  logic                                      append;
  logic                                      head_hold_q;
  logic                                      head_known_q;
  logic                                      hold_pass;

  // Count down the older jobs of every waiting extent as they finish
  assign head = queue_q[0];
  assign head_valid = extent_count != '0;
  assign tail = extent_count - ($clog2(ExtentDepth + 1))'(shift);

  // Drop the extents of a stopped connection from the head without reading them, and give their
  // report places back
  assign head_dead = head_valid && dead_q[0];
  assign shift = load || head_dead;

  // Find a waiting extent that the new one continues. The head is grown only while its connection
  // is held, because it cannot start then. Otherwise every segment would raise its job counts again
  // and it might never start.
  always_comb begin
    for (int unsigned entry = 0; entry < ExtentDepth; entry++) begin
      merge_hit[entry] = ($clog2(ExtentDepth + 1))'(entry) < extent_count &&
          !dead_q[entry] &&
          (entry > 32'(shift) || (entry == 0 && head_known_q && head_hold_q && !hold_pass)) &&
          queue_q[entry].extent.conn == extent.extent.conn &&
          queue_q[entry].extent.stop == extent.extent.start;
    end
  end

  // With no place left, in the queue or among the report places, grow that extent in place, so a
  // sender that keeps going during a long drain or a hold takes no further place and holds no
  // other connection back. Each extent keeps its own report while there is room.
  assign queue_full = extent_count == ($clog2(ExtentDepth + 1))'(ExtentDepth);
  assign extent_merge = (queue_full || open_full) && merge_hit != '0;
  assign extent_room = rst_n && (extent_merge || !queue_full);
  assign append = extent_push && extent_room && !extent_merge;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      extent_count <= '0;
    end else begin
      extent_count <= tail + ($clog2(ExtentDepth + 1))'(append);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < ExtentDepth; entry++) begin
      extent_entry_t moved;
      logic          grown;
      moved = (shift && entry + 1 < ExtentDepth) ? queue_q[entry+1] : queue_q[entry];
      grown = (shift && entry + 1 < ExtentDepth) ? merge_hit[entry+1] : merge_hit[entry];
      if (deliver_done && moved.deliver_wait != '0) moved.deliver_wait = moved.deliver_wait - 1'b1;
      if (write_done && moved.write_wait != '0) moved.write_wait = moved.write_wait - 1'b1;
      if (extent_push && extent_merge && grown) begin
        moved.extent.stop  = extent.extent.stop;
        moved.deliver_wait = extent.deliver_wait;
        moved.write_wait   = extent.write_wait;
      end
      if (append && ($clog2(ExtentDepth + 1))'(entry) == tail) moved = extent;
      queue_q[entry] <= moved;
    end
  end

  // Mark the waiting extents of a stopped connection
  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < ExtentDepth; entry++) begin
      conn_t moved_conn;
      logic  dead;
      moved_conn = (shift && entry + 1 < ExtentDepth) ? queue_q[entry+1].extent.conn :
          queue_q[entry].extent.conn;
      dead = (shift && entry + 1 < ExtentDepth) ? dead_q[entry+1] : dead_q[entry];
      if (stop_push && moved_conn == stop_conn) dead = 1'b1;
      if (append && ($clog2(ExtentDepth + 1))'(entry) == tail) dead = 1'b0;
      dead_q[entry] <= rst_n && dead;
    end
  end

  // --------------------------------------------------------------------------
  // Piece issue: at most 256 bytes, never across a 256-byte boundary of the area
  // --------------------------------------------------------------------------
  logic                           active_q;
  conn_t                          conn_q;
  seq_t                           cursor_q;
  seq_t                           remaining_q;
  seq_t                           stop_q;
  logic                           request_valid_q;
  dma_req_t                       request_q;
  logic                           in_room;
  logic                           out_room;
  logic                           issue;
  logic       [PieceLenWidth-1:0] to_boundary;
  logic       [PieceLenWidth-1:0] piece_len;
  logic                           piece_last;
  seq_t                           mask;
  in_piece_t                      in_entry;
  out_piece_t                     out_entry;
  logic                           drain_hold_q;
  conn_t                          hold_conn;

  // Look up the hold of the head and of the active extent a cycle ahead, from flops
  assign hold_conn = active_q ? conn_q : head.extent.conn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_hold_q  <= 1'b0;
      head_known_q <= 1'b0;
      drain_hold_q <= 1'b0;
    end else begin
      head_hold_q  <= hold[head.extent.conn];
      head_known_q <= !(shift || (append && tail == '0));
      drain_hold_q <= hold[hold_conn];
    end
  end

  // Let one piece through once the hold has stopped the drain for HoldWait cycles, so a hold that
  // is never dropped, whatever raises it, cannot stop a connection for good
  logic [HoldWaitWidth-1:0] hold_wait_q;
  logic                     hold_stall;

  assign hold_pass = hold_wait_q == HoldWaitLast;
  assign hold_stall = active_q ? drain_hold_q :
      head_valid && !head_dead && head_known_q && head_hold_q && head.deliver_wait == '0 && head.write_wait == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_wait_q <= '0;
    end else if (shift || issue || !hold_stall) begin
      hold_wait_q <= '0;
    end else if (!hold_pass) begin
      hold_wait_q <= hold_wait_q + 1'b1;
    end
  end

  // Start no extent of a held connection, and issue no new piece while the active one is held
  assign load = head_valid && !head_dead && !active_q && head.deliver_wait == '0 &&
      head.write_wait == '0 && head_known_q && (!head_hold_q || hold_pass);
  assign mask = (seq_t'(1) << reassembly_shift) - 1'b1;
  assign to_boundary = PieceLenWidth'(PieceBytes) - PieceLenWidth'(cursor_q[7:0]);
  assign piece_last = remaining_q <= seq_t'(to_boundary);
  assign piece_len = piece_last ? remaining_q[PieceLenWidth-1:0] : to_boundary;
  assign active_dead = active_q && stop_push && conn_q == stop_conn;
  assign load_dead = load && stop_push && head.extent.conn == stop_conn;
  assign issue = active_q && !active_dead && (!drain_hold_q || hold_pass) &&
      (!request_valid_q || dma_rd.req_ready) && in_room && out_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (load) begin
      active_q <= !load_dead;
    end else if ((issue && piece_last) || active_dead) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      conn_q      <= head.extent.conn;
      cursor_q    <= head.extent.start;
      remaining_q <= head.extent.stop - head.extent.start;
      stop_q      <= head.extent.stop;
    end else if (issue) begin
      cursor_q    <= cursor_q + seq_t'(piece_len);
      remaining_q <= remaining_q - seq_t'(piece_len);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else if (issue) begin
      request_valid_q <= 1'b1;
    end else if (dma_rd.req_ready) begin
      request_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      request_q <= '{
          addr:
          reassembly_base
          + (
          (addr_t'(conn_q) << reassembly_shift) | addr_t'(seq_t'(cursor_q & mask))
          ),
          len: dma_len_t'(piece_len),
          tag: '0,
          region: REGION_REASSEMBLY,
          conn: conn_q
      };
    end
  end

  assign dma_rd.req_valid = request_valid_q;
  assign dma_rd.req = request_q;

  assign in_entry = '{skip: cursor_q[3:0], len: piece_len, extent_last: piece_last};
  assign out_entry = '{conn: conn_q, len: piece_len, extent_last: piece_last, stop: stop_q};

  // --------------------------------------------------------------------------
  // Unpacker: 16-byte DRAM beats into 8-byte chunk beats from lane 0
  // --------------------------------------------------------------------------
  in_piece_t                             in_head;
  logic                                  in_valid;
  logic                                  in_pop;
  logic       [$clog2(PieceDepth+1)-1:0] in_count;
  out_piece_t                            out_head;
  logic                                  out_valid;
  logic                                  out_pop;
  logic       [$clog2(PieceDepth+1)-1:0] out_count;
  logic       [ $clog2(PieceDepth)-1:0]  mark_write_q;
  logic       [ $clog2(PieceDepth)-1:0]  mark_read_q;
  conn_t      [         PieceDepth-1:0]  mark_conn_q;
  logic       [         PieceDepth-1:0]  discard_q;
  logic                                  out_discard;

  cw_fifo #(
      .Width($bits(in_piece_t)),
      .Depth(PieceDepth)
  ) u_in_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue),
      .push_ready(in_room),
      .push_data (in_entry),
      .pop_valid (in_valid),
      .pop_ready (in_pop),
      .pop_data  (in_head),
      .count     (in_count)
  );

  cw_fifo #(
      .Width($bits(out_piece_t)),
      .Depth(PieceDepth)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue),
      .push_ready(out_room),
      .push_data (out_entry),
      .pop_valid (out_valid),
      .pop_ready (out_pop),
      .pop_data  (out_head),
      .count     (out_count)
  );

  // Mark the issued pieces of a stopped connection, so their beats are read from dma and dropped.
  // A slot past the queue's end may be marked too, because a push clears it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_write_q <= '0;
      mark_read_q  <= '0;
    end else begin
      if (issue) mark_write_q <= mark_write_q + 1'b1;
      if (out_pop) mark_read_q <= mark_read_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < PieceSlots; slot++) begin
      if (issue && mark_write_q == ($clog2(PieceDepth))'(slot)) begin
        mark_conn_q[slot] <= conn_q;
        discard_q[slot]   <= 1'b0;
      end else if (stop_push && mark_conn_q[slot] == stop_conn) begin
        discard_q[slot] <= 1'b1;
      end
    end
  end

  assign out_discard = discard_q[mark_read_q];

  logic                                      failed_q;
  logic                                      beat_failed;
  logic                                      status_valid;
  logic                                      status_failed;
  logic                                      status_room;
  logic      [$clog2(PieceDepth+1)-1:0]      status_count;
  logic                                      skip_piece;
  logic      [         BufferBytes-1:0][7:0] buffer_q;
  logic      [       PositionWidth-1:0]      fill_q;
  logic                                      in_started_q;
  logic      [       PieceLenWidth-1:0]      in_left_q;
  logic                                      out_started_q;
  logic      [       PieceLenWidth-1:0]      out_left_q;
  logic      [       PieceLenWidth-1:0]      in_left;
  logic      [       PieceLenWidth-1:0]      out_left;
  logic      [                     3:0]      out_bytes;
  logic      [                     4:0]      in_bytes;
  logic      [                     3:0]      skip;
  logic                                      emit;
  logic                                      sink;
  logic                                      chunk_ready_out;
  logic                                      take;
  logic      [       PositionWidth-1:0]      fill_after_out;
  logic      [         BufferBytes-1:0][7:0] buffer_after_out;
  logic      [           BeatBytes-1:0][7:0] aligned;
  mac_keep_t                                 out_keep;
  mac_data_t                                 out_data;

  assign in_left = in_started_q ? in_left_q : in_head.len;
  assign out_left = out_started_q ? out_left_q : out_head.len;
  assign out_bytes = out_left > PieceLenWidth'(LaneBytes) ? 4'(LaneBytes) : out_left[3:0];
  assign skip = in_started_q ? 4'd0 : in_head.skip;
  always_comb begin
    in_bytes = 5'(BeatBytes) - {1'b0, skip};
    if (PieceLenWidth'(in_bytes) > in_left) in_bytes = in_left[4:0];
  end

  // Offer the first beat of a chunk only while rx_chunk is ready, so a beat that is offered is
  // taken at once and a stop never finds a beat of its connection waiting on the port. Start no
  // chunk of a connection whose stop is at the commit stage, so none starts as it commits.
  assign chunk_ready_out = out_valid && status_valid && !status_failed && out_left != '0 &&
      fill_q >= PositionWidth'(out_bytes);
  assign chunk_want = chunk_ready_out && !out_discard &&
      (report_ready || !out_head.extent_last || out_left > PieceLenWidth'(LaneBytes));
  assign chunk_valid = chunk_want &&
      (out_started_q || (chunk_open && !(stop_wait && out_head.conn == stop_conn)));
  assign sink = chunk_ready_out && out_discard;
  assign emit = (chunk_valid && chunk_ready) || sink;
  // Zero the lanes past the end so a held beat stays the same while the next piece arrives
  assign out_keep = mac_keep_t'((9'd1 << out_bytes) - 1'b1);
  always_comb begin
    for (int unsigned lane = 0; lane < LaneBytes; lane++) begin
      out_data[lane*8+:8] = out_keep[lane] ? buffer_q[lane] : 8'h00;
    end
  end

  assign chunk = '{
          conn: out_head.conn,
          data: out_data,
          keep: out_keep,
          first: !out_started_q,
          last: out_left <= PieceLenWidth'(LaneBytes)
      };

  always_comb begin
    buffer_after_out = buffer_q;
    fill_after_out   = fill_q;
    if (emit) begin
      buffer_after_out = buffer_q >> (8 * out_bytes);
      fill_after_out   = fill_q - PositionWidth'(out_bytes);
    end
  end

  // Take a beat on the current fill alone, so rsp_ready does not wait on rx_chunk.ready
  assign dma_rd.rsp_ready = in_valid && fill_q <= PositionWidth'(BufferBytes - BeatBytes);
  assign take = dma_rd.rsp_valid && dma_rd.rsp_ready;
  assign in_pop = take && dma_rd.rsp.last;

  // Discard a piece that failed on AXI and every later piece of its extent. dma fails a reassembly
  // burst as a whole, and a piece is one burst, so no byte of a failed burst is ever buffered. The
  // extent gets no report, and fw stops the connection on the error report from dma.
  assign beat_failed = dma_rd.rsp.error || failed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      failed_q <= 1'b0;
    end else if (in_pop && in_head.extent_last) begin
      failed_q <= 1'b0;
    end else if (take && dma_rd.rsp.error) begin
      failed_q <= 1'b1;
    end
  end

  // Record each piece's outcome on its first beat, for the output side
  cw_fifo #(
      .Width(1),
      .Depth(PieceDepth)
  ) u_status_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(take && !in_started_q),
      .push_ready(status_room),
      .push_data (beat_failed),
      .pop_valid (status_valid),
      .pop_ready (out_pop),
      .pop_data  (status_failed),
      .count     (status_count)
  );

  assign skip_piece = out_valid && status_valid && status_failed;
  assign out_pop = (emit && chunk.last) || skip_piece;
  assign aligned = beat_bytes_t'(dma_rd.rsp.data >> (8 * skip));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_q <= '0;
      in_started_q <= 1'b0;
      out_started_q <= 1'b0;
    end else begin
      fill_q <= fill_after_out + ((take && !beat_failed) ? PositionWidth'(in_bytes) : '0);
      if (take) in_started_q <= !dma_rd.rsp.last;
      if (emit) out_started_q <= !chunk.last;
    end
  end

  always_ff @(posedge clk) begin
    if (take) in_left_q <= in_left - PieceLenWidth'(in_bytes);
    if (emit) out_left_q <= out_left - PieceLenWidth'(out_bytes);
  end

  always_ff @(posedge clk) begin
    buffer_q <= buffer_after_out;
    if (take && !beat_failed) begin
      for (int unsigned lane = 0; lane < BeatBytes; lane++) begin
        if (5'(lane) < in_bytes) begin
          buffer_q[5'(fill_after_out+PositionWidth'(lane))] <= aligned[lane];
        end
      end
    end
  end

  // Report the new delivery pointer once the extent's last byte is out
  assign report_valid = out_pop && out_head.extent_last && !skip_piece && !out_discard;
  assign report = '{conn: out_head.conn, deliver_ptr: out_head.stop};
  assign extent_lost = out_pop && out_head.extent_last && (skip_piece || out_discard);
  assign extent_dropped = 2'(head_dead) + 2'(active_dead) + 2'(load_dead);

  // A chunk that pdurx has begun to take is finished, so a stop of its connection waits for it
  assign started = out_started_q;
  assign started_conn = out_head.conn;

  logic idle;

  assign idle = extent_count == '0 && !active_q && out_count == '0 && !request_valid_q;
  assign busy = !idle || in_count != '0 || fill_q != '0 || status_count != '0;

  logic unused;
  assign unused = status_room;

endmodule
