// Frame store reads and the chunk output

module cw_tcprx_deliver
  import cw_pkg::*;
  import cw_tcprx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Reads from the expander, and releases of frames that need no read
    input  logic              read_push,
    output logic              read_room,
    input  read_piece_t       read_piece,
    input  logic              release_push,
    output logic              release_room,
    input  logic        [8:0] release_frame,

    cw_msg_if.tx fs_read_req,
    cw_msg_if.rx fs_read_data,
    cw_msg_if.tx fs_release,
    cw_msg_if.tx rx_chunk,

    // Reassembly writes, in the order of their frame store reads
    output logic         write_push,
    input  logic         write_room,
    output write_piece_t write_piece,

    // Frame store beats bound for DRAM
    output logic                dram_valid,
    input  logic                dram_ready,
    output fs_read_data_t       dram_beat,
    output logic                dram_first,
    output logic          [3:0] dram_offset,

    // Drain chunks from DRAM
    input  logic      drain_want,
    input  logic      drain_valid,
    output logic      drain_ready,
    input  rx_chunk_t drain_beat,

    output logic deliver_done,
    output logic busy
);

  localparam int QueueDepth = 4;
  localparam int CountWidth = $clog2(QueueDepth + 1);
  localparam int ReadDepth = 256;
  localparam int ReadCountWidth = $clog2(ReadDepth + 1);
  localparam int unsigned DrainPatience = 4;
  localparam int PatienceWidth = $clog2(DrainPatience + 1);

  typedef struct packed {
    conn_t      conn;
    logic [8:0] frame;
    logic       to_dram;
    logic [3:0] offset;
    logic       release_frame;
  } stream_entry_t;

  // --------------------------------------------------------------------------
  // Reads waiting for the frame store
  // --------------------------------------------------------------------------
  read_piece_t                      read_head;
  logic                             read_valid;
  logic                             read_take;
  logic                             read_direct;
  logic                             offer_valid;
  read_piece_t                      offer;
  logic        [ReadCountWidth-1:0] read_count;
  logic                             stream_room;

  // Queue reads deeply, so a slow pdurx backs up into the frame store instead of stopping
  // the commit stage, which would hold back the segments of every connection
  cw_fifo #(
      .Width($bits(read_piece_t)),
      .Depth(ReadDepth)
  ) u_read_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_push && !read_direct),
      .push_ready(read_room),
      .push_data (read_piece),
      .pop_valid (read_valid),
      .pop_ready (read_take && read_valid),
      .pop_data  (read_head),
      .count     (read_count)
  );

  // Offer a new piece to the frame store in its own cycle when no older one is queued. Issue a read
  // only with room to track its beats, and a DRAM one with room for its write. The write request
  // leaves with the read, so it never waits for beats stuck behind a chunk that pdurx has not taken.
  assign offer_valid = read_valid || read_push;
  assign offer = read_valid ? read_head : read_piece;
  assign fs_read_req.valid = offer_valid && stream_room && (!offer.to_dram || write_room);
  assign fs_read_req.data = '{addr: offer.addr, len: offer.len};
  assign read_take = fs_read_req.valid && fs_read_req.ready;
  assign read_direct = read_take && !read_valid;
  assign write_push = read_take && offer.to_dram;
  assign write_piece = '{
          addr: offer.dram_addr,
          len: offer.len,
          conn: offer.conn,
          job_last: offer.release_frame
      };

  // --------------------------------------------------------------------------
  // Reads in flight, matched to returning beats in order
  // --------------------------------------------------------------------------
  stream_entry_t                  stream_entry;
  stream_entry_t                  stream_head;
  logic                           stream_valid;
  logic                           stream_done;
  logic          [CountWidth-1:0] stream_count;
  logic                           first_q;
  logic                           beat_take;
  logic                           chunk_room;
  logic                           done_room;
  logic                           sink_ready;

  cw_fifo #(
      .Width($bits(stream_entry_t)),
      .Depth(QueueDepth)
  ) u_stream_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_take),
      .push_ready(stream_room),
      .push_data (stream_entry),
      .pop_valid (stream_valid),
      .pop_ready (stream_done),
      .pop_data  (stream_head),
      .count     (stream_count)
  );

  assign stream_entry = '{
          conn: offer.conn,
          frame: offer.frame,
          to_dram: offer.to_dram,
          offset: offer.dram_addr[3:0],
          release_frame: offer.release_frame
      };
  assign sink_ready = stream_head.to_dram ? dram_ready : chunk_room;
  assign fs_read_data.ready = stream_valid && sink_ready && done_room;
  assign beat_take = fs_read_data.valid && fs_read_data.ready;
  assign stream_done = beat_take && fs_read_data.data.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q <= 1'b1;
    end else if (beat_take) begin
      first_q <= fs_read_data.data.last;
    end
  end

  // Beats for DRAM
  assign dram_valid  = fs_read_data.valid && stream_valid && stream_head.to_dram && done_room;
  assign dram_beat   = fs_read_data.data;
  assign dram_first  = first_q;
  assign dram_offset = stream_head.offset;

  // --------------------------------------------------------------------------
  // Frame store chunks
  // --------------------------------------------------------------------------
  rx_chunk_t                  chunk_beat;
  rx_chunk_t                  store_beat;
  logic                       store_valid;
  logic                       store_take;
  logic      [           1:0] chunk_count;
  logic      [CountWidth-1:0] done_count;
  logic      [CountWidth-1:0] release_count;

  assign chunk_beat = '{
          conn: stream_head.conn,
          data: fs_read_data.data.data,
          keep: fs_read_data.data.keep,
          first: first_q,
          last: fs_read_data.data.last
      };

  logic      queued_valid;
  rx_chunk_t queued_beat;
  logic      direct_valid;

  // Offer a frame store beat to pdurx in the cycle it arrives when none is queued. A beat that pdurx
  // does not take then goes into the queue, which is empty.
  assign direct_valid = beat_take && !stream_head.to_dram && !queued_valid;
  assign store_valid  = queued_valid || direct_valid;
  assign store_beat   = queued_valid ? queued_beat : chunk_beat;

  cw_fifo #(
      .Width($bits(rx_chunk_t)),
      .Depth(2)
  ) u_chunk_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(beat_take && !stream_head.to_dram && !(direct_valid && store_take)),
      .push_ready(chunk_room),
      .push_data (chunk_beat),
      .pop_valid (queued_valid),
      .pop_ready (store_take && queued_valid),
      .pop_data  (queued_beat),
      .count     (chunk_count)
  );

  // --------------------------------------------------------------------------
  // Chunk output: frame store first, a drain chunk after at most four others
  // --------------------------------------------------------------------------
  logic                     locked_q;
  logic                     owner_drain_q;
  logic [PatienceWidth-1:0] passed_q;
  logic                     pick_drain;
  logic                     chunk_take;

  // A presented beat keeps its source until the chunk's last beat is taken. The drain offers a
  // first beat only while rx_chunk is ready, so its turn is given on the beat it wants to send.
  always_comb begin
    if (locked_q) begin
      pick_drain = owner_drain_q;
    end else if (drain_want && (!store_valid || passed_q == PatienceWidth'(DrainPatience))) begin
      pick_drain = 1'b1;
    end else begin
      pick_drain = 1'b0;
    end
  end

  assign rx_chunk.valid = pick_drain ? drain_valid : store_valid;
  assign rx_chunk.data = pick_drain ? drain_beat : store_beat;
  assign chunk_take = rx_chunk.valid && rx_chunk.ready;
  assign store_take = !pick_drain && rx_chunk.ready;
  assign drain_ready = pick_drain && rx_chunk.ready;
  assign deliver_done = store_take && store_valid && store_beat.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
      owner_drain_q <= 1'b0;
      passed_q <= '0;
    end else begin
      if (rx_chunk.valid) begin
        locked_q <= !(chunk_take && rx_chunk.data.last);
        owner_drain_q <= pick_drain;
      end
      if (chunk_take && rx_chunk.data.last) begin
        if (pick_drain) begin
          passed_q <= '0;
        end else if (drain_want && passed_q != PatienceWidth'(DrainPatience)) begin
          passed_q <= passed_q + 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Frame releases, read frames first
  // --------------------------------------------------------------------------
  logic [8:0] done_head;
  logic       done_valid;
  logic       done_take;
  logic [8:0] release_head;
  logic       release_valid;
  logic       release_take;

  cw_fifo #(
      .Width(9),
      .Depth(QueueDepth)
  ) u_done_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(stream_done && stream_head.release_frame),
      .push_ready(done_room),
      .push_data (stream_head.frame),
      .pop_valid (done_valid),
      .pop_ready (done_take),
      .pop_data  (done_head),
      .count     (done_count)
  );

  cw_fifo #(
      .Width(9),
      .Depth(QueueDepth)
  ) u_release_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(release_push),
      .push_ready(release_room),
      .push_data (release_frame),
      .pop_valid (release_valid),
      .pop_ready (release_take),
      .pop_data  (release_head),
      .count     (release_count)
  );

  logic       out_valid_q;
  logic [8:0] out_frame_q;
  logic       out_load;

  // Hold each release in an output register so it stays put until taken
  assign out_load = !out_valid_q || fs_release.ready;
  assign done_take = out_load && done_valid;
  assign release_take = out_load && !done_valid && release_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= done_valid || release_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_frame_q <= done_valid ? done_head : release_head;
    end
  end

  assign fs_release.valid = out_valid_q;
  assign fs_release.data.frame_id = out_frame_q;

  assign busy = out_valid_q || read_count != '0 || stream_count != '0 || chunk_count != '0 ||
      done_count != '0 || release_count != '0 || locked_q;

endmodule
