// TCP receive unit testbench

module tb_tcprx;
  import cw_pkg::*;

  localparam int Slots = 16;
  localparam int ReportDepthTb = cw_tcprx_pkg::ReportDepth;
  localparam int InFlightTb = 4;
  localparam int SlotBytes = 2048;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic busy;

  always #1 clk = !clk;

  cw_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_level_if #(
      .T(time_base_t)
  ) time_base (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(rx_segment_t)
  ) rx_segment (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(fs_read_req_t)
  ) fs_read_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(fs_read_data_t)
  ) fs_read_data (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(fs_release_t)
  ) fs_release (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(rx_chunk_t)
  ) rx_chunk (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(ack_fields_t)
  ) ack_fields (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(rx_event_t)
  ) rx_event (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(timer_cmd_t)
  ) timer_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(conn_cmd_t)
  ) conn_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(conn_cmd_t)
  ) erl_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(conn_event_t)
  ) event_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(drop_reason_e)
  ) drop (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(tcp_rx_ctx_t),
      .Depth(ConnCount)
  ) tcp_rx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(tcp_tx_ctx_t),
      .Depth(ConnCount)
  ) tcp_tx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(conn_cfg_t),
      .Depth(ConnCount)
  ) conn_cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_dma_rd_if dma_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_dma_wr_if dma_wr (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic [ConnCount-1:0] rx_hold = '0;

  cw_tcprx dut (
      .clk         (clk),
      .free_clk    (clk),
      .rst_n       (rst_n),
      .rx_hold(rx_hold),
      .cfg         (cfg),
      .time_base   (time_base),
      .busy        (busy),
      .rx_segment  (rx_segment),
      .fs_read_req (fs_read_req),
      .fs_read_data(fs_read_data),
      .fs_release  (fs_release),
      .rx_chunk    (rx_chunk),
      .ack_fields  (ack_fields),
      .rx_event    (rx_event),
      .timer_cmd   (timer_cmd),
      .conn_cmd    (conn_cmd),
      .erl_cmd     (erl_cmd),
      .event_out   (event_out),
      .drop        (drop),
      .tcp_rx      (tcp_rx),
      .tcp_tx      (tcp_tx),
      .conn_cfg    (conn_cfg),
      .dma_rd      (dma_rd),
      .dma_wr      (dma_wr)
  );

  // --------------------------------------------------------------------------
  // Settings and counters
  // --------------------------------------------------------------------------
  int unsigned seed;
  int unsigned segments;
  int unsigned ready_percent;
  int unsigned ctx_percent;
  int unsigned ctx_latency;
  int unsigned store_percent;
  int unsigned area_shift;
  int unsigned delack_us;
  string       scenario;
  bit          trace;
  longint      cycle_count;
  int          checked_bytes;
  int          checked_chunks;
  int          checked_acks;
  int          checked_events;
  int          checked_drops;
  int          checked_timers;
  int          checked_conn_events;
  int          checked_contexts;
  int          stops_with_reads;
  int          stopped_drain_bytes;
  int          checked_writes;
  int          stored_segments;
  int          drained_extents;
  int          ooo_drops;
  bit          chunks_stopped;

  localparam addr_t AreaBase = 40'h10_0000_0000;

  task automatic fail(string message);
    $display("[%0t] ERROR: %s", $time, message);
    $fatal(1, "tb_tcprx: %s", message);
  endtask

  function automatic seq_t area();
    return seq_t'(1) << area_shift;
  endfunction

  // Every stream byte is a function of its connection and sequence number, so a
  // retransmission carries the same bytes and any misplaced byte shows
  function automatic logic [7:0] stream_byte(conn_t conn, seq_t seq);
    logic [31:0] mix;
    mix = (seq ^ (seq >> 11) ^ (32'(conn) << 5)) * 32'h9E37_79B1;
    return mix[23:16];
  endfunction

  // --------------------------------------------------------------------------
  // DMA model: writes land in a byte map of DRAM, reads return from it
  // --------------------------------------------------------------------------
  typedef struct {
    addr_t  addr;
    int     len;
    conn_t  conn;
    int     beats;
    int     taken;
    longint due;
    bit     fail;
  } dma_request_t;

  logic            [7:0] dram            [   addr_t];
  dma_request_t          write_requests  [        $];
  dma_write_data_t       write_beats     [        $];
  longint                write_done_due  [        $];
  conn_t                 write_done_conn [        $];
  dma_request_t          read_requests   [        $];
  int                    writes_open     [ConnCount];
  int                    reads_open      [ConnCount];
  bit                    hold_write_done;
  bit                    hold_reads;
  conn_t                 fail_read_conn;
  int                    fail_reads_left;
  int                    failed_reads;
  logic            [7:0] expect_write    [ConnCount] [int unsigned];

  task automatic check_area(addr_t addr, int len, conn_t conn, string kind);
    addr_t first;
    addr_t last;
    first = addr - AreaBase;
    last  = first + addr_t'(len) - 1;
    if (len <= 0) fail($sformatf("%s of %0d bytes", kind, len));
    if ((first >> area_shift) != addr_t'(conn) || (last >> area_shift) != addr_t'(conn)) begin
      fail($sformatf("%s at %0h+%0d leaves the area of connection %0d", kind, addr, len, conn));
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      write_requests.delete();
      write_beats.delete();
      write_done_due.delete();
      write_done_conn.delete();
      read_requests.delete();
      for (int conn = 0; conn < ConnCount; conn++) begin
        writes_open[conn] = 0;
        reads_open[conn]  = 0;
      end
      dma_wr.req_ready  <= 1'b0;
      dma_wr.data_ready <= 1'b0;
      dma_wr.done_valid <= 1'b0;
      dma_rd.req_ready  <= 1'b0;
      dma_rd.rsp_valid  <= 1'b0;
    end else begin
      // Requests
      if (dma_wr.req_valid && dma_wr.req_ready) begin
        dma_request_t request;
        if (dma_wr.req.region != REGION_REASSEMBLY) fail("reassembly write in the wrong region");
        check_area(dma_wr.req.addr, int'(dma_wr.req.len), dma_wr.req.conn, "write");
        request.addr  = dma_wr.req.addr;
        request.len   = int'(dma_wr.req.len);
        request.conn  = dma_wr.req.conn;
        request.beats = (int'(dma_wr.req.addr[3:0]) + request.len + 15) / 16;
        request.taken = 0;
        request.due   = 0;
        write_requests.push_back(request);
        writes_open[request.conn]++;
      end
      if (dma_wr.data_valid && dma_wr.data_ready) write_beats.push_back(dma_wr.data);

      // Match beats to requests, and check strobes against the request bytes
      while (write_requests.size() != 0 && write_beats.size() != 0) begin
        dma_write_data_t beat;
        addr_t           beat_addr;
        beat = write_beats.pop_front();
        beat_addr = {write_requests[0].addr[AxiAddrWidth-1:4], 4'h0} +
            addr_t'(16 * write_requests[0].taken);
        if (beat.last != (write_requests[0].taken == write_requests[0].beats - 1)) begin
          fail("write beat last flag does not match the request length");
        end
        for (int lane = 0; lane < 16; lane++) begin
          addr_t       byte_addr;
          bit          in_range;
          int unsigned offset;
          byte_addr = beat_addr + addr_t'(lane);
          in_range = byte_addr >= write_requests[0].addr &&
              byte_addr < write_requests[0].addr + addr_t'(write_requests[0].len);
          if (beat.strb[lane] != in_range) begin
            fail($sformatf("write strobe of byte %0h is %0b", byte_addr, beat.strb[lane]));
          end
          if (in_range) begin
            offset = int'(byte_addr - AreaBase - (addr_t'(write_requests[0].conn) << area_shift));
            if (!expect_write[write_requests[0].conn].exists(offset)) begin
              fail($sformatf(
                   "connection %0d wrote area offset %0h that it already held or never received",
                   write_requests[0].conn,
                   offset
                   ));
            end
            if (expect_write[write_requests[0].conn][offset] != beat.data[lane*8+:8]) begin
              fail($sformatf(
                   "connection %0d wrote a wrong byte at area offset %0h",
                   write_requests[0].conn,
                   offset
                   ));
            end
            expect_write[write_requests[0].conn].delete(offset);
            dram[byte_addr] = beat.data[lane*8+:8];
            checked_writes++;
          end
        end
        write_requests[0].taken++;
        if (write_requests[0].taken == write_requests[0].beats) begin
          longint due;
          due = cycle_count + longint'($urandom_range(2, 20));
          if (write_done_due.size() != 0 && due < write_done_due[$]) due = write_done_due[$];
          write_done_due.push_back(due);
          write_done_conn.push_back(write_requests[0].conn);
          void'(write_requests.pop_front());
        end
      end

      // Completions in request order
      dma_wr.done_valid <= 1'b0;
      dma_wr.done <= '0;
      if (!hold_write_done && write_done_due.size() != 0 && write_done_due[0] <= cycle_count) begin
        dma_wr.done_valid <= 1'b1;
        writes_open[write_done_conn[0]]--;
        void'(write_done_due.pop_front());
        void'(write_done_conn.pop_front());
      end

      // Reads: beats from the DRAM map after a short latency
      if (dma_rd.req_valid && dma_rd.req_ready) begin
        dma_request_t request;
        if (dma_rd.req.region != REGION_REASSEMBLY) fail("reassembly read in the wrong region");
        check_area(dma_rd.req.addr, int'(dma_rd.req.len), dma_rd.req.conn, "read");
        request.addr  = dma_rd.req.addr;
        request.len   = int'(dma_rd.req.len);
        request.conn  = dma_rd.req.conn;
        request.beats = (int'(dma_rd.req.addr[3:0]) + request.len + 15) / 16;
        request.taken = 0;
        request.due   = cycle_count + longint'($urandom_range(4, 24));
        // Fail a whole read when a case asked for it, as dma fails a reassembly burst
        request.fail  = fail_reads_left != 0 && request.conn == fail_read_conn;
        if (request.fail) begin
          fail_reads_left--;
          failed_reads++;
          $display("[%0t] failing the drain read of connection %0d at %0h, %0d bytes", $time,
                   request.conn, request.addr, request.len);
        end
        read_requests.push_back(request);
        reads_open[request.conn]++;
      end
      if (dma_rd.rsp_valid && dma_rd.rsp_ready) begin
        read_requests[0].taken++;
        if (read_requests[0].taken == read_requests[0].beats) begin
          reads_open[read_requests[0].conn]--;
          void'(read_requests.pop_front());
        end
      end
      if (!dma_rd.rsp_valid || dma_rd.rsp_ready) begin
        dma_rd.rsp_valid <= 1'b0;
        if (!hold_reads && read_requests.size() != 0 && read_requests[0].due <= cycle_count &&
            $urandom_range(
                0, 99
            ) < store_percent) begin
          dma_read_data_t beat;
          addr_t          beat_addr;
          beat = '0;
          beat_addr = {read_requests[0].addr[AxiAddrWidth-1:4], 4'h0} +
              addr_t'(16 * read_requests[0].taken);
          for (int lane = 0; lane < 16; lane++) begin
            addr_t byte_addr;
            byte_addr = beat_addr + addr_t'(lane);
            beat.data[lane*8+:8] = dram.exists(byte_addr) ? dram[byte_addr] : 8'hEE;
          end
          beat.last = read_requests[0].taken == read_requests[0].beats - 1;
          // Poison a failed beat, so any byte of it that reaches the chunk output is caught
          if (read_requests[0].fail) begin
            beat.data  = {16{8'hEE}};
            beat.error = 1'b1;
          end
          dma_rd.rsp_valid <= 1'b1;
          dma_rd.rsp <= beat;
        end
      end
      dma_wr.req_ready  <= $urandom_range(0, 99) < store_percent;
      dma_wr.data_ready <= $urandom_range(0, 99) < store_percent;
      dma_rd.req_ready  <= $urandom_range(0, 99) < store_percent;
    end
  end

  // --------------------------------------------------------------------------
  // Context store model: in-order responses after a few cycles, and a read
  // accepted after a write returns the written data
  // --------------------------------------------------------------------------
  typedef struct {
    tcp_state_e                   state;
    seq_t                         rcv_nxt;
    seq_t                         deliver_ptr;
    seq_t                         rcv_adv;
    logic [2:0]                   ooo_count;
    sack_block_t [SackBlocks-1:0] ooo_blocks;
    logic                         drain_active;
    bit                           report;
    bit                           optional;
  } view_t;

  tcp_rx_ctx_t rx_memory  [ConnCount];
  tcp_tx_ctx_t tx_memory  [ConnCount];
  conn_cfg_t   cfg_memory [ConnCount];
  view_t       expect_view[ConnCount] [$];

  // Drain reports that a stop may leave behind, each a write-back of the stopped view
  int          stale_reports[ConnCount];
  view_t       stale_view   [ConnCount];
  bit          stopped_at_commit[ConnCount];

  typedef struct {
    longint      due;
    tcp_rx_ctx_t data;
  } rx_response_t;
  typedef struct {
    longint      due;
    tcp_tx_ctx_t data;
  } tx_response_t;
  typedef struct {
    longint    due;
    conn_cfg_t data;
  } cfg_response_t;

  rx_response_t  rx_pending [$];
  tx_response_t  tx_pending [$];
  cfg_response_t cfg_pending[$];

  function automatic longint response_due();
    if (ctx_latency != 0) return cycle_count + longint'(ctx_latency);
    return cycle_count + longint'($urandom_range(1, 4));
  endfunction

  // Compare every write-back with the model's view of the same item
  // The window edges of a stopped connection depend on which of its reports came before the stop,
  // and an open sets them again, so they are compared only while the connection is open
  function automatic bit view_matches(view_t view, tcp_rx_ctx_t data);
    return data.state == view.state && data.rcv_nxt == view.rcv_nxt &&
        data.ooo_count == view.ooo_count && data.drain_active == view.drain_active &&
        (!(view.state inside {TCP_ESTABLISHED, TCP_CLOSE_WAIT}) ||
         (data.rcv_adv == view.rcv_adv && data.deliver_ptr == view.deliver_ptr));
  endfunction

  task automatic check_write(conn_t conn, tcp_rx_ctx_t data);
    view_t expected;
    // Pass over the report write-backs that a later stop made optional
    while (expect_view[conn].size() != 0 && expect_view[conn][0].optional &&
           !view_matches(expect_view[conn][0], data)) begin
      void'(expect_view[conn].pop_front());
    end
    // Take a report that was still open at a stop as optional
    if (stale_reports[conn] != 0 && view_matches(stale_view[conn], data) &&
        !(expect_view[conn].size() != 0 && view_matches(expect_view[conn][0], data))) begin
      stale_reports[conn]--;
      return;
    end
    if (expect_view[conn].size() == 0)
      fail($sformatf("unexpected context write of connection %0d", conn));
    expected = expect_view[conn].pop_front();
    if (!view_matches(expected, data)) begin
      fail($sformatf(
           "connection %0d context: state %s rcv_nxt %0h deliver %0h adv %0h blocks %0d drain %0b, expected %s %0h %0h %0h %0d %0b",
           conn,
           data.state.name(),
           data.rcv_nxt,
           data.deliver_ptr,
           data.rcv_adv,
           data.ooo_count,
           data.drain_active,
           expected.state.name(),
           expected.rcv_nxt,
           expected.deliver_ptr,
           expected.rcv_adv,
           expected.ooo_count,
           expected.drain_active
           ));
    end
    for (int block = 0; block < int'(expected.ooo_count); block++) begin
      if (data.ooo_blocks[block] != expected.ooo_blocks[block]) begin
        fail($sformatf(
             "connection %0d SACK block %0d is %0h-%0h, expected %0h-%0h",
             conn,
             block,
             data.ooo_blocks[block].left,
             data.ooo_blocks[block].right,
             expected.ooo_blocks[block].left,
             expected.ooo_blocks[block].right
             ));
      end
    end

    // A connection stops only after its reassembly writes have ended. Its drain reads may still
    // be open, and their bytes must never reach rx_chunk (see the chunk monitor).
    if (!(data.state inside {TCP_ESTABLISHED, TCP_CLOSE_WAIT}) &&
        rx_memory[conn].state inside {TCP_ESTABLISHED, TCP_CLOSE_WAIT}) begin
      if (writes_open[conn] != 0) begin
        fail($sformatf("connection %0d stopped with %0d writes open", conn, writes_open[conn]));
      end
      if (reads_open[conn] != 0) stops_with_reads++;
    end
    checked_contexts++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_pending.delete();
      tx_pending.delete();
      cfg_pending.delete();
      tcp_rx.req_ready   <= 1'b0;
      tcp_tx.req_ready   <= 1'b0;
      conn_cfg.req_ready <= 1'b0;
      tcp_rx.rsp_valid   <= 1'b0;
      tcp_tx.rsp_valid   <= 1'b0;
      conn_cfg.rsp_valid <= 1'b0;
    end else begin
      if (tcp_rx.req_valid && tcp_rx.req_ready) begin
        if (tcp_rx.req_write) begin
          check_write(tcp_rx.req_index, tcp_rx.req_data);
          rx_memory[tcp_rx.req_index] = tcp_rx.req_data;
        end else begin
          rx_pending.push_back('{response_due(), rx_memory[tcp_rx.req_index]});
        end
      end
      if (tcp_tx.req_valid && tcp_tx.req_ready) begin
        if (tcp_tx.req_write) fail("write on the send context port");
        tx_pending.push_back('{response_due(), tx_memory[tcp_tx.req_index]});
      end
      if (conn_cfg.req_valid && conn_cfg.req_ready) begin
        if (conn_cfg.req_write) fail("write on the configuration port");
        cfg_pending.push_back('{response_due(), cfg_memory[conn_cfg.req_index]});
      end
      tcp_rx.req_ready   <= $urandom_range(0, 99) < ctx_percent;
      tcp_tx.req_ready   <= $urandom_range(0, 99) < ctx_percent;
      conn_cfg.req_ready <= $urandom_range(0, 99) < ctx_percent;

      // Return the oldest response once due, keeping order per port
      tcp_rx.rsp_valid   <= 1'b0;
      if (rx_pending.size() != 0 && rx_pending[0].due <= cycle_count) begin
        tcp_rx.rsp_valid <= 1'b1;
        tcp_rx.rsp_data  <= rx_pending[0].data;
        void'(rx_pending.pop_front());
      end
      tcp_tx.rsp_valid <= 1'b0;
      if (tx_pending.size() != 0 && tx_pending[0].due <= cycle_count) begin
        tcp_tx.rsp_valid <= 1'b1;
        tcp_tx.rsp_data  <= tx_pending[0].data;
        void'(tx_pending.pop_front());
      end
      conn_cfg.rsp_valid <= 1'b0;
      if (cfg_pending.size() != 0 && cfg_pending[0].due <= cycle_count) begin
        conn_cfg.rsp_valid <= 1'b1;
        conn_cfg.rsp_data  <= cfg_pending[0].data;
        void'(cfg_pending.pop_front());
      end
    end
  end

  // --------------------------------------------------------------------------
  // Frame store model: one 2 KiB region per outstanding frame
  // --------------------------------------------------------------------------
  logic          [7:0] store          [FrameStoreBytes];
  bit                  slot_busy      [          Slots];
  int                  slot_reads     [          Slots];
  fs_read_data_t       beat_queue     [              $];
  int                  beat_slot      [              $];
  int                  presented_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_queue.delete();
      beat_slot.delete();
      fs_read_data.valid <= 1'b0;
      fs_read_req.ready  <= 1'b0;
      fs_release.ready   <= 1'b0;
    end else begin
      if (fs_read_req.valid && fs_read_req.ready) begin
        int slot;
        int address;
        int remaining;
        slot = int'(fs_read_req.data.addr) / SlotBytes;
        if (!slot_busy[slot]) fail($sformatf("read of a free frame region %0d", slot));
        if (fs_read_req.data.len == 0) fail("read of zero bytes");
        if (int'(fs_read_req.data.addr) + int'(fs_read_req.data.len) > (slot + 1) * SlotBytes) begin
          fail("read beyond its frame");
        end
        slot_reads[slot]++;
        address   = int'(fs_read_req.data.addr);
        remaining = int'(fs_read_req.data.len);
        while (remaining > 0) begin
          fs_read_data_t beat;
          beat = '0;
          for (int lane = 0; lane < 8; lane++) begin
            if (lane < remaining) begin
              beat.data[lane*8+:8] = store[address+lane];
              beat.keep[lane] = 1'b1;
            end
          end
          beat.last = remaining <= 8;
          beat_queue.push_back(beat);
          beat_slot.push_back(slot);
          address += 8;
          remaining -= 8;
        end
      end
      if (fs_release.valid && fs_release.ready) begin
        int slot;
        slot = int'(fs_release.data.frame_id) % Slots;
        if (!slot_busy[slot]) fail($sformatf("frame %0d released twice", fs_release.data.frame_id));
        if (slot_reads[slot] != 0) fail("frame released before its read finished");
        slot_busy[slot] = 1'b0;
      end

      // Return beats in order with random gaps
      if (fs_read_data.valid && fs_read_data.ready && fs_read_data.data.last) begin
        slot_reads[presented_slot]--;
      end
      if (!fs_read_data.valid || fs_read_data.ready) begin
        if (beat_queue.size() != 0 && $urandom_range(0, 99) < store_percent) begin
          fs_read_data.valid <= 1'b1;
          fs_read_data.data  <= beat_queue.pop_front();
          presented_slot = beat_slot.pop_front();
        end else begin
          fs_read_data.valid <= 1'b0;
        end
      end
      fs_read_req.ready <= $urandom_range(0, 99) < ready_percent;
      fs_release.ready  <= $urandom_range(0, 99) < ready_percent;
    end
  end

  // --------------------------------------------------------------------------
  // Reference model of the receiver, from RFC 9293, RFC 7323, RFC 5961, RFC 2018
  // and RFC 5681, with a byte map of the data held above rcv_nxt
  // --------------------------------------------------------------------------
  typedef struct {
    tcp_state_e  state;
    seq_t        rcv_nxt;
    seq_t        deliver_ptr;
    seq_t        rcv_adv;
    logic [31:0] ts_recent;
    int          unacked;
    bit          delack_armed;
    time_us_t    delack_deadline;
    logic [31:0] peer_ts;
    logic [15:0] frames_accepted;
    bit          fin;
    bit          drain;
  } peer_t;

  peer_t        model            [ConnCount];
  seq_t         anchor           [ConnCount];
  bit           held             [ConnCount] [longint];
  sack_block_t  blocks           [ConnCount] [$];
  seq_t         pending_reports  [ConnCount] [$];
  seq_t         deliver_next     [ConnCount];
  bit           chunk_open;
  conn_t        chunk_conn;
  ack_fields_t  expect_ack       [        $];
  rx_event_t    expect_event     [ConnCount] [$];
  drop_reason_e expect_drop      [        $];
  timer_cmd_t   expect_timer     [        $];
  conn_event_t  expect_conn_event[        $];
  time_us_t     now;
  bit           reports_at_once;
  bit           drain_wait       [ConnCount];
  seq_t         drain_stop       [ConnCount];

  // Receive hold: what the model applies, whose reports wait for the hold to drop, and which
  // connections must deliver nothing while held
  bit           hold_model       [ConnCount];
  bit           defer_reports    [ConnCount];
  bit           held_silent      [ConnCount];
  seq_t         extent_stops     [ConnCount] [$];

  function automatic bit lt(logic [31:0] a, logic [31:0] b);
    logic [31:0] difference;
    difference = a - b;
    return difference[31];
  endfunction

  function automatic longint position(conn_t conn, seq_t seq);
    seq_t difference;
    difference = seq - anchor[conn];
    return longint'(difference);
  endfunction

  task automatic expect_flags(conn_t conn, bit ack_now, bit force_ack, bit window_update, bit fin,
                              bit down);
    rx_event_t event_bits;
    if (!(ack_now || force_ack || window_update || fin || down)) return;
    event_bits = '{
        conn: conn,
        ack_now: ack_now,
        force_ack: force_ack,
        window_update: window_update,
        fin_received: fin,
        conn_down: down
    };
    expect_event[conn].push_back(event_bits);
  endtask

  task automatic expect_context(conn_t conn);
    expect_view[conn].push_back(model_view(conn));
  endtask

  // A stop drops the connection's queued extents and issued drain pieces, so the reports still
  // open at the stop may come or not
  task automatic allow_stale_reports(conn_t conn, int count);
    foreach (expect_view[conn][entry]) begin
      if (expect_view[conn][entry].report && !expect_view[conn][entry].optional) begin
        expect_view[conn][entry].optional = 1'b1;
        count++;
      end
    end
    stale_reports[conn] += count;
    stale_view[conn] = model_view(conn);
  endtask

  function automatic view_t model_view(conn_t conn);
    view_t view;
    view.state = model[conn].state;
    view.rcv_nxt = model[conn].rcv_nxt;
    view.deliver_ptr = model[conn].deliver_ptr;
    view.rcv_adv = model[conn].rcv_adv;
    view.ooo_count = 3'(blocks[conn].size());
    view.ooo_blocks = '0;
    for (int block = 0; block < blocks[conn].size(); block++) begin
      view.ooo_blocks[block] = blocks[conn][block];
    end
    view.drain_active = model[conn].drain;
    view.report = 1'b0;
    view.optional = 1'b0;
    return view;
  endfunction

  function automatic void forget_blocks(conn_t conn);
    held[conn].delete();
    blocks[conn].delete();
    pending_reports[conn].delete();
    extent_stops[conn].delete();
    drain_wait[conn] = 1'b0;
  endfunction

  // Runs of held bytes in stream order
  function automatic void held_runs(conn_t conn, ref longint run_start[$], ref longint run_stop[$]);
    longint key;
    run_start.delete();
    run_stop.delete();
    if (held[conn].first(key) == 0) return;
    run_start.push_back(key);
    run_stop.push_back(key + 1);
    while (held[conn].next(
        key
    ) != 0) begin
      if (key == run_stop[$]) begin
        run_stop[$] = key + 1;
      end else begin
        run_start.push_back(key);
        run_stop.push_back(key + 1);
      end
    end
  endfunction

  // Rebuild the block list: the run that holds the newest segment first, the
  // others in their previous order
  task automatic rebuild_blocks(conn_t conn, bit has_newest, seq_t newest);
    longint      run_start[$];
    longint      run_stop [$];
    sack_block_t rebuilt  [$];
    int          used     [$];
    held_runs(conn, run_start, run_stop);
    if (has_newest) begin
      for (int run = 0; run < run_start.size(); run++) begin
        if (position(
                conn, newest
            ) >= run_start[run] && position(
                conn, newest
            ) < run_stop[run]) begin
          rebuilt.push_back('{left: anchor[conn] + seq_t'(run_start[run]),
                            right: anchor[conn] + seq_t'(run_stop[run])});
          used.push_back(run);
        end
      end
    end
    foreach (blocks[conn][block]) begin
      for (int run = 0; run < run_start.size(); run++) begin
        if (position(
                conn, blocks[conn][block].left
            ) >= run_start[run] && position(
                conn, blocks[conn][block].left
            ) < run_stop[run]) begin
          bit seen;
          seen = 1'b0;
          foreach (used[index]) if (used[index] == run) seen = 1'b1;
          if (!seen) begin
            rebuilt.push_back('{left: anchor[conn] + seq_t'(run_start[run]),
                              right: anchor[conn] + seq_t'(run_stop[run])});
            used.push_back(run);
          end
        end
      end
    end
    if (rebuilt.size() != run_start.size()) fail("model lost a run of held bytes");
    blocks[conn] = rebuilt;
  endtask

  // Hold bytes [first, last) and expect the new ones in DRAM
  function automatic int hold_bytes(conn_t conn, seq_t first, seq_t last);
    int added;
    added = 0;
    for (seq_t seq = first; seq != last; seq++) begin
      if (!held[conn].exists(position(conn, seq))) begin
        held[conn][position(conn, seq)] = 1'b1;
        expect_write[conn][int'(seq&(area()-1))] = stream_byte(conn, seq);
        added++;
      end
    end
    return added;
  endfunction

  // Apply the drain report of one extent
  task automatic apply_report(conn_t conn, seq_t stop);
    seq_t right_edge;
    seq_t threshold;
    bit edge_moves;
    bit window_update;
    peer_t peer;
    peer = model[conn];
    peer.deliver_ptr = stop;
    peer.drain = stop != peer.rcv_nxt;
    right_edge = stop + area();
    threshold = (area() / 2 < seq_t'(cfg_memory[conn].mss)) ? area() / 2 :
        seq_t'(cfg_memory[conn].mss);
    edge_moves = (right_edge - peer.rcv_adv) >= threshold;
    window_update = edge_moves && (peer.rcv_adv - peer.rcv_nxt) < threshold;
    if (edge_moves) peer.rcv_adv = right_edge;
    if (window_update) begin
      peer.unacked = 0;
      peer.delack_armed = 1'b0;
    end
    model[conn] = peer;
    expect_flags(conn, window_update, 0, window_update, 0, 0);
    expect_view[conn].push_back(model_view(conn));
    expect_view[conn][$].report = 1'b1;
    drained_extents++;
  endtask

  task automatic release_reports(conn_t conn);
    while (pending_reports[conn].size() != 0) apply_report(conn, pending_reports[conn].pop_front());
  endtask

  // An extent that arrives while the drain queue is full joins the newest waiting extent it
  // continues, and the two are reported once: keep the first reports, fold the rest into the last
  task automatic merge_reports(conn_t conn, int separate);
    seq_t last;
    if (pending_reports[conn].size() <= separate) fail("merge_reports: nothing to fold");
    last = pending_reports[conn][$];
    while (pending_reports[conn].size() > separate) void'(pending_reports[conn].pop_back());
    pending_reports[conn].push_back(last);
  endtask

  task automatic model_command(conn_cmd_t command);
    conn_t conn;
    conn = command.conn;
    case (command.op)
      CONN_OPEN: begin
        model[conn].state = TCP_ESTABLISHED;
        model[conn].rcv_nxt = cfg_memory[conn].irs + 1;
        model[conn].deliver_ptr = model[conn].rcv_nxt;
        model[conn].rcv_adv = model[conn].rcv_nxt + area();
        model[conn].ts_recent = cfg_memory[conn].peer_ts_recent;
        model[conn].unacked = 0;
        model[conn].delack_armed = 1'b0;
        model[conn].delack_deadline = '0;
        model[conn].frames_accepted = '0;
        model[conn].fin = 1'b0;
        model[conn].drain = 1'b0;
        anchor[conn] = model[conn].rcv_nxt;
        deliver_next[conn] = model[conn].rcv_nxt;
        forget_blocks(conn);
      end
      CONN_DROP, CONN_STOP, CONN_CLOSE: begin
        if (model[conn].delack_armed) begin
          expect_timer.push_back('{conn: conn, kind: TIMER_DELACK, arm: 1'b0, delay_us: '0});
        end
        model[conn].delack_armed = 1'b0;
        model[conn].state = (command.op == CONN_CLOSE) ? TCP_CLOSED : TCP_DOWN;
        model[conn].drain = 1'b0;
        held[conn].delete();
        blocks[conn].delete();
        drain_wait[conn] = 1'b0;
      end
      default: begin
      end
    endcase

    // Expect no write-back for CONN_FIN and CONN_UPDATE, which are taken at once and dropped
    if (command.op inside {CONN_FIN, CONN_UPDATE}) return;
    expect_context(conn);

    // A report of the drain may still come, and it then finds the connection stopped and changes
    // nothing
    if (command.op inside {CONN_DROP, CONN_STOP, CONN_CLOSE}) begin
      allow_stale_reports(conn, pending_reports[conn].size());
      pending_reports[conn].delete();
    end
  endtask

  // Predict every message for one segment, in the order the unit handles it
  task automatic model_segment(rx_segment_t segment);
    peer_t       peer;
    conn_cfg_t   config_entry;
    tcp_tx_ctx_t sender;
    conn_t       conn;
    seq_t        window;
    int          segment_len;
    int          offset;
    bit          acceptable;
    int          skip;
    int          available;
    int          deliver;
    bit          fin_ok;
    int          advance_by;
    seq_t        right_edge;
    seq_t        threshold;
    bit          edge_moves;
    bit          window_update;
    int          count;
    bit          ack_now;
    bit          touched;
    bit          stored;
    int          blocks_before;
    ack_fields_t fields;
    seq_t        old_nxt;
    seq_t        stop;
    int          ignored_reports;
    bit          reset_down;
    bit          hold_applies;

    ignored_reports = 0;
    reset_down = 1'b0;
    conn = segment.conn;
    hold_applies = hold_model[conn] && segment.payload_len != 0;
    peer = model[conn];
    config_entry = cfg_memory[conn];
    sender = tx_memory[conn];

    begin : classify
      if (!(peer.state inside {TCP_ESTABLISHED, TCP_CLOSE_WAIT})) begin
        expect_drop.push_back(DROP_OUT_OF_WINDOW);
        disable classify;
      end

      // RFC 7323 section 3.2 and the PAWS test of section 5.3
      if (config_entry.ts_enabled && !segment.flags.rst) begin
        if (!segment.ts_present) begin
          expect_drop.push_back(DROP_PAWS);
          disable classify;
        end
        if (lt(segment.ts_val, peer.ts_recent)) begin
          expect_flags(conn, 0, 1, 0, 0, 0);
          expect_drop.push_back(DROP_PAWS);
          disable classify;
        end
      end

      // Acceptability test of RFC 9293 section 3.10.7.4
      window = peer.rcv_adv - peer.rcv_nxt;
      segment_len = int'(segment.payload_len) + int'(segment.flags.syn) + int'(segment.flags.fin);
      offset = int'(signed'(segment.seq - peer.rcv_nxt));
      if (segment_len == 0) begin
        acceptable = (window == 0) ? (offset == 0) :
            (offset >= 0 && longint'(offset) < longint'(window));
      end else begin
        acceptable = window != 0 && ((offset >= 0 && longint'(offset) < longint'(window)) ||
                                     (offset + segment_len - 1 >= 0 &&
                                      longint'(offset) + longint'(segment_len) - 1 < longint'(window)));
      end
      // A SYN gets a challenge ACK wherever it lies, RFC 5961 section 4.2
      if (!acceptable) begin
        if (!segment.flags.rst) expect_flags(conn, 0, 1, 0, 0, 0);
        if (!segment.flags.rst && segment.flags.syn) disable classify;
        expect_drop.push_back(DROP_OUT_OF_WINDOW);
        disable classify;
      end

      // RST and SYN in the window, RFC 5961 sections 3 and 4
      if (segment.flags.rst) begin
        if (offset == 0) begin
          expect_flags(conn, 0, 0, 0, 0, 1);
          expect_conn_event.push_back('{conn: conn, kind: EVT_PEER_RST});
          if (peer.delack_armed) begin
            expect_timer.push_back('{conn: conn, kind: TIMER_DELACK, arm: 1'b0, delay_us: '0});
          end
          peer.delack_armed = 1'b0;
          peer.state = TCP_DOWN;
          peer.drain = 1'b0;
          ignored_reports = pending_reports[conn].size();
          reset_down = 1'b1;
          forget_blocks(conn);
        end else begin
          expect_flags(conn, 0, 1, 0, 0, 0);
        end
        disable classify;
      end
      if (segment.flags.syn) begin
        expect_flags(conn, 0, 1, 0, 0, 0);
        disable classify;
      end
      if (!segment.flags.ack) begin
        expect_drop.push_back(DROP_BAD_HEADER);
        disable classify;
      end
      if (lt(sender.snd_max, segment.ack)) begin
        expect_flags(conn, 0, 1, 0, 0, 0);
        expect_drop.push_back(DROP_OUT_OF_WINDOW);
        disable classify;
      end

      // Accepted: pass the ACK fields on
      fields = '0;
      fields.conn = conn;
      fields.seq = segment.seq;
      fields.ack = segment.ack;
      fields.window_scaled = 32'(segment.window) << config_entry.snd_wscale;
      fields.flags = segment.flags;
      fields.ts_present = segment.ts_present && config_entry.ts_enabled;
      fields.ts_ecr = segment.ts_ecr;
      if (config_entry.sack_enabled) begin
        fields.sack_count = segment.sack_count;
        fields.sack = segment.sack;
      end
      fields.payload_len = segment.payload_len;
      expect_ack.push_back(fields);
      peer.frames_accepted = peer.frames_accepted + 16'd1;

      if (config_entry.ts_enabled && segment.ts_present && !lt(
              segment.ts_val, peer.ts_recent
          ) && !lt(
              sender.last_ack_sent, segment.seq
          )) begin
        peer.ts_recent = segment.ts_val;
      end

      // Out of order: hold the new bytes unless a fifth block would be needed
      if (offset > 0) begin
        if (segment.payload_len != 0 || segment.flags.fin) expect_flags(conn, 0, 1, 0, 0, 0);
        if (peer.state == TCP_ESTABLISHED && segment.payload_len != 0 &&
            longint'(offset) < longint'(window)) begin
          stop = segment.seq + seq_t'(segment.payload_len);
          if (longint'(offset) + longint'(segment.payload_len) > longint'(window))
            stop = peer.rcv_adv;
          begin : store_ahead
            bit           saved       [longint];
            longint       run_start   [$];
            longint       run_stop    [$];
            logic   [7:0] writes_saved[int unsigned];
            saved = held[conn];
            writes_saved = expect_write[conn];
            void'(hold_bytes(conn, segment.seq, stop));
            held_runs(conn, run_start, run_stop);
            if (run_start.size() > SackBlocks) begin
              held[conn] = saved;
              expect_write[conn] = writes_saved;
              expect_drop.push_back(DROP_OOO_LIMIT);
              ooo_drops++;
            end else begin
              rebuild_blocks(conn, 1'b1, segment.seq);
              stored_segments++;
            end
          end
        end
        disable classify;
      end
      if (peer.state != TCP_ESTABLISHED) disable classify;

      // Trim to rcv_nxt and to the window
      skip = -offset;
      available = int'(segment.payload_len) - skip;
      blocks_before = blocks[conn].size();
      if (longint'(available) > longint'(window)) begin
        deliver = int'(window);
        fin_ok  = 1'b0;
      end else begin
        deliver = available;
        fin_ok  = segment.flags.fin && longint'(available) < longint'(window);
      end
      if (deliver < 0) deliver = 0;
      stop = peer.rcv_nxt + seq_t'(deliver);

      // A segment that reaches a block, arrives while a drain runs or carries payload of a held
      // connection goes to DRAM
      touched = 1'b0;
      foreach (blocks[conn][block]) begin
        if (deliver > 0 && position(conn, blocks[conn][block].left) <= position(conn, stop)) begin
          touched = 1'b1;
        end
      end
      stored = deliver > 0 && (touched || peer.drain || hold_applies);
      if (blocks_before != 0 || peer.drain || hold_applies) fin_ok = 1'b0;
      old_nxt = peer.rcv_nxt;
      window_update = 1'b0;
      if (stored) begin
        void'(hold_bytes(conn, peer.rcv_nxt, stop));
        while (held[conn].exists(
            position(conn, peer.rcv_nxt)
        )) begin
          held[conn].delete(position(conn, peer.rcv_nxt));
          peer.rcv_nxt++;
        end
        rebuild_blocks(conn, 1'b0, '0);
        peer.drain = 1'b1;
        pending_reports[conn].push_back(peer.rcv_nxt);
        extent_stops[conn].push_back(peer.rcv_nxt);
        drain_wait[conn] = 1'b1;
        drain_stop[conn] = peer.rcv_nxt;
        stored_segments++;
      end else begin
        advance_by = deliver + int'(fin_ok);
        peer.rcv_nxt = peer.rcv_nxt + seq_t'(advance_by);
        peer.deliver_ptr = peer.deliver_ptr + seq_t'(advance_by);

        // Receiver silly window avoidance, RFC 9293 section 3.8.6.2.2
        right_edge = peer.deliver_ptr + area();
        threshold = (area() / 2 < seq_t'(config_entry.mss)) ? area() / 2 : seq_t'(config_entry.mss);
        edge_moves = (right_edge - peer.rcv_adv) >= threshold;
        window_update = edge_moves && (window - seq_t'(advance_by)) < threshold;
        if (edge_moves) peer.rcv_adv = right_edge;
      end

      // Every second full-sized segment, a FIN, a window update and a segment that
      // fills a gap are acknowledged at once
      count = ((sender.last_ack_sent == old_nxt) ? 0 : peer.unacked) +
          int'(16'(segment.payload_len) >= config_entry.mss);
      ack_now = fin_ok || window_update || (deliver > 0 && (count >= 2 || blocks_before != 0));
      expect_flags(conn, ack_now, 0, window_update, fin_ok, 0);
      if (fin_ok) begin
        peer.state = TCP_CLOSE_WAIT;
        peer.fin   = 1'b1;
        expect_conn_event.push_back('{conn: conn, kind: EVT_PEER_FIN});
      end
      if (ack_now) begin
        peer.unacked = 0;
        peer.delack_armed = 1'b0;
      end else if (deliver > 0) begin
        peer.unacked = (count > 3) ? 3 : count;
        if (!(peer.delack_armed && lt(now, peer.delack_deadline))) begin
          expect_timer.push_back('{conn: conn, kind: TIMER_DELACK, arm: 1'b1,
                                 delay_us: time_us_t'(delack_us)});
          peer.delack_armed = 1'b1;
          peer.delack_deadline = now + delack_us;
        end
      end
    end
    model[conn] = peer;
    expect_context(conn);
    if (reset_down) allow_stale_reports(conn, ignored_reports);
    if (reports_at_once && !defer_reports[conn]) release_reports(conn_t'(conn));
  endtask

  // --------------------------------------------------------------------------
  // Drivers for segments and commands, one assignment a cycle
  // --------------------------------------------------------------------------
  rx_segment_t segment_queue[$];
  // The stops of erl share the command entry with firmware and are not driven here
  assign erl_cmd.valid = 1'b0;
  assign erl_cmd.data = '0;

  conn_cmd_t   command_queue[$];
  longint      accept_cycles[$];
  longint      ack_cycles[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_segment.valid <= 1'b0;
      conn_cmd.valid   <= 1'b0;
    end else begin
      if (rx_segment.valid && rx_segment.ready) begin
        void'(segment_queue.pop_front());
        accept_cycles.push_back(cycle_count);
      end
      if (conn_cmd.valid && conn_cmd.ready) void'(command_queue.pop_front());
      rx_segment.valid <= segment_queue.size() != 0;
      if (segment_queue.size() != 0) rx_segment.data <= segment_queue[0];
      conn_cmd.valid <= command_queue.size() != 0;
      if (command_queue.size() != 0) conn_cmd.data <= command_queue[0];
    end
  end

  // --------------------------------------------------------------------------
  // Output monitors with random backpressure
  // --------------------------------------------------------------------------
  longint drain_first_cycle;
  longint drain_last_cycle;
  int     drain_bytes;
  bit     measure_drain;

  always @(posedge clk) begin
    cycle_count++;
    if (!rst_n) begin
      chunk_open = 1'b0;
      rx_chunk.ready <= 1'b0;
      ack_fields.ready <= 1'b0;
      rx_event.ready <= 1'b0;
      timer_cmd.ready <= 1'b0;
      event_out.ready <= 1'b0;
      drop.ready <= 1'b0;
    end else begin
      // Follow the state each commit writes, so a stop counts from the cycle it commits
      if (dut.commit && dut.decide_result.write_context) begin
        stopped_at_commit[dut.decide_result.conn] = !(dut.decide_result.rx_context.state inside
            {TCP_ESTABLISHED, TCP_CLOSE_WAIT});
      end

      // Each connection's bytes must continue its own stream exactly
      if (rx_chunk.valid && rx_chunk.ready) begin
        conn_t conn;
        conn = rx_chunk.data.conn;
        // No drain byte of a connection may leave once its stop has committed
        if (dut.u_deliver.pick_drain && stopped_at_commit[conn]) begin
          stopped_drain_bytes++;
          fail($sformatf("connection %0d drain bytes on rx_chunk after its stop", conn));
        end
        if (chunk_open == rx_chunk.data.first) fail("chunk first flag wrong");
        if (held_silent[conn]) fail($sformatf("connection %0d delivered bytes while held", conn));
        if (chunk_open && conn != chunk_conn) fail("chunks of two connections interleaved");
        if (!rx_chunk.data.last && rx_chunk.data.keep != '1) fail("partial beat inside a chunk");
        for (int lane = 0; lane < 8; lane++) begin
          if (rx_chunk.data.keep[lane]) begin
            if (rx_chunk.data.data[lane*8+:8] != stream_byte(conn, deliver_next[conn])) begin
              fail($sformatf(
                   "connection %0d byte %0h delivered wrong or out of order",
                   conn,
                   deliver_next[conn]
                   ));
            end
            if (!lt(deliver_next[conn], model[conn].rcv_nxt)) begin
              fail($sformatf(
                   "connection %0d delivered byte %0h beyond rcv_nxt", conn, deliver_next[conn]));
            end
            deliver_next[conn]++;
            checked_bytes++;
            if (measure_drain) begin
              if (drain_bytes == 0) drain_first_cycle = cycle_count;
              drain_last_cycle = cycle_count;
              drain_bytes++;
            end
          end
        end
        chunk_open = !rx_chunk.data.last;
        chunk_conn = conn;
        if (rx_chunk.data.last) checked_chunks++;
      end
      if (ack_fields.valid && ack_fields.ready) begin
        ack_cycles.push_back(cycle_count);
        if (expect_ack.size() == 0) fail("unexpected ACK fields");
        if (ack_fields.data != expect_ack[0]) begin
          fail($sformatf(
               "ACK fields conn %0d seq %0h ack %0h len %0d, expected conn %0d seq %0h ack %0h len %0d",
               ack_fields.data.conn,
               ack_fields.data.seq,
               ack_fields.data.ack,
               ack_fields.data.payload_len,
               expect_ack[0].conn,
               expect_ack[0].seq,
               expect_ack[0].ack,
               expect_ack[0].payload_len
               ));
        end
        void'(expect_ack.pop_front());
        checked_acks++;
      end
      if (rx_event.valid && rx_event.ready) begin
        conn_t conn;
        conn = rx_event.data.conn;
        if (expect_event[conn].size() == 0) fail($sformatf("unexpected event %p", rx_event.data));
        if (rx_event.data != expect_event[conn][0]) begin
          fail($sformatf("event %p, expected %p", rx_event.data, expect_event[conn][0]));
        end
        void'(expect_event[conn].pop_front());
        checked_events++;
      end
      if (drop.valid && drop.ready) begin
        if (expect_drop.size() == 0) fail($sformatf("unexpected drop %s", drop.data.name()));
        if (drop.data != expect_drop[0]) begin
          fail($sformatf("drop %s, expected %s", drop.data.name(), expect_drop[0].name()));
        end
        void'(expect_drop.pop_front());
        checked_drops++;
      end
      if (timer_cmd.valid && timer_cmd.ready) begin
        if (expect_timer.size() == 0)
          fail($sformatf("unexpected timer command %p", timer_cmd.data));
        if (timer_cmd.data != expect_timer[0]) begin
          fail($sformatf("timer command %p, expected %p", timer_cmd.data, expect_timer[0]));
        end
        void'(expect_timer.pop_front());
        checked_timers++;
      end
      if (event_out.valid && event_out.ready) begin
        if (expect_conn_event.size() == 0) fail("unexpected connection event");
        if (event_out.data != expect_conn_event[0]) begin
          fail($sformatf("connection event %p, expected %p", event_out.data, expect_conn_event[0]));
        end
        void'(expect_conn_event.pop_front());
        checked_conn_events++;
      end
      rx_chunk.ready <= !chunks_stopped && $urandom_range(0, 99) < ready_percent;
      ack_fields.ready <= $urandom_range(0, 99) < ready_percent;
      rx_event.ready <= $urandom_range(0, 99) < ready_percent;
      timer_cmd.ready <= $urandom_range(0, 99) < ready_percent;
      event_out.ready <= $urandom_range(0, 99) < ready_percent;
      drop.ready <= $urandom_range(0, 99) < ready_percent;
    end
  end

  assign time_base.data.now_us = now;
  assign time_base.data.ts_now = now >> 10;

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  int unsigned next_frame;
  int unsigned conns;

  function automatic int required_views(conn_t conn);
    int count;
    count = 0;
    foreach (expect_view[conn][entry]) if (!expect_view[conn][entry].optional) count++;
    return count;
  endfunction

  function automatic bit all_expected_empty();
    bit empty;
    empty = expect_ack.size() == 0 && expect_drop.size() == 0 && expect_timer.size() == 0 &&
        expect_conn_event.size() == 0 && segment_queue.size() == 0 && command_queue.size() == 0;
    for (int conn = 0; conn < ConnCount; conn++) begin
      if (expect_event[conn].size() != 0 || required_views(conn_t'(conn)) != 0) empty = 1'b0;
    end
    return empty;
  endfunction

  // A connection counts as draining from a hole fill until its drain has been
  // delivered and reported, so the model can apply the report right away
  function automatic bit draining(conn_t conn);
    if (!drain_wait[conn]) return 1'b0;
    if (lt(deliver_next[conn], drain_stop[conn]) || rx_memory[conn].drain_active) return 1'b1;
    drain_wait[conn] = 1'b0;
    return 1'b0;
  endfunction

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (!(all_expected_empty() && actions.size() == 0 && !busy && beat_queue.size() == 0 &&
             !fs_read_data.valid &&
             write_requests.size() == 0 && write_done_due.size() == 0 &&
             read_requests.size() == 0)) begin
      @(posedge clk);
      guard++;
      if (guard > 40000) begin
        fail($sformatf(
             "unit never drained: acks %0d drops %0d timers %0d segments %0d busy %0b",
             expect_ack.size(),
             expect_drop.size(),
             expect_timer.size(),
             segment_queue.size(),
             busy
             ));
      end
    end
    check_settled();
  endtask

  // With nothing left to do, every byte below rcv_nxt has been delivered and
  // every new byte written once
  task automatic check_settled();
    for (int conn = 0; conn < conns; conn++) begin
      seq_t data_end;
      data_end = model[conn].rcv_nxt - seq_t'(model[conn].fin);
      if (model[conn].state inside {TCP_ESTABLISHED, TCP_CLOSE_WAIT} && deliver_next[conn] != data_end) begin
        fail(
            $sformatf(
            "connection %0d delivered up to %0h, rcv_nxt is %0h", conn, deliver_next[conn], data_end
            ));
      end
      if (expect_write[conn].size() != 0) begin
        fail($sformatf(
             "connection %0d left %0d received bytes unwritten", conn, expect_write[conn].size()));
      end
      if (pending_reports[conn].size() != 0) fail("model holds drain reports at idle");
    end
  endtask

  // Every segment and command passes one process that models and queues it, so
  // the model is elaborated once
  typedef struct {
    bit          command;
    conn_cmd_t   conn_command;
    rx_segment_t segment;
  } action_t;

  action_t actions[$];

  initial begin
    forever begin
      @(posedge clk);
      while (actions.size() != 0) begin
        if (actions[0].command) begin
          // Keep program order across the two input channels
          while (segment_queue.size() != 0) @(posedge clk);
          model_command(actions[0].conn_command);
          command_queue.push_back(actions[0].conn_command);
        end else begin
          place_segment(actions[0].segment);
        end
        void'(actions.pop_front());
      end
    end
  end

  task automatic submit(action_t action, bit wait_done);
    actions.push_back(action);
    if (wait_done) while (actions.size() != 0) @(posedge clk);
  endtask

  task automatic send_command(conn_op_e op, conn_t conn);
    action_t action;
    action = '{command: 1'b1, conn_command: '{op: op, conn: conn}, segment: '0};
    submit(action, 1'b1);
    while (command_queue.size() != 0) @(posedge clk);
  endtask

  // Offer a command at once, beside the segments already queued
  task automatic offer_command(conn_op_e op, conn_t conn);
    conn_cmd_t command;
    command = '{op: op, conn: conn};
    model_command(command);
    command_queue.push_back(command);
  endtask

  // Fail unless every offered command is taken within the given cycles
  task automatic expect_commands_taken(int cycles, string step);
    int guard;
    guard = 0;
    while (command_queue.size() != 0) begin
      @(posedge clk);
      guard++;
      if (guard > cycles) begin
        fail($sformatf("%s: %s of connection %0d not taken in %0d cycles", step,
                       command_queue[0].op.name(), command_queue[0].conn, cycles));
      end
    end
    $display("[%0t] %s: commands taken after %0d cycles", $time, step, guard);
  endtask

  task automatic send_segment(rx_segment_t segment, bit wait_done = 1'b1);
    action_t action;
    action = '{command: 1'b0, conn_command: '0, segment: segment};
    submit(action, wait_done);
  endtask

  task automatic configure(int conn, seq_t irs);
    conn_cfg_t entry;
    entry = '0;
    entry.irs = irs;
    entry.iss = $urandom();
    entry.peer_ts_recent = $urandom_range(1000, 100000);
    entry.mss = 16'($urandom_range(200, 1460));
    entry.snd_wscale = 4'($urandom_range(0, 7));
    entry.rcv_wscale = 4'($urandom_range(0, 7));
    entry.ts_enabled = conn % 3 != 2;
    entry.sack_enabled = conn % 2 == 0;
    entry.valid = 1'b1;
    cfg_memory[conn] = entry;
    tx_memory[conn] = '0;
    tx_memory[conn].snd_max = entry.iss + 1 + $urandom_range(0, 100000);
    tx_memory[conn].last_ack_sent = entry.irs + 1;
    model[conn].peer_ts = entry.peer_ts_recent;
  endtask

  task automatic setup_connections(bit near_wrap);
    for (int conn = 0; conn < conns; conn++) begin
      configure(conn, near_wrap ? 32'hFFFF_F000 + $urandom_range(0, 4000) : $urandom());
      send_command(CONN_OPEN, conn_t'(conn));
    end
    wait_idle();
  endtask

  // Queue one segment with its payload in a free frame region
  task automatic place_segment(rx_segment_t segment);
    int slot;
    int length;
    length = int'(segment.payload_len);

    // The model applies a drain report at once, so nothing of the connection may overtake it
    if (reports_at_once && !defer_reports[segment.conn]) begin
      while (draining(segment.conn)) @(posedge clk);
    end

    // Send a cut frame with the next id unreserved, so a release of it fails as a double release.
    // It is judged without data, and its ACK fields carry the length as sent.
    if (cut_frames) begin
      rx_segment_t judged;
      int          waiting;
      segment.frame_id = 9'(next_frame);
      segment.in_store = 1'b0;
      segment.payload_addr = fs_addr_t'($urandom());
      judged = segment;
      judged.payload_len = '0;
      waiting = expect_ack.size();
      model_segment(judged);
      if (expect_ack.size() > waiting) expect_ack[$].payload_len = segment.payload_len;
      segment_queue.push_back(segment);
      return;
    end
    while (1) begin
      slot = int'(next_frame % Slots);
      if (!slot_busy[slot]) break;
      @(posedge clk);
    end
    slot_busy[slot] = 1'b1;
    segment.frame_id = 9'(next_frame);
    segment.in_store = 1'b1;
    next_frame = (next_frame + 1) % 512;
    segment.payload_addr = fs_addr_t'(slot * SlotBytes + $urandom_range(0, SlotBytes - 1 - length));
    for (int index = 0; index < length; index++) begin
      store[int'(segment.payload_addr)+index] =
          stream_byte(segment.conn, segment.seq + seq_t'(index));
    end
    model_segment(segment);
    if (trace) begin
      $display("[%0t] segment conn %0d seq %0h len %0d flags %b: rcv_nxt %0h, %0d blocks", $time,
               segment.conn, segment.seq, segment.payload_len, segment.flags,
               model[segment.conn].rcv_nxt, blocks[segment.conn].size());
    end
    segment_queue.push_back(segment);
  endtask

  function automatic rx_segment_t plain_segment(int conn, seq_t seq, int length);
    rx_segment_t segment;
    segment = '0;
    segment.conn = conn_t'(conn);
    segment.seq = seq;
    segment.ack = tx_memory[conn].snd_max - $urandom_range(0, 3000);
    segment.flags.ack = 1'b1;
    segment.window = 16'($urandom());
    segment.ts_present = cfg_memory[conn].ts_enabled;
    model[conn].peer_ts = model[conn].peer_ts + $urandom_range(0, 2);
    segment.ts_val = model[conn].peer_ts;
    segment.ts_ecr = $urandom();
    segment.payload_len = frame_len_t'(length);
    return segment;
  endfunction

  // Build one segment of a random kind and queue it with its prediction
  task automatic random_segment();
    rx_segment_t segment;
    int          conn;
    int          kind;
    int          length;
    int          tries;
    peer_t       peer;

    // Segments of a draining connection wait until its drain has been reported
    tries = 0;
    do begin
      conn = $urandom_range(0, conns - 1);
      tries++;
      if (tries > conns * 4) begin
        @(posedge clk);
        tries = 0;
      end
    end while (draining(
        conn_t'(conn)
    ));

    peer   = model[conn];
    kind   = $urandom_range(0, 99);
    length = $urandom_range(1, int'(cfg_memory[conn].mss));
    if ($urandom_range(0, 9) == 0) length = int'(cfg_memory[conn].mss);
    if ($urandom_range(0, 9) == 0) length = $urandom_range(32'(cfg_memory[conn].mss), 2000);
    segment = plain_segment(conn, peer.rcv_nxt, length);
    segment.ts_present = cfg_memory[conn].ts_enabled || $urandom_range(0, 3) == 0;
    segment.sack_count = 3'($urandom_range(0, 4));
    for (int block = 0; block < SackBlocks; block++) begin
      segment.sack[block] = '{left: $urandom(), right: $urandom()};
    end

    if (kind < 26) begin
      // in order
    end else if (kind < 31) begin
      segment.seq = peer.rcv_nxt - $urandom_range(1, length);
    end else if (kind < 34) begin
      segment.seq = peer.rcv_nxt - length - $urandom_range(0, 500);
    end else if (kind < 46) begin
      segment.seq = peer.rcv_nxt + $urandom_range(1, 3000);
    end else if (kind < 54) begin
      // next to or over a held block
      if (blocks[conn].size() != 0) begin
        sack_block_t block;
        block = blocks[conn][$urandom_range(0, blocks[conn].size()-1)];
        case ($urandom_range(
            0, 3
        ))
          0: segment.seq = block.right + $urandom_range(0, 200);
          1: segment.seq = block.left - seq_t'(length) - $urandom_range(0, 200) + 200;
          2: segment.seq = block.left + $urandom_range(0, 100);
          default: segment.seq = block.left - $urandom_range(1, 300);
        endcase
        if (!lt(peer.rcv_nxt, segment.seq)) segment.seq = peer.rcv_nxt + 1;
      end else begin
        segment.seq = peer.rcv_nxt + $urandom_range(1, 1000);
      end
    end else if (kind < 60) begin
      // fill the first hole, sometimes past it
      if (blocks[conn].size() != 0) begin
        seq_t lowest;
        lowest = blocks[conn][0].left;
        foreach (blocks[conn][block])
        if (lt(blocks[conn][block].left, lowest)) lowest = blocks[conn][block].left;
        length = int'(lowest - peer.rcv_nxt) + $urandom_range(0, 300);
        if (length > 2000) length = 2000;
      end
    end else if (kind < 62) begin
      segment.seq = peer.rcv_adv + $urandom_range(0, 3000);
    end else if (kind < 66) begin
      segment.seq = peer.rcv_adv - $urandom_range(1, length);
    end else if (kind < 70) begin
      length = 0;
    end else if (kind < 73) begin
      segment.seq = peer.rcv_nxt - 1;
      length = $urandom_range(0, 1);
    end else if (kind < 75) begin
      segment.flags.rst = 1'b1;
      length = 0;
    end else if (kind < 77) begin
      segment.flags.rst = 1'b1;
      segment.seq = peer.rcv_nxt + $urandom_range(1, 2000);
      length = 0;
    end else if (kind < 79) begin
      segment.flags.rst = 1'b1;
      segment.seq = peer.rcv_nxt - $urandom_range(1, 2000);
      length = 0;
    end else if (kind < 81) begin
      segment.flags.syn = 1'b1;
      if ($urandom_range(0, 1) == 0) begin
        segment.seq = peer.rcv_nxt + $urandom_range(0, 100);
      end else begin
        segment.seq = peer.rcv_nxt - 32'h2000_0000 + $urandom_range(0, 100);
      end
    end else if (kind < 84) begin
      segment.ts_val = model[conn].peer_ts - $urandom_range(1, 1000);
    end else if (kind < 86) begin
      segment.ts_present = 1'b0;
    end else if (kind < 88) begin
      segment.flags.ack = 1'b0;
    end else if (kind < 91) begin
      segment.ack = tx_memory[conn].snd_max + $urandom_range(1, 1000);
    end else if (kind < 94) begin
      segment.flags.fin = 1'b1;
      if ($urandom_range(0, 1) == 0) segment.seq = peer.rcv_nxt + $urandom_range(1, 500);
    end
    segment.payload_len = frame_len_t'(length);
    send_segment(segment);
  endtask

  // Change time and the send context only while the unit is idle
  task automatic between_batches();
    wait_idle();
    now = now + time_us_t'($urandom_range(0, 3 * delack_us / 2));
    for (int conn = 0; conn < conns; conn++) begin
      if ($urandom_range(0, 1) == 0) tx_memory[conn].last_ack_sent = model[conn].rcv_nxt;
      tx_memory[conn].snd_max = tx_memory[conn].snd_max + $urandom_range(0, 2000);
      if (model[conn].state != TCP_ESTABLISHED && $urandom_range(0, 3) == 0) begin
        send_command(CONN_OPEN, conn_t'(conn));
      end
    end
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    segment_queue.delete();
    command_queue.delete();
    hold_reads = 1'b0;
    hold_write_done = 1'b0;
    repeat (4) @(posedge clk);
    expect_ack.delete();
    expect_drop.delete();
    expect_timer.delete();
    expect_conn_event.delete();
    for (int conn = 0; conn < ConnCount; conn++) begin
      expect_event[conn].delete();
      expect_view[conn].delete();
      stale_reports[conn] = 0;
      stopped_at_commit[conn] = 1'b1;
      expect_write[conn].delete();
      forget_blocks(conn_t'(conn));
      rx_memory[conn]   = '0;
      model[conn].state = TCP_CLOSED;
      model[conn].fin   = 1'b0;
      model[conn].drain = 1'b0;
      hold_model[conn] = 1'b0;
      defer_reports[conn] = 1'b0;
      held_silent[conn] = 1'b0;
    end
    rx_hold <= '0;
    for (int slot = 0; slot < Slots; slot++) begin
      slot_busy[slot]  = 1'b0;
      slot_reads[slot] = 0;
    end
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Directed cases, each ending with every hole filled and drained
  // --------------------------------------------------------------------------
  seq_t base;

  // Note when every report place is held by an open extent while a stored fill waits at commit
  // with the pipeline full, the state in which reports must still be able to enter
  bit report_places_full;
  bit cut_frames;

  always @(posedge clk) begin
    if (rst_n && int'(dut.u_reassembly.extents_open_q) == ReportDepthTb && dut.decide_valid &&
        dut.decide_result.send_extent && int'(dut.in_flight_q) >= InFlightTb - 1) begin
      report_places_full <= 1'b1;
    end
  end

  // Wait until a command has written its state back, failing after the bound
  localparam int StopBound = 2000;

  task automatic wait_state(int conn, tcp_state_e state, int cycles, string step);
    int guard;
    guard = 0;
    while (command_queue.size() != 0 || rx_memory[conn].state != state) begin
      @(posedge clk);
      guard++;
      if (guard > cycles) begin
        fail($sformatf("%s: connection %0d not %s after %0d cycles", step, conn, state.name(),
                       cycles));
        return;
      end
    end
    $display("[%0t] %s: done after %0d cycles", $time, step, guard);
  endtask

  task automatic at(int conn, int offset, int length, bit fin = 1'b0);
    rx_segment_t segment;
    segment = plain_segment(conn, base + seq_t'(offset), length);
    segment.flags.fin = fin;
    send_segment(segment);
  endtask

  task automatic expect_block_count(int conn, int count, string step);
    if (blocks[conn].size() != count) begin
      fail($sformatf(
           "%s: model holds %0d blocks, the case needs %0d", step, blocks[conn].size(), count));
    end
  endtask

  // Fill from rcv_nxt up to the end of the highest block
  task automatic fill_all(int conn);
    while (blocks[conn].size() != 0) begin
      seq_t lowest;
      lowest = blocks[conn][0].left;
      foreach (blocks[conn][block])
      if (lt(blocks[conn][block].left, lowest)) lowest = blocks[conn][block].left;
      send_segment(plain_segment(conn, model[conn].rcv_nxt, int'(lowest - model[conn].rcv_nxt)));
    end
    wait_idle();
  endtask

  // --------------------------------------------------------------------------
  // Receive hold: a connection's hold changes only with none of its items in the unit, so the
  // model knows the path of every segment
  // --------------------------------------------------------------------------
  int     extent_waits;
  int     late_issues;
  int     hold_watch_cycles;
  bit     hold_watch;
  int     hold_changes;
  longint hold_since       [ConnCount];

  always @(posedge clk) begin
    if (rst_n && dut.decide_valid && dut.decide_result.send_extent && !dut.extent_ready) begin
      extent_waits++;
    end
    if (hold_watch) begin
      hold_watch_cycles++;
      if (hold_watch_cycles > 3 && dut.u_reassembly.u_drain.issue) late_issues++;
    end
  end

  task automatic wait_committed(int conn);
    int guard;
    guard = 0;
    while (required_views(conn_t'(conn)) != 0) begin
      @(posedge clk);
      guard++;
      if (guard > 40000) fail($sformatf("connection %0d never committed its segments", conn));
    end
  endtask

  // Wait for the bytes already taken to come out, so a held connection must stay silent
  task automatic raise_hold(int conn);
    wait_committed(conn);
    while (draining(conn_t'(conn)) ||
           deliver_next[conn] != model[conn].deliver_ptr - seq_t'(model[conn].fin)) begin
      @(posedge clk);
    end
    hold_model[conn] = 1'b1;
    defer_reports[conn] = 1'b1;
    held_silent[conn] = 1'b1;
    hold_since[conn] = cycle_count;
    rx_hold[conn] <= 1'b1;
    hold_changes++;
    @(posedge clk);
  endtask

  // Queue the reports of the extents stored during the hold before the drain can send them
  task automatic drop_hold(int conn);
    wait_committed(conn);
    release_reports(conn_t'(conn));
    hold_model[conn] = 1'b0;
    defer_reports[conn] = 1'b0;
    held_silent[conn] = 1'b0;
    rx_hold[conn] <= 1'b0;
    hold_changes++;
    @(posedge clk);
  endtask

  // Extents that may still be open: stored runs whose report has not been written back
  function automatic int open_extents();
    int count;
    count = 0;
    for (int conn = 0; conn < int'(conns); conn++) begin
      while (extent_stops[conn].size() != 0 &&
             !lt(rx_memory[conn].deliver_ptr, extent_stops[conn][0])) begin
        void'(extent_stops[conn].pop_front());
      end
      count += extent_stops[conn].size();
    end
    return count;
  endfunction

  // One segment that is accepted whatever the window: in order, overlapping a retransmission,
  // ahead of rcv_nxt or filling the first hole. Near the last report place only segments that
  // open no extent are sent, so no extent joins another and each is reported alone.
  task automatic hold_segment(int conn);
    rx_segment_t segment;
    peer_t       peer;
    seq_t        window;
    int          length;
    int          kind;
    peer   = model[conn];
    window = peer.rcv_adv - peer.rcv_nxt;
    length = $urandom_range(2, int'(cfg_memory[conn].mss));
    kind   = $urandom_range(0, 99);
    if (open_extents() >= ReportDepthTb - 1) kind = 70;
    if (kind >= 62 && (blocks[conn].size() >= SackBlocks || window < 2)) kind = 99;
    segment = plain_segment(conn, peer.rcv_nxt, length);
    if (kind < 45) begin
      // in order
    end else if (kind < 55) begin
      int skip;
      skip = $urandom_range(1, length - 1);
      // Keep the end inside the window, or the segment is not acceptable
      if (longint'(length) - longint'(skip) <= longint'(window)) segment.seq = peer.rcv_nxt - seq_t'(skip);
    end else if (kind < 62) begin
      if (blocks[conn].size() != 0) begin
        seq_t lowest;
        lowest = blocks[conn][0].left;
        foreach (blocks[conn][block])
        if (lt(blocks[conn][block].left, lowest)) lowest = blocks[conn][block].left;
        length = int'(lowest - peer.rcv_nxt) + $urandom_range(0, 300);
        if (length > 2000) length = 2000;
      end
    end else if (kind < 99) begin
      segment.seq = peer.rcv_nxt + $urandom_range(1, (window > 3000) ? 3000 : int'(window) - 1);
    end else begin
      length = 0;
    end
    if (window == 0 || (kind < 62 && int'(segment.seq - peer.rcv_nxt) + length <= 0)) length = 0;
    if (length == 0) segment.seq = peer.rcv_nxt;
    segment.payload_len = frame_len_t'(length);
    send_segment(segment);
  endtask

  task automatic run_directed();
    base = model[0].rcv_nxt;
    case (scenario)
      "new_block": begin
        at(0, 1000, 100);
        expect_block_count(0, 1, "new block");
        at(0, 3000, 200);
        expect_block_count(0, 2, "second block");
        wait_idle();
      end
      "extend": begin
        at(0, 1000, 100);
        at(0, 1100, 100);
        at(0, 900, 100);
        at(0, 1150, 150);
        at(0, 850, 100);
        expect_block_count(0, 1, "extend both edges");
        wait_idle();
      end
      "bridge": begin
        at(0, 1000, 100);
        at(0, 1300, 100);
        at(0, 1600, 100);
        at(0, 1100, 200);
        expect_block_count(0, 2, "bridge two");
        at(0, 1390, 220);
        expect_block_count(0, 1, "bridge with overlap");
        at(0, 2000, 50);
        at(0, 2100, 50);
        at(0, 2200, 50);
        at(0, 1950, 400);
        expect_block_count(0, 2, "bridge three");
        wait_idle();
      end
      "cover": begin
        at(0, 1000, 50);
        at(0, 1100, 50);
        at(0, 1200, 50);
        at(0, 1300, 50);
        at(0, 950, 450);
        expect_block_count(0, 1, "cover four");
        at(0, 2000, 10);
        at(0, 2020, 10);
        at(0, 2040, 10);
        at(0, 2005, 40);
        expect_block_count(0, 2, "cover three");
        wait_idle();
      end
      "duplicate": begin
        at(0, 1000, 200);
        at(0, 2000, 100);
        at(0, 1050, 100);
        at(0, 1000, 200);
        at(0, 2000, 100);
        at(0, 1100, 10);
        expect_block_count(0, 2, "duplicates");
        wait_idle();
      end
      "close": begin
        at(0, 1000, 100);
        at(0, 3000, 100);
        at(0, 0, 400);
        at(0, 400, 600);
        expect_block_count(0, 1, "first hole closed");
        at(0, 1100, 1900);
        expect_block_count(0, 0, "last hole closed");
        wait_idle();
        at(0, 3100, 100);
        at(0, 3150, 300);
        wait_idle();
      end
      "fifth": begin
        at(0, 1000, 100);
        at(0, 2000, 100);
        at(0, 3000, 100);
        at(0, 4000, 100);
        at(0, 5000, 100);
        at(0, 500, 100);
        expect_block_count(0, 4, "fifth block dropped");
        at(0, 4100, 100);
        at(0, 1900, 100);
        expect_block_count(0, 4, "extended while full");
        at(0, 1100, 800);
        expect_block_count(0, 3, "bridged while full");
        at(0, 5000, 100);
        expect_block_count(0, 4, "room again");
        wait_idle();
        if (ooo_drops != 2)
          fail($sformatf("%0d segments dropped for a fifth block, expected 2", ooo_drops));
      end
      "wrap": begin
        for (int step = 0; step < 12; step++) begin
          base = model[0].rcv_nxt;
          at(0, 700, 300);
          at(0, 1200, 500);
          at(0, 300, 500);
          at(0, 0, 300);
          at(0, 1000, 200);
          wait_idle();
        end
      end
      "fin_holes": begin
        at(0, 1000, 100);
        at(0, 0, 200, 1'b1);
        at(0, 1100, 0, 1'b1);
        at(0, 1100, 50, 1'b1);
        expect_block_count(0, 1, "FIN with a hole");
        if (model[0].fin) fail("model accepted a FIN above a hole");
        fill_all(0);
        base = model[0].rcv_nxt;
        at(0, 0, 20, 1'b1);
        if (!model[0].fin) fail("model refused the FIN after the holes closed");
      end
      "cut_ack": begin
        rx_segment_t segment;
        int          taken;

        // Cut frames of connection 0 in order, ahead and beside a block
        at(0, 3000, 100);
        wait_idle();
        taken = int'(model[0].frames_accepted);
        cut_frames = 1'b1;
        for (int step = 0; step < 8; step++) begin
          segment = plain_segment(0, model[0].rcv_nxt + seq_t'(step % 4 == 3 ? 1000 : 0),
                                  step % 3 == 0 ? 0 : 100 * step);
          if (step % 2 == 1) begin
            segment.sack_count = 3'd1;
            segment.sack[0] = '{left: segment.ack - 3000, right: segment.ack - 2000};
          end
          send_segment(segment);
        end
        wait_idle();
        if (int'(model[0].frames_accepted) != taken + 8) fail("cut frames not all accepted");
        $display("[%0t] %0d ACKs of cut frames taken, no frame released", $time,
                 int'(model[0].frames_accepted) - taken);

        // Stored data continues the stream
        cut_frames = 1'b0;
        at(0, 0, 200);
        wait_idle();

        // Take the RST of a cut frame
        cut_frames = 1'b1;
        segment = plain_segment(0, model[0].rcv_nxt, 0);
        segment.flags.rst = 1'b1;
        send_segment(segment);
        wait_idle();
        cut_frames = 1'b0;
        if (rx_memory[0].state == TCP_ESTABLISHED) fail("RST of a cut frame not taken");
        send_command(CONN_OPEN, 0);
        base = model[0].rcv_nxt;
        at(0, 0, 100);
      end
      "rst_holes": begin
        rx_segment_t segment;
        at(0, 1000, 100);
        at(0, 2000, 100);
        wait_idle();
        segment = plain_segment(0, model[0].rcv_nxt, 0);
        segment.flags.rst = 1'b1;
        send_segment(segment);
        wait_idle();
        if (rx_memory[0].ooo_count != 0) fail("blocks left after RST");
        send_command(CONN_OPEN, 0);
        base = model[0].rcv_nxt;
        at(0, 500, 100);
      end
      "drop_busy": begin
        hold_write_done = 1'b1;
        at(0, 1000, 300);
        repeat (200) @(posedge clk);
        send_command(CONN_DROP, 0);
        repeat (300) @(posedge clk);
        if (rx_memory[0].state != TCP_ESTABLISHED) fail("connection dropped with a write open");
        hold_write_done = 1'b0;
        wait_idle();
        send_command(CONN_OPEN, 0);
        reports_at_once = 1'b0;
        base = model[0].rcv_nxt;
        at(0, 1000, 300);
        wait_idle();
        hold_reads = 1'b1;
        at(0, 0, 1000);
        repeat (200) @(posedge clk);
        send_command(CONN_STOP, 0);
        wait_state(0, TCP_DOWN, StopBound, "stop of connection 0 with its drain reads held");
        if (reads_open[0] == 0) fail("no drain read of connection 0 was open at its stop");
        hold_reads = 1'b0;
        wait_idle();
        reports_at_once = 1'b1;
        send_command(CONN_OPEN, 0);

        // The new opening delivers its own bytes behind the dropped pieces
        base = model[0].rcv_nxt;
        at(0, 700, 300);
        at(0, 0, 700);
        wait_idle();
        if (deliver_next[0] != base + 1000) fail("connection 0 lost bytes after its new open");
      end
      "reset_drain": begin
        at(0, 1000, 300);
        at(1, 1000, 300);
        wait_idle();
        hold_reads = 1'b1;
        reports_at_once = 1'b0;
        at(0, 0, 1000);
        hold_write_done = 1'b1;
        base = model[1].rcv_nxt;
        at(1, 2000, 300);
        repeat (300) @(posedge clk);
        $display("[%0t] reset with a drain and a write open", $time);
        apply_reset();
        reports_at_once = 1'b1;
        setup_connections(1'b0);
        base = model[0].rcv_nxt;
        at(0, 1000, 300);
        at(0, 0, 1000);
        wait_idle();
      end
      "behind_drain": begin
        reports_at_once = 1'b0;
        at(0, 1000, 500);
        at(0, 2000, 100);
        wait_idle();
        hold_reads = 1'b1;
        at(0, 0, 1000);
        // Let the first extent start, so the four behind it fit the queue and none is folded
        while (read_requests.size() == 0) @(posedge clk);
        at(0, 1500, 300);
        at(0, 1800, 200);
        at(0, 2100, 400);
        at(0, 2600, 100);
        at(0, 2500, 100, 1'b1);
        if (model[0].fin) fail("model accepted a FIN behind a drain");
        // Deliver 150 segments of other connections while the extents wait, enough
        // to wrap a job number kept in eight bits past its sign
        for (int round = 0; round < 50; round++) begin
          for (int conn = 1; conn < int'(conns); conn++) begin
            send_segment(plain_segment(conn, model[conn].rcv_nxt, 40));
          end
        end
        repeat (400) @(posedge clk);
        hold_reads = 1'b0;
        release_reports(0);
        wait_idle();
        reports_at_once = 1'b1;
      end
      "drain_merge": begin
        reports_at_once = 1'b0;
        at(0, 1000, 500);
        at(0, 2000, 100);
        wait_idle();
        // Hold the write completions, so the first extent cannot start and eight fill the queue
        hold_reads = 1'b1;
        hold_write_done = 1'b1;
        at(0, 0, 1000);
        at(0, 1500, 300);
        at(0, 1800, 200);
        at(0, 2100, 400);
        for (int step = 0; step < 4; step++) at(0, 2500 + 100 * step, 100);
        // These two continue the eighth, which waits behind the head, and join it
        at(0, 2900, 200);
        at(0, 3100, 300);
        // Another connection keeps flowing while the queue is full
        for (int round = 0; round < 10; round++) begin
          send_segment(plain_segment(1, model[1].rcv_nxt, 40));
        end
        merge_reports(0, 7);
        repeat (300) @(posedge clk);
        hold_write_done = 1'b0;
        hold_reads = 1'b0;
        release_reports(0);
        wait_idle();
        reports_at_once = 1'b1;
      end
      "drain_error": begin
        seq_t start0;
        seq_t start1;
        int   guard;
        start0 = model[0].rcv_nxt;
        start1 = model[1].rcv_nxt;
        send_segment(plain_segment(0, start0 + 1000, 300));
        send_segment(plain_segment(1, start1 + 1000, 300));
        wait_idle();

        // Hold both drains, then fail the first read of connection 0's extent
        reports_at_once = 1'b0;
        hold_reads = 1'b1;
        fail_read_conn = 0;
        fail_reads_left = 1;
        // Each fill is stored and drained from DRAM with the block behind it, as one extent
        send_segment(plain_segment(0, start0, 1000));
        send_segment(plain_segment(1, start1, 1000));
        repeat (100) @(posedge clk);

        // Connection 0's extent is never reported, connection 1's is
        pending_reports[0].delete();
        release_reports(1);
        hold_reads = 1'b0;
        guard = 0;
        while (deliver_next[1] != start1 + 1300 || read_requests.size() != 0) begin
          @(posedge clk);
          guard++;
          if (guard > 20000) fail("connection 1 did not drain behind the failed read");
        end
        repeat (300) @(posedge clk);
        if (failed_reads != 1)
          fail($sformatf("%0d drain reads failed, the case needs 1", failed_reads));
        if (deliver_next[0] != start0) begin
          fail($sformatf(
               "connection 0 delivered %0d bytes of the extent whose drain read failed",
               deliver_next[0] - start0
               ));
        end
        if (!rx_memory[0].drain_active) fail("connection 0 reported a drain whose read failed");
        $display("[%0t] no byte of the failed extent was delivered, connection 1 drained", $time);

        // Firmware stops the connection on the error report from dma
        send_command(CONN_STOP, 0);
        wait_idle();
      end
      "report_wait": begin
        int guard;
        for (int conn = 0; conn < int'(conns); conn++) begin
          base = model[conn].rcv_nxt;
          at(conn, 1, 1);
        end
        wait_idle();

        // Hold the drain reads, so the fills leave their two-byte extents open until every report
        // place is taken and the later fills wait at commit. Each extent is one drain piece.
        reports_at_once = 1'b0;
        hold_reads = 1'b1;
        report_places_full = 1'b0;
        for (int conn = 0; conn < int'(conns); conn++) begin
          send_segment(plain_segment(conn, model[conn].rcv_nxt, 1), 1'b0);
        end
        while (actions.size() != 0) @(posedge clk);
        guard = 0;
        while (!report_places_full) begin
          @(posedge clk);
          guard++;
          if (guard > 4000) fail("the fills never took every report place");
        end
        repeat (200) @(posedge clk);
        $display("[%0t] every report place taken, %0d segments still waiting, releasing the reads",
                 $time, segment_queue.size());

        // Each connection has one extent, so its report follows its fill
        hold_reads = 1'b0;
        for (int conn = 0; conn < int'(conns); conn++) release_reports(conn_t'(conn));
        wait_idle();
        reports_at_once = 1'b1;
      end
      "hold_steer": begin
        seq_t delivered;
        seq_t advertised;
        int   sent;
        raise_hold(0);
        delivered  = model[0].deliver_ptr;
        advertised = model[0].rcv_adv;
        sent = 0;
        for (int step = 0; step < 12; step++) begin
          int length;
          length = $urandom_range(100, int'(cfg_memory[0].mss));
          send_segment(plain_segment(0, model[0].rcv_nxt, length));
          send_segment(plain_segment(1, model[1].rcv_nxt, 60));
          sent += length;
        end
        wait_committed(0);
        repeat (300) @(posedge clk);
        $display("[%0t] held: rcv_nxt %0h, deliver_ptr %0h, window %0d, %0d extents", $time,
                 rx_memory[0].rcv_nxt, rx_memory[0].deliver_ptr,
                 rx_memory[0].rcv_adv - rx_memory[0].rcv_nxt, pending_reports[0].size());
        if (rx_memory[0].deliver_ptr != delivered || deliver_next[0] != delivered)
          fail("held connection delivered bytes");
        if (rx_memory[0].rcv_nxt != delivered + seq_t'(sent)) fail("held bytes not taken in");
        if (rx_memory[0].rcv_adv != advertised) fail("right edge moved during the hold");
        if (!rx_memory[0].drain_active) fail("held connection without drain_active");
        // The first seven extents keep their reports, and the rest join the eighth
        merge_reports(0, ReportDepthTb - 1);
        drop_hold(0);
        wait_idle();
        if (rx_memory[0].deliver_ptr != rx_memory[0].rcv_nxt) fail("drain did not catch up");
        $display("[%0t] %0d held bytes delivered after the hold", $time, deliver_next[0] - delivered);

        // A stop of another connection commits without waiting for the held extents
        raise_hold(0);
        for (int step = 0; step < 3; step++) at(0, int'(model[0].rcv_nxt - base), 300);
        wait_committed(0);
        repeat (100) @(posedge clk);
        if (deliver_next[0] != model[0].deliver_ptr) fail("held connection delivered bytes");
        send_command(CONN_STOP, 1);
        wait_state(1, TCP_DOWN, StopBound, "stop of connection 1 beside held extents");
        if (deliver_next[0] != model[0].deliver_ptr) fail("the stop drained the held connection");
        drop_hold(0);
        wait_idle();
        if (deliver_next[0] != model[0].rcv_nxt) fail("held extents not delivered after the hold");
        send_command(CONN_OPEN, 1);
      end
      "hold_mid_drain": begin
        seq_t start;
        seq_t at_rise;
        seq_t at_end;
        seq_t settled;
        start = model[0].rcv_nxt;
        for (int step = 1; step <= 6; step++) at(0, 1400 * step, 1400);
        wait_idle();
        at(0, 0, 1400);
        while (deliver_next[0] - start < 512) @(posedge clk);
        rx_hold[0] <= 1'b1;
        hold_watch_cycles = 0;
        hold_watch = 1'b1;
        at_rise = deliver_next[0];
        for (int step = 0; step < 20; step++) send_segment(plain_segment(1, model[1].rcv_nxt, 100));
        repeat (600) @(posedge clk);
        settled = deliver_next[0];
        repeat (600) @(posedge clk);
        at_end = deliver_next[0];
        hold_watch = 1'b0;
        $display("[%0t] %0d bytes before the hold, %0d after it, %0d left, %0d pieces issued late",
                 $time, at_rise - start, at_end - at_rise, start + 9800 - at_end, late_issues);
        if (late_issues != 0) fail("drain issued pieces of a held connection");
        if (at_end != settled) fail("held connection kept delivering");
        if (at_end - at_rise > 5 * 256) fail("more than the issued pieces arrived during the hold");
        if (at_end == start + 9800) fail("the extent finished before the hold took effect");

        // A hold that lasts lets one piece through every 16,384 cycles
        repeat (40000) @(posedge clk);
        $display("[%0t] %0d bytes let through in 40,000 held cycles", $time, deliver_next[0] - at_end);
        if (deliver_next[0] == at_end) fail("a lasting hold let no piece through");
        if (deliver_next[0] - at_end > 3 * 256) fail("a lasting hold let more than three pieces through");
        rx_hold[0] <= 1'b0;
        wait_idle();
        if (deliver_next[0] != start + 9800) fail("held extent not delivered after the hold");
      end
      "hold_eight": begin
        for (int conn = 0; conn < 8; conn++) raise_hold(conn);
        extent_waits = 0;
        for (int conn = 0; conn < 8; conn++) begin
          send_segment(plain_segment(conn, model[conn].rcv_nxt, 100), 1'b0);
        end
        for (int round = 0; round < 3; round++) begin
          for (int conn = 0; conn < 10; conn++) begin
            send_segment(plain_segment(conn, model[conn].rcv_nxt, 100 + 50 * round), 1'b0);
          end
        end
        while (actions.size() != 0) @(posedge clk);
        for (int conn = 0; conn < 10; conn++) wait_committed(conn);
        $display("[%0t] eight connections held with %0d extents open, %0d cycles of extent waits",
                 $time, dut.u_reassembly.extents_open_q, extent_waits);
        if (extent_waits != 0) fail("a segment waited for an extent place");
        if (int'(dut.u_reassembly.extents_open_q) != 8) fail("held extents not all open");
        for (int conn = 0; conn < 8; conn++) begin
          merge_reports(conn_t'(conn), 0);
          drop_hold(conn);
        end
        wait_idle();
      end
      "hold_random": begin
        int rounds;
        for (int conn = 0; conn < int'(conns); conn++) begin
          if ($urandom_range(0, 1) == 0) raise_hold(conn);
        end
        rounds = 0;
        for (int count = 0; count < int'(segments); count++) begin
          int conn;
          int tries;
          tries = 0;
          do begin
            conn = $urandom_range(0, conns - 1);
            tries++;
          end while (!defer_reports[conn] && draining(conn_t'(conn)) && tries < 20);
          if (tries < 20) hold_segment(conn);
          // Drop a hold well before the drain lets a piece through anyway
          for (int held = 0; held < int'(conns); held++) begin
            if (hold_model[held] && cycle_count - hold_since[held] > 8000) drop_hold(held);
          end
          if ($urandom_range(0, 9) == 0 || tries >= 20) begin
            conn = $urandom_range(0, conns - 1);
            if (hold_model[conn]) drop_hold(conn);
            else if (!draining(conn_t'(conn))) raise_hold(conn);
          end
          if ($urandom_range(0, 99) == 0) begin
            for (int held = 0; held < int'(conns); held++) if (hold_model[held]) drop_hold(held);
            between_batches();
            rounds++;
          end
        end
        for (int conn = 0; conn < int'(conns); conn++) if (hold_model[conn]) drop_hold(conn);
        wait_idle();
        $display("[%0t] %0d hold changes, %0d idle points, %0d extents drained, %0d drops",
                 $time, hold_changes, rounds, drained_extents, checked_drops);
        if (checked_drops != 0) fail("a drop counter moved");
        if (hold_changes < 20) fail("too few hold changes");
      end
      "open_stalled", "update_stalled": begin
        bit open_case;
        int waiting;
        open_case = scenario == "open_stalled";

        // Stop rx_chunk for good with an extent of connection 0 queued behind its in-order bytes
        at(0, 1000, 300);
        wait_idle();
        chunks_stopped = 1'b1;
        at(0, 0, 1000);
        repeat (300) @(posedge clk);
        if (dut.u_reassembly.u_drain.idle) fail("the drain went idle with rx_chunk stopped");

        // Put an item in front that waits at commit for good, an open of a new connection or a
        // stop of connection 1
        if (open_case) begin
          configure(conns, $urandom());
          offer_command(CONN_OPEN, conn_t'(conns));
        end else begin
          offer_command(CONN_STOP, 1);
        end
        expect_commands_taken(1000, "first command");

        // Fill the entry with segments without payload of the other connections
        for (int round = 0; round < 4; round++) begin
          for (int conn = 2; conn < int'(conns); conn++) begin
            send_segment(plain_segment(conn, model[conn].rcv_nxt, 0), 1'b0);
          end
        end
        while (actions.size() != 0) @(posedge clk);
        repeat (100) @(posedge clk);
        waiting = segment_queue.size();
        $display("[%0t] %0d segments wait at the entry, rx_chunk stopped", $time, waiting);

        // Firmware waits for these while the receive path waits for firmware. Behind the stop, an
        // open fills the command register first, and the dropped commands must pass it.
        if (!open_case) begin
          configure(conns, $urandom());
          offer_command(CONN_OPEN, conn_t'(conns));
        end
        offer_command(CONN_UPDATE, 2);
        offer_command(CONN_FIN, 3);
        offer_command(CONN_UPDATE, 1);
        expect_commands_taken(1000, "commands behind the stalled item");

        // Neither an open of a closed connection nor a stop of another connection waits for the
        // drain of connection 0
        repeat (1000) @(posedge clk);
        if (segment_queue.size() != 0) fail("segments still wait behind the first command");
        if (rx_memory[conns].state != TCP_ESTABLISHED) fail("the open did not commit");
        if (!open_case && rx_memory[1].state != TCP_DOWN) begin
          fail("the stop of connection 1 waited for the drain of connection 0");
        end

        // Restart rx_chunk, and every byte and context must come out as modeled
        chunks_stopped = 1'b0;
        wait_idle();
        if (!open_case && rx_memory[1].state != TCP_DOWN) fail("the stop never committed");
        if (rx_memory[conns].state != TCP_ESTABLISHED) fail("the open never committed");
        if (!open_case) begin
          send_command(CONN_OPEN, 1);
        end
      end
      "stop_stalled": begin
        // Queue an extent of connection 0 and one of connection 1 behind it, with rx_chunk stopped
        at(0, 2000, 600);
        send_segment(plain_segment(1, model[1].rcv_nxt + 1000, 300));
        wait_idle();
        chunks_stopped = 1'b1;
        at(0, 0, 2000);
        send_segment(plain_segment(1, model[1].rcv_nxt, 1000));
        repeat (300) @(posedge clk);
        if (dut.u_reassembly.u_drain.idle) fail("the drain went idle with rx_chunk stopped");
        if (deliver_next[0] != base) fail("connection 0 delivered with rx_chunk stopped");

        // Stop connection 1, open it again and stop connection 0, each within the bound
        offer_command(CONN_STOP, 1);
        wait_state(1, TCP_DOWN, StopBound, "stop of connection 1 behind the drain of connection 0");
        configure(1, $urandom());
        offer_command(CONN_OPEN, 1);
        wait_state(1, TCP_ESTABLISHED, StopBound, "open of connection 1 after its stop");
        offer_command(CONN_STOP, 0);
        wait_state(0, TCP_DOWN, StopBound, "stop of connection 0 in mid-drain");
        if (stops_with_reads == 0) fail("connection 0 stopped with no drain read open");

        // Open connection 0 again and queue a new extent behind the dropped pieces, and send
        // connection 1 data on the direct path
        configure(0, $urandom());
        send_command(CONN_OPEN, 0);
        base = model[0].rcv_nxt;
        at(0, 700, 300);
        at(0, 0, 700);
        send_segment(plain_segment(1, model[1].rcv_nxt, 500));
        repeat (300) @(posedge clk);

        // Restart rx_chunk: only the bytes of the new openings come out
        chunks_stopped = 1'b0;
        wait_idle();
        $display("[%0t] %0d stops with drain reads open, connection 0 delivered %0d new bytes",
                 $time, stops_with_reads, deliver_next[0] - base);
        if (deliver_next[0] != base + 1000) fail("connection 0 lost bytes after its new open");
      end
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase
    fill_all(0);
    fill_all(1);
  endtask

  // --------------------------------------------------------------------------
  // Rate: segments accepted back to back, the budget is 8 cycles a segment
  // --------------------------------------------------------------------------
  task automatic measure(string name, bit ahead, bit one_conn, int count);
    real    interval;
    seq_t   next_seq[ConnCount];
    longint first;
    for (int conn = 0; conn < int'(conns); conn++) begin
      next_seq[conn] = model[conn].rcv_nxt + (ahead ? 32'd2000 : 32'd0);
    end
    wait_idle();
    accept_cycles.delete();
    for (int index = 0; index < count; index++) begin
      int conn;
      conn = one_conn ? 0 : index % int'(conns);
      send_segment(plain_segment(conn, next_seq[conn], 8), 1'b0);
      next_seq[conn] = next_seq[conn] + 8;
    end
    while (actions.size() != 0) @(posedge clk);
    wait_idle();
    if (accept_cycles.size() != count) fail("rate run lost segments");
    first = accept_cycles[0];
    interval = real'(accept_cycles[count-1] - first) / real'(count - 1);
    $display("tb_tcprx: rate %s: %0d segments, one every %0.2f cycles", name, count, interval);
    if (interval > 8.0)
      fail($sformatf("%s takes %0.2f cycles a segment, the budget is 8", name, interval));
    for (int conn = 0; conn < int'(conns); conn++) fill_all(conn);
  endtask

  // Report how long a lone in-order segment takes from its take to its commit. Its ACK fields
  // leave the queue one cycle after the commit.
  task automatic measure_latency();
    seq_t seq;
    wait_idle();
    accept_cycles.delete();
    ack_cycles.delete();
    seq = model[0].rcv_nxt;
    send_segment(plain_segment(0, seq, 8), 1'b0);
    while (actions.size() != 0) @(posedge clk);
    wait_idle();
    if (accept_cycles.size() != 1 || ack_cycles.size() != 1) fail("latency run lost its segment");
    $display("tb_tcprx: a lone in-order segment commits %0d cycles after its take",
             ack_cycles[0] - accept_cycles[0] - 1);
    fill_all(0);
  endtask

  task automatic run_rate();
    real rate;
    measure_latency();
    measure("in-order, 8 connections", 1'b0, 1'b0, 160);
    measure("in-order, one connection", 1'b0, 1'b1, 160);
    measure("out-of-order, 8 connections", 1'b1, 1'b0, 160);
    measure("out-of-order, one connection", 1'b1, 1'b1, 160);

    // Drain 16 KiB that a hole fill releases
    base = model[0].rcv_nxt;
    for (int index = 1; index <= 11; index++) at(0, index * 1460, 1460);
    wait_idle();
    drain_bytes   = 0;
    measure_drain = 1'b1;
    at(0, 0, 1460);
    wait_idle();
    measure_drain = 1'b0;
    rate = real'(drain_bytes) / real'(drain_last_cycle - drain_first_cycle + 1);
    $display("tb_tcprx: drain of %0d bytes at %0.2f bytes a cycle", drain_bytes, rate);
    if (drain_bytes != 12 * 1460) fail("drain delivered the wrong byte count");
    if (rate < 7.5) fail($sformatf("drain runs at %0.2f bytes a cycle, line rate is 8", rate));
  endtask

  initial begin
    longint limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 2000000;
    repeat (int'(limit)) @(posedge clk);
    for (int conn = 0; conn < int'(conns); conn++) begin
      $display(
          "connection %0d: state %s rcv_nxt %0h delivered %0h drain wait %0b to %0h, context drain %0b deliver %0h rcv_nxt %0h, %0d views open",
          conn, model[conn].state.name(), model[conn].rcv_nxt, deliver_next[conn],
          drain_wait[conn], drain_stop[conn], rx_memory[conn].drain_active,
          rx_memory[conn].deliver_ptr, rx_memory[conn].rcv_nxt, expect_view[conn].size());
    end
    $display("segments %0d actions %0d busy %0b", segment_queue.size(), actions.size(), busy);
    fail("watchdog expired");
  end

  initial begin
    int batch;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("segments=%d", segments)) segments = 3000;
    if (!$value$plusargs("ready_percent=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("ctx_percent=%d", ctx_percent)) ctx_percent = 75;
    if (!$value$plusargs("ctx_latency=%d", ctx_latency)) ctx_latency = 0;
    if (!$value$plusargs("store_percent=%d", store_percent)) store_percent = 80;
    if (!$value$plusargs("area_shift=%d", area_shift)) area_shift = 16;
    if (!$value$plusargs("delack_us=%d", delack_us)) delack_us = 40;
    if (!$value$plusargs("conns=%d", conns)) conns = 6;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("tb_tcprx: %s, seed %0d, %0d segments, ready %0d%%, window area %0d bytes", scenario,
             seed, segments, ready_percent, 1 << area_shift);

    reports_at_once = 1'b1;
    hold_reads = 1'b0;
    hold_write_done = 1'b0;
    chunks_stopped = 1'b0;
    measure_drain = 1'b0;
    cfg.init_done <= 1'b1;
    cfg.cfg <= '0;
    cfg.cfg.delack_us <= delack_us;
    cfg.cfg.reassembly_shift <= 5'(area_shift);
    cfg.cfg.reassembly_base <= AreaBase;
    now = 1000;
    for (int conn = 0; conn < ConnCount; conn++) rx_memory[conn] = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("[%0t] opening %0d connections", $time, conns);
    setup_connections(scenario == "wrap");

    batch = 0;
    if (scenario == "random") begin
      for (int count = 0; count < int'(segments); count++) begin
        random_segment();
        if ($urandom_range(0, 7) == 0) begin
          between_batches();
          batch++;
        end
        if ($urandom_range(0, 199) == 0) begin
          int conn;
          conn = $urandom_range(0, conns - 1);
          while (draining(conn_t'(conn))) @(posedge clk);
          send_command(conn_op_e'($urandom_range(1, 4)), conn_t'(conn));
        end
        if (count == int'(segments) / 2) begin
          $display("[%0t] reset in mid-traffic after %0d segments", $time, count);
          apply_reset();
          setup_connections(1'b0);
        end
      end
    end else if (scenario == "rate") begin
      run_rate();
    end else begin
      $display("[%0t] directed case %s", $time, scenario);
      run_directed();
    end
    wait_idle();
    repeat (10) @(posedge clk);
    for (int conn = 0; conn < int'(conns); conn++) begin
      if (rx_memory[conn].frames_accepted != model[conn].frames_accepted) begin
        fail($sformatf(
             "connection %0d counted %0d accepted segments, expected %0d",
             conn,
             rx_memory[conn].frames_accepted,
             model[conn].frames_accepted
             ));
      end
    end
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_busy[slot]) fail($sformatf("frame region %0d never released", slot));
    end
    $display(
        "tb_tcprx: %0d batches, checked %0d bytes in %0d chunks, %0d contexts, %0d DRAM bytes, %0d ACK fields, %0d events, %0d drops, %0d timer commands, %0d connection events",
        batch, checked_bytes, checked_chunks, checked_contexts, checked_writes, checked_acks,
        checked_events, checked_drops, checked_timers, checked_conn_events);
    $display(
        "tb_tcprx: %0d segments held in DRAM, %0d extents drained, %0d dropped for a fifth block",
        stored_segments, drained_extents, ooo_drops);
    if (checked_chunks == 0 || checked_acks == 0 || checked_contexts == 0) fail("nothing checked");
    if (scenario != "rate" && (checked_writes == 0 || stored_segments == 0))
      fail("no reassembly checked");
    $display("TEST PASSED");
    $finish;
  end

endmodule
