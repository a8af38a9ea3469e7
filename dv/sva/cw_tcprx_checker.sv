// TCP receive checker

module cw_tcprx_checker
  import cw_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  busy,
    input logic                  segment_ready,
    input logic                  command_ready,
    input logic                  command_enter,
    input logic                  chunk_valid,
    input logic                  chunk_ready,
    input rx_chunk_t             chunk_data,
    input logic                  ack_valid,
    input logic                  ack_ready,
    input ack_fields_t           ack_data,
    input logic                  event_valid,
    input logic                  event_ready,
    input rx_event_t             event_data,
    input logic                  timer_valid,
    input logic                  timer_ready,
    input timer_cmd_t            timer_data,
    input logic                  conn_event_valid,
    input logic                  conn_event_ready,
    input conn_event_t           conn_event_data,
    input logic                  drop_valid,
    input logic                  drop_ready,
    input drop_reason_e          drop_data,
    input logic                  read_valid,
    input logic                  read_ready,
    input fs_read_req_t          read_data,
    input logic                  release_valid,
    input logic                  release_ready,
    input fs_release_t           release_data,
    input logic                  rx_req_valid,
    input logic                  rx_req_ready,
    input logic                  rx_req_write,
    input conn_t                 rx_req_index,
    input tcp_rx_ctx_t           rx_req_data,
    input logic                  tx_req_valid,
    input logic                  tx_req_write,
    input logic                  cfg_req_valid,
    input logic                  cfg_req_write,
    input logic                  rx_rsp_valid,
    input logic                  tx_rsp_valid,
    input logic                  cfg_rsp_valid,
    input logic                  rx_room,
    input logic                  tx_room,
    input logic                  cfg_room,
    input logic                  wait_push,
    input logic                  wait_room,
    input logic            [2:0] in_flight,
    input logic                  side_valid,
    input logic                  side_pop,
    input logic                  dma_rd_req_valid,
    input logic                  dma_rd_req_ready,
    input dma_req_t              dma_rd_req,
    input logic                  dma_wr_req_valid,
    input logic                  dma_wr_req_ready,
    input dma_req_t              dma_wr_req,
    input logic                  dma_wr_data_valid,
    input logic                  dma_wr_data_ready,
    input dma_write_data_t       dma_wr_data,
    input logic                  report_push,
    input logic                  report_room,
    input logic                  extent_push,
    input logic                  extent_room,
    input logic                  job_push,
    input logic                  job_room,
    input logic                  drain_rsp_valid,
    input logic                  drain_rsp_ready,
    input dma_read_data_t        drain_rsp,
    input logic                  drain_status_push,
    input logic                  drain_status_room
);

  localparam int Blocks = SackBlocks;

  seq_t [Blocks-1:0] left_offset;
  seq_t [Blocks-1:0] right_offset;
  seq_t              window;
  logic              blocks_ok;
  logic              blocks_disjoint;
  logic              blocks_cleared;

  // Offsets from rcv_nxt of every block in a context write-back
  always_comb begin
    window = rx_req_data.rcv_adv - rx_req_data.rcv_nxt;
    blocks_ok = 1'b1;
    blocks_disjoint = 1'b1;
    blocks_cleared = 1'b1;
    for (int block = 0; block < Blocks; block++) begin
      left_offset[block]  = rx_req_data.ooo_blocks[block].left - rx_req_data.rcv_nxt;
      right_offset[block] = rx_req_data.ooo_blocks[block].right - rx_req_data.rcv_nxt;
    end
    for (int block = 0; block < Blocks; block++) begin
      if (3'(block) < rx_req_data.ooo_count) begin
        if (left_offset[block] == '0 || left_offset[block][31] ||
            right_offset[block] <= left_offset[block] || right_offset[block] > window) begin
          blocks_ok = 1'b0;
        end
        for (int other = 0; other < Blocks; other++) begin
          if (other != block && 3'(other) < rx_req_data.ooo_count &&
              !(right_offset[block] < left_offset[other] ||
                right_offset[other] < left_offset[block])) begin
            blocks_disjoint = 1'b0;
          end
        end
      end else if (rx_req_data.ooo_blocks[block] != '0) begin
        blocks_cleared = 1'b0;
      end
    end
  end

  // Hold each output message until it is taken
  property held(logic valid, logic ready, logic [1023:0] data);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  assert property (held(chunk_valid, chunk_ready, 1024'(chunk_data)))
  else $error("cw_tcprx: rx_chunk changed before its transfer");
  assert property (held(ack_valid, ack_ready, 1024'(ack_data)))
  else $error("cw_tcprx: ack_fields changed before its transfer");
  assert property (held(event_valid, event_ready, 1024'(event_data)))
  else $error("cw_tcprx: rx_event changed before its transfer");
  assert property (held(timer_valid, timer_ready, 1024'(timer_data)))
  else $error("cw_tcprx: timer_cmd changed before its transfer");
  assert property (held(conn_event_valid, conn_event_ready, 1024'(conn_event_data)))
  else $error("cw_tcprx: event_out changed before its transfer");
  assert property (held(drop_valid, drop_ready, 1024'(drop_data)))
  else $error("cw_tcprx: drop changed before its transfer");
  assert property (held(read_valid, read_ready, 1024'(read_data)))
  else $error("cw_tcprx: fs_read_req changed before its transfer");
  assert property (held(release_valid, release_ready, 1024'(release_data)))
  else $error("cw_tcprx: fs_release changed before its transfer");
  assert property (held(rx_req_valid, rx_req_ready, 1024'({rx_req_write, rx_req_index})))
  else $error("cw_tcprx: receive context request changed before its acceptance");

  // Check chunk framing and frame store reads
  assert property (@(posedge clk) disable iff (!rst_n) chunk_valid && !chunk_data.last |->
      chunk_data.keep == '1)
  else $error("cw_tcprx: partial beat inside a chunk");
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> read_data.len != '0)
  else $error("cw_tcprx: frame store read of zero bytes");

  // Check that the read-only context ports never write
  assert property (@(posedge clk) disable iff (!rst_n) !(tx_req_valid && tx_req_write) &&
      !(cfg_req_valid && cfg_req_write))
  else $error("cw_tcprx: write on a read-only context port");

  // Check that responses and waiting items always find room
  assert property (@(posedge clk) disable iff (!rst_n) (!rx_rsp_valid || rx_room) &&
      (!tx_rsp_valid || tx_room) && (!cfg_rsp_valid || cfg_room))
  else $error("cw_tcprx: context response without room");
  assert property (@(posedge clk) disable iff (!rst_n) wait_push |-> wait_room)
  else $error("cw_tcprx: item queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= 3'd4)
  else $error("cw_tcprx: more than four items in flight");
  assert property (@(posedge clk) disable iff (!rst_n) (segment_ready || command_enter) |->
      in_flight < 3'd3)
  else $error("cw_tcprx: a segment or command took the place kept for a report");
  assert property (@(posedge clk) disable iff (!rst_n) side_pop |-> side_valid)
  else $error("cw_tcprx: segment committed without its ACK side fields");

  // Check that nothing is accepted during reset
  assert property (@(posedge clk) !rst_n |-> !segment_ready && !command_ready)
  else $error("cw_tcprx: input accepted during reset");

  // Check the out-of-order blocks of every context write-back
  property written(logic condition);
    @(posedge clk) disable iff (!rst_n) rx_req_valid && rx_req_write |-> condition;
  endproperty

  assert property (written(rx_req_data.ooo_count <= 3'(Blocks)))
  else $error("cw_tcprx: more than four out-of-order blocks");
  assert property (written(blocks_ok))
  else $error("cw_tcprx: block empty, at or below rcv_nxt, or beyond the window");
  assert property (written(blocks_disjoint))
  else $error("cw_tcprx: blocks overlap or touch");
  assert property (written(blocks_cleared))
  else $error("cw_tcprx: stale block past ooo_count");
  assert property (written(
      !(rx_req_data.state inside {TCP_ESTABLISHED, TCP_CLOSE_WAIT}) ||
      rx_req_data.drain_active || rx_req_data.deliver_ptr == rx_req_data.rcv_nxt
  ))
  else $error("cw_tcprx: delivery pointer behind rcv_nxt without a drain");
  assert property (written(
      !(rx_req_data.state inside {TCP_ESTABLISHED, TCP_CLOSE_WAIT}) ||
      rx_req_data.rcv_adv - rx_req_data.deliver_ptr <= seq_t'(1) << 31
  ))
  else $error("cw_tcprx: right edge behind the delivery pointer");

  // Check the DMA handshakes and the queues that must never overflow
  assert property (held(dma_rd_req_valid, dma_rd_req_ready, 1024'(dma_rd_req)))
  else $error("cw_tcprx: dma_rd request changed before its acceptance");
  assert property (held(dma_wr_req_valid, dma_wr_req_ready, 1024'(dma_wr_req)))
  else $error("cw_tcprx: dma_wr request changed before its acceptance");
  assert property (held(dma_wr_data_valid, dma_wr_data_ready, 1024'(dma_wr_data)))
  else $error("cw_tcprx: dma_wr data changed before its acceptance");
  assert property (@(posedge clk) disable iff (!rst_n) (!dma_rd_req_valid || dma_rd_req.len != '0) &&
      (!dma_wr_req_valid || dma_wr_req.len != '0))
  else $error("cw_tcprx: DMA request of zero bytes");
  assert property (@(posedge clk) disable iff (!rst_n) (!report_push || report_room) &&
      (!extent_push || extent_room) && (!job_push || job_room))
  else $error("cw_tcprx: report, extent or job queue overflow");

  // Check that the unit only sleeps with nothing to send
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> !chunk_valid && !ack_valid &&
      !event_valid && !timer_valid && !conn_event_valid && !drop_valid && !read_valid &&
      !release_valid && !rx_req_valid && in_flight == '0)
  else $error("cw_tcprx: idle with work left");

  // Check that no control is unknown out of reset
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        busy,
        segment_ready,
        command_ready,
        chunk_valid,
        ack_valid,
        event_valid,
        timer_valid,
        conn_event_valid,
        drop_valid,
        read_valid,
        release_valid,
        rx_req_valid,
        tx_req_valid,
        cfg_req_valid,
        in_flight
      }
  ))
  else $error("cw_tcprx: unknown control");

  // Check that the beats of one drain piece agree on error, as dma fails a reassembly burst whole,
  // and that the drain's piece outcomes never overflow
  logic drain_inside_q;
  logic drain_error_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_inside_q <= 1'b0;
      drain_error_q  <= 1'b0;
    end else if (drain_rsp_valid && drain_rsp_ready) begin
      drain_inside_q <= !drain_rsp.last;
      drain_error_q  <= drain_rsp.error;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      drain_rsp_valid && drain_rsp_ready && drain_inside_q |-> drain_rsp.error == drain_error_q)
  else $error("cw_tcprx: a drain piece with and without AXI error");
  assert property (@(posedge clk) disable iff (!rst_n) drain_status_push |-> drain_status_room)
  else $error("cw_tcprx: drain piece outcome with its queue full");
  cover property (@(posedge clk) disable iff (!rst_n)
      drain_rsp_valid && drain_rsp_ready && drain_rsp.error);

endmodule

bind cw_tcprx cw_tcprx_checker u_cw_tcprx_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .busy             (busy),
    .segment_ready    (rx_segment.ready),
    .command_ready    (conn_cmd.ready),
    .command_enter    (command_enter),
    .chunk_valid      (rx_chunk.valid),
    .chunk_ready      (rx_chunk.ready),
    .chunk_data       (rx_chunk.data),
    .ack_valid        (ack_fields.valid),
    .ack_ready        (ack_fields.ready),
    .ack_data         (ack_fields.data),
    .event_valid      (rx_event.valid),
    .event_ready      (rx_event.ready),
    .event_data       (rx_event.data),
    .timer_valid      (timer_cmd.valid),
    .timer_ready      (timer_cmd.ready),
    .timer_data       (timer_cmd.data),
    .conn_event_valid (event_out.valid),
    .conn_event_ready (event_out.ready),
    .conn_event_data  (event_out.data),
    .drop_valid       (drop.valid),
    .drop_ready       (drop.ready),
    .drop_data        (drop.data),
    .read_valid       (fs_read_req.valid),
    .read_ready       (fs_read_req.ready),
    .read_data        (fs_read_req.data),
    .release_valid    (fs_release.valid),
    .release_ready    (fs_release.ready),
    .release_data     (fs_release.data),
    .rx_req_valid     (tcp_rx.req_valid),
    .rx_req_ready     (tcp_rx.req_ready),
    .rx_req_write     (tcp_rx.req_write),
    .rx_req_index     (tcp_rx.req_index),
    .rx_req_data      (tcp_rx.req_data),
    .tx_req_valid     (tcp_tx.req_valid),
    .tx_req_write     (tcp_tx.req_write),
    .cfg_req_valid    (conn_cfg.req_valid),
    .cfg_req_write    (conn_cfg.req_write),
    .rx_rsp_valid     (tcp_rx.rsp_valid),
    .tx_rsp_valid     (tcp_tx.rsp_valid),
    .cfg_rsp_valid    (conn_cfg.rsp_valid),
    .rx_room          (rx_room),
    .tx_room          (tx_room),
    .cfg_room         (cfg_room),
    .wait_push        (wait_push),
    .wait_room        (wait_room),
    .in_flight        (in_flight_q),
    .side_valid       (side_valid),
    .side_pop         (side_pop),
    .dma_rd_req_valid (dma_rd.req_valid),
    .dma_rd_req_ready (dma_rd.req_ready),
    .dma_rd_req       (dma_rd.req),
    .dma_wr_req_valid (dma_wr.req_valid),
    .dma_wr_req_ready (dma_wr.req_ready),
    .dma_wr_req       (dma_wr.req),
    .dma_wr_data_valid(dma_wr.data_valid),
    .dma_wr_data_ready(dma_wr.data_ready),
    .dma_wr_data      (dma_wr.data),
    .report_push      (report_push),
    .report_room      (report_room),
    .extent_push      (commit && decide_result.send_extent && !shed),
    .extent_room      (extent_ready),
    .job_push         (commit && decide_result.send_job && !shed),
    .job_room         (job_room),
    .drain_rsp_valid  (dma_rd.rsp_valid),
    .drain_rsp_ready  (dma_rd.rsp_ready),
    .drain_rsp        (dma_rd.rsp),
    .drain_status_push(u_reassembly.u_drain.take && !u_reassembly.u_drain.in_started_q),
    .drain_status_room(u_reassembly.u_drain.status_room)
);
