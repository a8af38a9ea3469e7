// TCP transmit stop and reuse testbench

module tb_tcptx_reuse;
  import cw_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Run settings
  int unsigned seed = 1;
  int unsigned conns = 4;
  int unsigned uses = 4;
  int unsigned ring_shift = 3;
  int unsigned pdus = 40;
  int unsigned late_max = 2;
  longint unsigned cycle = 0;
  longint unsigned limit_cycles = 4_000_000;
  bit debug = 0;
  int unsigned inbound_gap = 0;
  int unsigned post_gap = 0;
  longint unsigned hint_wait_max = 0;
  int unsigned stall_percent = 0;
  bit read_error = 0;

  // A frame may still start this many cycles after the stop was taken: the cycle in which it
  // is taken and the lead of the MAC packer
  localparam int unsigned StopSlack = 4;
  localparam addr_t RingBase = 40'h10_0000_0000;
  localparam addr_t DataBase = 40'h20_0000_0000;
  localparam addr_t RawBase = 40'h30_0000_0000;
  localparam int unsigned RawBytes = 100;

  // ------------------------------------------------------------------------
  // Interfaces and the unit
  // ------------------------------------------------------------------------
  cw_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_level_if #(.T(time_base_t)) time_base (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(.T(ack_fields_t)) ack_fields (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(.T(rx_event_t)) rx_event (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(.T(timer_expiry_t)) timer_expiry (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(.T(timer_cmd_t)) timer_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(.T(tx_prefetch_t)) tx_prefetch (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(.T(tx_hint_t)) tx_hint (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_level_if #(.T(logic [ConnCount-1:0])) slot_writes (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(.T(tx_acked_t)) tx_acked (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(.T(raw_frame_t)) raw_frame (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(.T(conn_cmd_t)) conn_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(.T(conn_cmd_t)) erl_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(.T(conn_event_t)) event_out (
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
      .T(tcp_rx_ctx_t),
      .Depth(ConnCount)
  ) tcp_rx (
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

  mac_data_t mac_tdata;
  mac_keep_t mac_tkeep;
  logic      mac_tlast;
  logic      mac_tuser;
  logic      mac_tvalid;
  logic      mac_tready;
  logic      busy;
  logic      raw_sent;
  logic      retransmit;

  cw_tcptx dut (
      .clk             (clk),
      .free_clk        (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .time_base       (time_base),
      .busy            (busy),
      .raw_sent        (raw_sent),
      .retransmit      (retransmit),
      .ack_fields      (ack_fields),
      .rx_event        (rx_event),
      .timer_expiry    (timer_expiry),
      .timer_cmd       (timer_cmd),
      .tx_prefetch     (tx_prefetch),
      .tx_hint         (tx_hint),
      .slot_writes     (slot_writes),
      .tx_acked        (tx_acked),
      .raw_frame       (raw_frame),
      .conn_cmd        (conn_cmd),
      .erl_cmd         (erl_cmd),
      .event_out       (event_out),
      .tcp_tx          (tcp_tx),
      .tcp_rx          (tcp_rx),
      .conn_cfg        (conn_cfg),
      .dma_rd          (dma_rd),
      .dma_wr          (dma_wr),
      .m_axis_tx_tdata (mac_tdata),
      .m_axis_tx_tkeep (mac_tkeep),
      .m_axis_tx_tlast (mac_tlast),
      .m_axis_tx_tuser (mac_tuser),
      .m_axis_tx_tvalid(mac_tvalid),
      .m_axis_tx_tready(mac_tready)
  );

  task automatic fail(string message);
    $display("[%0d] ERROR %s", cycle, message);
    $fatal(1, "tb_tcptx_reuse: %s", message);
  endtask

  // ------------------------------------------------------------------------
  // Reference CRC32C of the iSCSI digests
  // ------------------------------------------------------------------------
  function automatic logic [31:0] crc32c(byte unsigned bytes[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (bytes[i]) begin
      crc = crc ^ 32'(bytes[i]);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? (crc >> 1) ^ 32'h82F6_3B78 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  // ------------------------------------------------------------------------
  // One use of a connection: its configuration and its PDU stream
  // ------------------------------------------------------------------------
  class Use;
    int unsigned conn;
    int unsigned number;
    conn_cfg_t setup;
    byte unsigned image[$];
    seq_t start;
    seq_t peer_next;
    int unsigned pdus_posted;
    int unsigned tail;
    bit stopped;
    bit errored;
    longint unsigned stop_cycle;
    int unsigned stop_kind;
    int unsigned resets;
    int unsigned frames;
    int unsigned late_hints;
    tx_hint_t late[$];
  endclass

  Use current[ConnCount];
  Use by_port[int unsigned];
  int unsigned acked_slot[ConnCount];
  int unsigned opens[ConnCount];
  int unsigned dropped_events[ConnCount];
  longint unsigned stall_until[ConnCount];
  int unsigned frames_checked = 0;
  int unsigned data_frames = 0;
  int unsigned stops_done[5];
  int unsigned late_total = 0;
  int unsigned conns_done = 0;

  // ------------------------------------------------------------------------
  // Context stores
  // ------------------------------------------------------------------------
  tcp_tx_ctx_t tx_mem[ConnCount];
  tcp_rx_ctx_t rx_mem[ConnCount];
  conn_cfg_t cfg_mem[ConnCount];

  assign tcp_tx.req_ready = 1'b1;
  assign tcp_rx.req_ready = 1'b1;
  assign conn_cfg.req_ready = 1'b1;

  always @(posedge clk) begin
    tcp_tx.rsp_valid <= 1'b0;
    tcp_rx.rsp_valid <= 1'b0;
    conn_cfg.rsp_valid <= 1'b0;
    if (rst_n && tcp_tx.req_valid) begin
      if (tcp_tx.req_write) begin
        tx_mem[tcp_tx.req_index] <= tcp_tx.req_data;
      end else begin
        tcp_tx.rsp_valid <= 1'b1;
        tcp_tx.rsp_data  <= tx_mem[tcp_tx.req_index];
      end
    end
    if (rst_n && tcp_rx.req_valid) begin
      tcp_rx.rsp_valid <= 1'b1;
      tcp_rx.rsp_data  <= rx_mem[tcp_rx.req_index];
    end
    if (rst_n && conn_cfg.req_valid) begin
      conn_cfg.rsp_valid <= 1'b1;
      conn_cfg.rsp_data  <= cfg_mem[conn_cfg.req_index];
    end
  end

  // ------------------------------------------------------------------------
  // DRAM with reads taken at the address phase
  // ------------------------------------------------------------------------
  byte unsigned dram[addr_t];

  function automatic byte unsigned dram_byte(addr_t address);
    return dram.exists(address) ? dram[address] : 8'h00;
  endfunction

  typedef struct {
    dma_tag_t tag;
    int unsigned conn;
    bit raw;
    bit error;
    longint unsigned due;
    axi_data_t beats[$];
  } read_job_t;

  // A payload read of an armed connection gets SLVERR on its first beat, which carries 0xee
  bit error_armed[ConnCount];
  longint unsigned error_cycle[ConnCount];
  int unsigned errors_injected = 0;

  // Two raw frames, the first of which gets SLVERR on its first beat
  raw_frame_t raw_waiting[$];
  byte unsigned raw_image[$];
  int unsigned raw_errors = 0;
  int unsigned raw_frames_seen = 0;
  int unsigned raw_sent_count = 0;

  always_comb begin
    raw_frame.valid = raw_waiting.size() != 0;
    raw_frame.data = raw_frame.valid ? raw_waiting[0] : '0;
  end

  always @(posedge clk) begin
    if (rst_n && raw_frame.valid && raw_frame.ready) void'(raw_waiting.pop_front());
    if (rst_n && raw_sent) raw_sent_count++;
  end

  task automatic queue_raw_frames();
    for (int unsigned index = 0; index < RawBytes; index++) begin
      byte unsigned value;
      value = index == 12 ? 8'h88 : index == 13 ? 8'hB5 : 8'($urandom);
      dram[RawBase + addr_t'(index)] = 8'($urandom);
      dram[RawBase + 40'h1000 + addr_t'(index)] = value;
      raw_image.push_back(value);
    end
    raw_waiting.push_back('{addr: RawBase, len: frame_len_t'(RawBytes)});
    raw_waiting.push_back('{addr: RawBase + 40'h1000, len: frame_len_t'(RawBytes)});
  endtask

  read_job_t reads[$];
  int unsigned read_beat = 0;
  logic read_ready_q = 1'b0;

  assign dma_rd.req_ready = read_ready_q;

  always @(posedge clk) begin
    read_ready_q <= $urandom_range(99) < 70;
    if (rst_n && dma_rd.req_valid && dma_rd.req_ready) begin
      read_job_t job;
      addr_t block;
      int unsigned count;
      block = {dma_rd.req.addr[AxiAddrWidth-1:4], 4'h0};
      count = (int'(dma_rd.req.addr[3:0]) + int'(dma_rd.req.len) + 15) / 16;
      job.beats.delete();
      job.tag = dma_rd.req.tag;
      job.conn = int'(dma_rd.req.conn);
      job.error = 1'b0;
      job.raw = dma_rd.req.region == REGION_FW_RING;
      if (job.raw) begin
        job.error = dma_rd.req.addr == RawBase;
      end else if (dma_rd.req.tag != '0 && error_armed[dma_rd.req.conn]) begin
        error_armed[dma_rd.req.conn] = 1'b0;
        job.error = 1'b1;
      end
      if (debug) $display("[%0d] read %h len %0d tag %0d", cycle, dma_rd.req.addr, dma_rd.req.len, dma_rd.req.tag);
      job.due = cycle + 64'(20 + $urandom_range(30));
      for (int unsigned beat = 0; beat < count; beat++) begin
        axi_data_t data;
        for (int unsigned lane = 0; lane < 16; lane++) begin
          data[8*lane+:8] = dram_byte(block + addr_t'(16 * beat) + addr_t'(lane));
        end
        job.beats.push_back(job.error && beat == 0 ? {16{8'hEE}} : data);
      end
      reads.push_back(job);
    end
    if (rst_n && dma_rd.rsp_valid && dma_rd.rsp_ready) begin
      if (dma_rd.rsp.error && reads[0].raw) begin
        raw_errors++;
      end else if (dma_rd.rsp.error) begin
        error_cycle[reads[0].conn] = cycle;
        current[reads[0].conn].errored = 1'b1;
        errors_injected++;
        if (debug) $display("[%0d] conn %0d: read error", cycle, reads[0].conn);
      end
      if (dma_rd.rsp.last) begin
        void'(reads.pop_front());
        read_beat = 0;
      end else begin
        read_beat++;
      end
    end
  end

  always_comb begin
    dma_rd.rsp_valid = 1'b0;
    dma_rd.rsp = '0;
    if (reads.size() != 0 && reads[0].due <= cycle) begin
      dma_rd.rsp_valid = 1'b1;
      dma_rd.rsp.data = reads[0].beats[read_beat];
      dma_rd.rsp.last = read_beat + 1 == reads[0].beats.size();
      dma_rd.rsp.tag = reads[0].tag;
      dma_rd.rsp.error = reads[0].error && read_beat == 0;
    end
  end

  // Digest write-backs
  addr_t write_addr_q;
  logic  write_open_q = 1'b0;
  int unsigned done_due[$];

  assign dma_wr.req_ready = !write_open_q;
  assign dma_wr.data_ready = write_open_q;

  // ------------------------------------------------------------------------
  // Time base, idle inputs and outputs that are only drained
  // ------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    time_base.data.now_us <= time_us_t'(cycle / 390);
    time_base.data.ts_now <= 32'(cycle / 390);
  end

  assign rx_event.valid = 1'b0;
  assign rx_event.data = '0;
  assign timer_expiry.valid = 1'b0;
  assign timer_expiry.data = '0;
  assign tx_prefetch.valid = 1'b0;
  assign tx_prefetch.data = '0;
  logic output_stall;

  assign timer_cmd.ready = !output_stall;
  bit events_held = 1'b0;

  assign event_out.ready = !output_stall && !events_held;
  assign tx_acked.ready = !output_stall;

  // Stall the timer, event and release queues in bursts, so that they fill and stop the
  // send context pipeline with operations waiting behind its last stage
  always @(posedge clk) begin
    if (!rst_n) begin
      output_stall <= 1'b0;
    end else if ($urandom_range(99) < 3) begin
      output_stall <= $urandom_range(99) < stall_percent;
    end
  end

  always @(posedge clk) begin
    if (rst_n && event_out.valid && event_out.ready) begin
      if (event_out.data.kind == EVT_DROPPED) begin
        dropped_events[event_out.data.conn]++;
      end
    end
    // as pdutx does, an acknowledgement of an earlier use is dropped
    if (rst_n && tx_acked.valid && tx_acked.ready) begin
      if (tx_acked.data.open_count == open_count_t'(opens[tx_acked.data.conn])) begin
        acked_slot[tx_acked.data.conn] = int'(tx_acked.data.acked_slot);
      end
    end
  end

  // ------------------------------------------------------------------------
  // Connection commands, from firmware and from erl
  // ------------------------------------------------------------------------
  conn_cmd_t cmd_waiting[$];
  conn_cmd_t erl_waiting[$];
  longint unsigned cmd_taken[ConnCount];
  longint unsigned erl_taken[ConnCount];

  always_comb begin
    conn_cmd.valid = cmd_waiting.size() != 0;
    conn_cmd.data = conn_cmd.valid ? cmd_waiting[0] : '0;
    erl_cmd.valid = erl_waiting.size() != 0;
    erl_cmd.data = erl_cmd.valid ? erl_waiting[0] : '0;
  end

  always @(posedge clk) begin
    if (rst_n && conn_cmd.valid && conn_cmd.ready) begin
      cmd_taken[conn_cmd.data.conn] = cycle;
      void'(cmd_waiting.pop_front());
      cmd_done++;
    end
    if (rst_n && erl_cmd.valid && erl_cmd.ready) begin
      erl_taken[erl_cmd.data.conn] = cycle;
      void'(erl_waiting.pop_front());
      erl_done++;
    end
  end

  int unsigned cmd_pushed = 0;
  int unsigned cmd_done = 0;
  int unsigned erl_pushed = 0;
  int unsigned erl_done = 0;

  int unsigned ticket[ConnCount];

  task automatic send_cmd(bit from_erl, conn_op_e op, int unsigned conn);
    if (from_erl) begin
      ticket[conn] = erl_pushed++;
      erl_waiting.push_back('{op: op, conn: conn_t'(conn)});
      while (erl_done <= ticket[conn]) @(posedge clk);
    end else begin
      ticket[conn] = cmd_pushed++;
      cmd_waiting.push_back('{op: op, conn: conn_t'(conn)});
      while (cmd_done <= ticket[conn]) @(posedge clk);
    end
  endtask

  // Give a command that must be taken within 1,000 cycles
  task automatic command_within(bit from_erl, conn_op_e op, int unsigned conn);
    longint unsigned started_at = cycle;
    if (from_erl) erl_waiting.push_back('{op: op, conn: conn_t'(conn)});
    else cmd_waiting.push_back('{op: op, conn: conn_t'(conn)});
    while ((from_erl ? erl_waiting.size() : cmd_waiting.size()) != 0) begin
      if (cycle - started_at > 1000)
        fail($sformatf("%s of conn %0d from %0s not taken in 1000 cycles", op.name(), conn,
                       from_erl ? "erl" : "firmware"));
      @(posedge clk);
    end
  endtask

  // Hold the event output for good, queue more drop events than it holds, and then give
  // firmware's commands and further drops. Each drop of a connection that is not live is
  // answered by one EVT_DROPPED once the output moves again.
  task automatic events_held_phase();
    int unsigned events_seen;
    longint unsigned deadline_at;
    @(negedge clk);
    events_held = 1'b1;
    for (int unsigned conn = 16; conn < 22; conn++) command_within(1'b1, CONN_DROP, conn);
    for (int unsigned conn = 32; conn < 62; conn++) command_within(1'b0, CONN_UPDATE, conn);
    command_within(1'b0, CONN_STOP, 62);
    command_within(1'b0, CONN_CLOSE, 63);
    for (int unsigned conn = 22; conn < 28; conn++) command_within(1'b1, CONN_DROP, conn);
    for (int unsigned conn = 32; conn < 40; conn++) command_within(1'b0, CONN_UPDATE, conn);
    $display("[%0d] every command taken while the event output is held", cycle);
    repeat (2000) @(posedge clk);
    events_seen = 0;
    foreach (dropped_events[conn]) events_seen += dropped_events[conn];
    if (events_seen != 0) fail("an event left while the event output was held");

    @(negedge clk);
    events_held = 1'b0;
    deadline_at = cycle + 10_000;
    do begin
      @(posedge clk);
      events_seen = 0;
      for (int unsigned conn = 16; conn < 28; conn++) events_seen += dropped_events[conn];
      if (cycle > deadline_at) fail($sformatf("%0d of 12 drop events after the output moved",
                                              events_seen));
    end while (events_seen != 12 || busy);
    repeat (100) @(posedge clk);
    foreach (dropped_events[conn]) begin
      if (dropped_events[conn] != ((conn >= 16 && conn < 28) ? 1 : 0))
        fail($sformatf("conn %0d: %0d drop events", conn, dropped_events[conn]));
    end
    $display("[%0d] 12 drop events, one for each drop", cycle);
  endtask

  // ------------------------------------------------------------------------
  // Slot writer: hints in order, each slot written to the ring as its hint is taken
  // ------------------------------------------------------------------------
  tx_hint_t hints[$];
  int unsigned writes_open[ConnCount];
  longint unsigned write_end[$];
  int unsigned write_conn[$];

  longint unsigned hint_since = 0;
  longint unsigned hint_wait_worst = 0;

  always_comb begin
    tx_hint.valid = hints.size() != 0;
    tx_hint.data = tx_hint.valid ? hints[0] : '0;
  end

  // Check how long a hint waits for tcptx
  always @(posedge clk) begin
    if (rst_n && tx_hint.valid) begin
      if (cycle - hint_since > hint_wait_worst) hint_wait_worst = cycle - hint_since;
      if (hint_wait_max != 0 && cycle - hint_since > hint_wait_max) begin
        fail($sformatf("conn %0d: hint of slot %0d waits %0d cycles for tcptx", tx_hint.data.conn,
                       tx_hint.data.slot, cycle - hint_since));
      end
    end
    if (!tx_hint.valid || tx_hint.ready) hint_since = cycle + 1;
  end

  always @(posedge clk) begin
    // digest write-backs
    dma_wr.done_valid <= 1'b0;
    dma_wr.done <= '0;
    if (rst_n && dma_wr.req_valid && dma_wr.req_ready) begin
      write_addr_q <= dma_wr.req.addr;
      write_open_q <= 1'b1;
    end
    if (rst_n && dma_wr.data_valid && dma_wr.data_ready) begin
      for (int unsigned lane = 0; lane < 16; lane++) begin
        if (dma_wr.data.strb[lane]) begin
          dram[{write_addr_q[AxiAddrWidth-1:4], 4'h0} + addr_t'(lane)] = dma_wr.data.data[8*lane+:8];
        end
      end
      write_open_q <= 1'b0;
      dma_wr.done_valid <= 1'b1;
    end

    if (rst_n && tx_hint.valid && tx_hint.ready) begin
      tx_hint_t hint;
      addr_t slot_addr;
      hint = hints.pop_front();
      slot_addr = RingBase + ((addr_t'(hint.conn) << ring_shift) + addr_t'(hint.slot)) * 64;
      for (int unsigned index = 0; index < TxSlotBytes; index++) begin
        dram[slot_addr + addr_t'(index)] = hint.contents[8*index+:8];
      end
      writes_open[hint.conn]++;
      write_end.push_back(cycle + 64'(10 + $urandom_range(40)));
      write_conn.push_back(int'(hint.conn));
    end
    while (write_end.size() != 0 && write_end[0] <= cycle) begin
      void'(write_end.pop_front());
      writes_open[write_conn.pop_front()]--;
    end
  end

  always_comb begin
    for (int unsigned conn = 0; conn < ConnCount; conn++) begin
      slot_writes.data[conn] = writes_open[conn] != 0;
    end
  end

  // Build the next PDU of a use: its slot, and its bytes on the wire
  function automatic tx_hint_t build_pdu(Use use_now);
    tx_slot_t slot;
    tx_hint_t hint;
    int unsigned data_len;
    byte unsigned header[$];
    byte unsigned body[$];
    addr_t data_addr;
    logic [31:0] digest;
    slot = '0;
    for (int unsigned index = 0; index < BhsBytes; index++) begin
      slot.bhs[8*index+:8] = 8'($urandom);
      header.push_back(slot.bhs[8*index+:8]);
    end
    data_len = $urandom_range(3) == 0 ? 0 : $urandom_range(1, 900);
    data_addr = DataBase + (addr_t'(use_now.conn) << 28) + (addr_t'(use_now.number) << 22) +
        (addr_t'(use_now.pdus_posted) << 12) + addr_t'($urandom_range(15));
    for (int unsigned index = 0; index < data_len; index++) begin
      byte unsigned value;
      value = 8'($urandom);
      dram[data_addr + addr_t'(index)] = value;
      body.push_back(value);
    end
    while (body.size() % 4 != 0) body.push_back(8'h00);
    slot.data_addr = data_addr;
    slot.data_len = pdu_len_t'(data_len);
    slot.header_digest_on = use_now.setup.header_digest;
    slot.data_digest_on = use_now.setup.data_digest;
    slot.slot_len_pad = 8'(body.size() - data_len);

    // the image on the wire
    foreach (header[i]) use_now.image.push_back(header[i]);
    if (use_now.setup.header_digest) begin
      digest = crc32c(header);
      for (int unsigned lane = 0; lane < 4; lane++) use_now.image.push_back(digest[8*lane+:8]);
    end
    foreach (body[i]) use_now.image.push_back(body[i]);
    if (use_now.setup.data_digest && data_len != 0) begin
      digest = crc32c(body);
      for (int unsigned lane = 0; lane < 4; lane++) use_now.image.push_back(digest[8*lane+:8]);
    end

    if (debug) $display("pdu %0d: data %h len %0d hd %0d dd %0d", use_now.pdus_posted, data_addr, data_len, slot.header_digest_on, slot.data_digest_on);
    hint = '0;
    hint.conn = conn_t'(use_now.conn);
    hint.open_count = open_count_t'(opens[use_now.conn]);
    hint.slot = 16'(use_now.tail);
    hint.stream_end = use_now.start + seq_t'(use_now.image.size());
    hint.contents = slot;
    use_now.tail = (use_now.tail + 1) % (1 << ring_shift);
    use_now.pdus_posted++;
    return hint;
  endfunction

  // Post the PDUs of a use as the ring has room
  Use posting[ConnCount];

  task automatic post_pdus(int unsigned conn);
    posting[conn] = working[conn];
    while (posting[conn].pdus_posted < pdus && !posting[conn].stopped) begin
      if (((posting[conn].tail + 1) & ((1 << ring_shift) - 1)) == acked_slot[conn]) begin
        @(posedge clk);
        continue;
      end
      hints.push_back(build_pdu(posting[conn]));
      repeat (post_gap != 0 ? post_gap : $urandom_range(1, 60)) @(posedge clk);
    end
  endtask

  // ------------------------------------------------------------------------
  // Peer: checks every frame and acknowledges the data in order
  // ------------------------------------------------------------------------
  typedef struct {
    int unsigned conn;
    Use use_now;
    seq_t ack;
    longint unsigned due;
  } ack_job_t;

  ack_job_t acks[$];

  // Inbound data of the last use: a 10-byte segment every inbound_gap cycles, carrying the
  // peer's last ACK, so tcptx gets an ACK entry of the connection at the rate of short frames
  bit inbound_on[ConnCount];
  int unsigned peer_sent[ConnCount];
  seq_t peer_acked[ConnCount];
  longint unsigned inbound_due[ConnCount];
  bit inbound_valid;
  int unsigned inbound_conn;
  int unsigned inbound_segments = 0;

  always_comb begin
    inbound_valid = 1'b0;
    inbound_conn = 0;
    for (int unsigned conn = 0; conn < ConnCount; conn++) begin
      if (!inbound_valid && inbound_on[conn] && inbound_due[conn] <= cycle) begin
        inbound_valid = 1'b1;
        inbound_conn = conn;
      end
    end
  end

  always_comb begin
    ack_fields.valid = 1'b0;
    ack_fields.data = '0;
    if (acks.size() != 0 && acks[0].due <= cycle) begin
      ack_fields.valid = 1'b1;
      ack_fields.data.conn = conn_t'(acks[0].conn);
      ack_fields.data.seq = acks[0].use_now.setup.irs + 1 + seq_t'(peer_sent[acks[0].conn]);
      ack_fields.data.ack = acks[0].ack;
      ack_fields.data.window_scaled = 32'h0010_0000;
      ack_fields.data.flags.ack = 1'b1;
    end else if (inbound_valid) begin
      ack_fields.valid = 1'b1;
      ack_fields.data.conn = conn_t'(inbound_conn);
      ack_fields.data.seq = current[inbound_conn].setup.irs + 1 + seq_t'(peer_sent[inbound_conn]);
      ack_fields.data.ack = peer_acked[inbound_conn];
      ack_fields.data.window_scaled = 32'h0010_0000;
      ack_fields.data.flags.ack = 1'b1;
      ack_fields.data.flags.psh = 1'b1;
      ack_fields.data.payload_len = frame_len_t'(10);
    end
  end

  always @(posedge clk) begin
    if (rst_n && ack_fields.valid && ack_fields.ready) begin
      if (acks.size() != 0 && acks[0].due <= cycle) begin
        peer_acked[acks[0].conn] = acks[0].ack;
        void'(acks.pop_front());
      end else begin
        peer_sent[inbound_conn] += 10;
        inbound_due[inbound_conn] = cycle + 64'(inbound_gap);
        inbound_segments++;
      end
    end
    // ACKs of a use that has been stopped are never sent
    while (acks.size() != 0 && (acks[0].use_now.stopped ||
                                current[acks[0].conn] != acks[0].use_now)) begin
      void'(acks.pop_front());
    end
  end

  byte unsigned frame[$];
  longint unsigned frame_first = 0;

  logic mac_ready_q = 1'b0;

  always @(posedge clk) begin
    bit stalled;
    stalled = 1'b0;
    for (int unsigned conn = 0; conn < ConnCount; conn++) begin
      if (stall_until[conn] > cycle) stalled = 1'b1;
    end
    mac_ready_q <= !stalled && $urandom_range(99) < 85;
  end
  assign mac_tready = mac_ready_q;

  function automatic int unsigned get16(int unsigned at);
    return int'({frame[at], frame[at+1]});
  endfunction

  function automatic logic [31:0] get32(int unsigned at);
    return {frame[at], frame[at+1], frame[at+2], frame[at+3]};
  endfunction

  task automatic check_frame();
    int unsigned at;
    bit vlan;
    logic [15:0] tci;
    int unsigned ip;
    int unsigned tcp;
    int unsigned total;
    int unsigned header_len;
    int unsigned payload;
    int unsigned port;
    seq_t seq;
    tcp_flags_t flags;
    Use use_now;
    frames_checked++;
    vlan = frame[12] == 8'h81 && frame[13] == 8'h00;
    tci = vlan ? 16'(get16(14)) : '0;
    at = vlan ? 16 : 12;
    if (get16(at) != 32'h0800) fail($sformatf("frame with ethertype %h", get16(at)));
    ip = at + 2;
    total = get16(ip + 2);
    tcp = ip + 20;
    port = get16(tcp);
    seq = get32(tcp + 4);
    header_len = 4 * int'(frame[tcp+12][7:4]);
    flags = frame[tcp+13];
    payload = total - 20 - header_len;
    if (!by_port.exists(port)) fail($sformatf("frame from unknown port %0d", port));
    use_now = by_port[port];
    use_now.frames++;

    // Nothing but the RST of a drop leaves a connection after its stop
    if (use_now.stopped && frame_first > use_now.stop_cycle + 64'(StopSlack)) begin
      if (flags.rst && use_now.stop_kind == 1 && use_now.resets == 0) begin
        // the peer takes a RST only at its receive edge (RFC 5961, section 3.2)
        if (seq != use_now.peer_next) begin
          fail($sformatf("conn %0d use %0d: RST at %0d where the peer expects %0d",
                         use_now.conn, use_now.number, seq - use_now.start,
                         use_now.peer_next - use_now.start));
        end
        use_now.resets++;
        return;
      end
      fail($sformatf(
           "conn %0d use %0d: frame (seq %0d, %0d bytes, flags %h) left %0d cycles after the stop of kind %0d at %0d",
           use_now.conn, use_now.number, seq - use_now.start, payload, flags,
           frame_first - use_now.stop_cycle, use_now.stop_kind, use_now.stop_cycle));
    end
    if (flags.rst) begin
      if (!use_now.stopped || use_now.stop_kind != 1) begin
        fail($sformatf("conn %0d use %0d: RST without a drop", use_now.conn, use_now.number));
      end
      use_now.resets++;
      return;
    end

    // The headers of the use
    if (vlan != use_now.setup.vlan_present || (vlan && tci != use_now.setup.vlan_tci)) begin
      fail($sformatf("conn %0d use %0d: VLAN tag %0d (%h) where the use has %0d (%h)",
                     use_now.conn, use_now.number, vlan, tci, use_now.setup.vlan_present,
                     use_now.setup.vlan_tci));
    end

    // The payload is the use's own stream
    if (payload != 0) begin
      int unsigned offset;
      data_frames++;
      offset = seq - use_now.start;
      if (debug) $display("[%0d] conn %0d use %0d: seq %0d len %0d flags %h image %0d", cycle, use_now.conn, use_now.number, offset, payload, flags, use_now.image.size());
      if (offset + payload > use_now.image.size()) begin
        fail($sformatf("conn %0d use %0d: segment at %0d of %0d bytes passes the stream end %0d",
                       use_now.conn, use_now.number, offset, payload, use_now.image.size()));
      end
      for (int unsigned index = 0; index < payload; index++) begin
        if (frame[tcp+header_len+index] != use_now.image[offset+index]) begin
          fail($sformatf("conn %0d use %0d: byte %0d of the stream is %h, expected %h",
                         use_now.conn, use_now.number, offset + index,
                         frame[tcp+header_len+index], use_now.image[offset+index]));
        end
      end
      if (seq == use_now.peer_next) begin
        ack_job_t job;
        use_now.peer_next = seq + seq_t'(payload);
        job.conn = use_now.conn;
        job.use_now = use_now;
        job.ack = use_now.peer_next;
        job.due = cycle + 64'(30 + $urandom_range(200));
        acks.push_back(job);
      end else if (!use_now.stopped && !use_now.errored && seq_lt(use_now.peer_next, seq)) begin
        fail($sformatf("conn %0d use %0d: segment at %0d leaves a hole from %0d",
                       use_now.conn, use_now.number, offset, use_now.peer_next - use_now.start));
      end
    end
  endtask

  // Count the frames of stopped connections that the unit drops, and the hints of earlier uses
  int unsigned frames_dropped = 0;
  int unsigned error_frames_dropped = 0;
  int unsigned hints_dropped = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_mac.suppress && dut.u_mac.halted_frame) frames_dropped++;
    if (rst_n && dut.u_mac.suppress && dut.u_mac.frame_sum_q.error) error_frames_dropped++;
    if (rst_n && dut.u_sched.hint_drop) hints_dropped++;
  end

  // A frame starts when its first beat is offered, since a beat once valid must be taken
  bit frame_offered = 1'b0;

  always @(posedge clk) begin
    if (rst_n && mac_tvalid && !frame_offered) begin
      frame_offered = 1'b1;
      frame_first = cycle;
    end
    if (rst_n && mac_tvalid && mac_tready) begin
      for (int unsigned lane = 0; lane < MacKeepWidth; lane++) begin
        if (mac_tkeep[lane]) frame.push_back(mac_tdata[8*lane+:8]);
      end
      if (mac_tlast) begin
        if (mac_tuser) fail("frame with tuser set");
        if (frame.size() > 13 && frame[12] == 8'h88 && frame[13] == 8'hB5) begin
          raw_frames_seen++;
          if (frame.size() != raw_image.size()) fail($sformatf("raw frame of %0d bytes", frame.size()));
          foreach (raw_image[i]) begin
            if (frame[i] != raw_image[i]) begin
              fail($sformatf("byte %0d of the raw frame is %h, expected %h", i, frame[i], raw_image[i]));
            end
          end
        end else begin
          check_frame();
        end
        frame.delete();
        frame_offered = 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------------
  // Connection lives: open, traffic, stop, close, and a new use of the index
  // ------------------------------------------------------------------------
  task automatic configure(Use use_now);
    conn_cfg_t setup;
    tcp_rx_ctx_t receive;
    int unsigned port;
    port = 20000 + use_now.conn * 64 + use_now.number;
    setup = '0;
    setup.valid = 1'b1;
    setup.iss = $urandom;
    setup.irs = $urandom;
    setup.peer_window = 16'hFFFF;
    setup.snd_wscale = 4'd4;
    setup.rcv_wscale = 4'd0;
    setup.mss = 16'd1460;
    setup.tx_ring_shift = 8'(ring_shift);
    setup.header_digest = 1'($urandom_range(1));
    setup.data_digest = 1'($urandom_range(1));
    setup.vlan_present = 1'($urandom_range(1));
    setup.vlan_tci = setup.vlan_present ? 16'($urandom_range(1, 4094)) : '0;
    setup.hop_limit = 8'd64;
    setup.local_mac = 48'h02_00_00_00_00_00 | 48'(use_now.conn);
    setup.remote_mac = 48'h02_00_00_00_01_00 | 48'(use_now.number);
    setup.local_ip = 128'hC0A8_0001;
    setup.remote_ip = 128'hC0A8_0101;
    setup.local_port = 16'(port);
    setup.remote_port = 16'(IscsiPort);
    use_now.setup = setup;
    use_now.start = setup.iss + 1;
    use_now.peer_next = setup.iss + 1;
    by_port[port] = use_now;
    cfg_mem[use_now.conn] = setup;
    peer_sent[use_now.conn] = 0;
    peer_acked[use_now.conn] = setup.iss + 1;
    receive = '0;
    receive.state = TCP_ESTABLISHED;
    receive.rcv_nxt = setup.irs + 1;
    receive.deliver_ptr = setup.irs + 1;
    receive.rcv_adv = setup.irs + 1 + 65535;
    rx_mem[use_now.conn] = receive;
  endtask

  // Each connection keeps the locals of its forked tasks in these arrays, because the
  // simulator shares the locals of a task between its forked copies
  Use working[ConnCount];
  Use previous[ConnCount];
  int unsigned stop_kind[ConnCount];
  int unsigned drops_before[ConnCount];
  longint unsigned deadline[ConnCount];
  int unsigned number[ConnCount];
  int unsigned late_left[ConnCount];
  bit post_go[ConnCount];
  bit started = 1'b0;

  task automatic run_conn(int unsigned conn);
    previous[conn] = null;
    number[conn] = 0;
    while (number[conn] < uses) begin
      working[conn] = new();
      working[conn].conn = conn;
      working[conn].number = number[conn];
      configure(working[conn]);
      acked_slot[conn] = 0;
      send_cmd(1'b0, CONN_OPEN, conn);
      opens[conn]++;
      current[conn] = working[conn];

      // the hints that the slot writer still held for the old use go out behind the open
      if (previous[conn] != null) begin
        foreach (previous[conn].late[i]) hints.push_back(previous[conn].late[i]);
      end

      if (number[conn] + 1 < uses) begin
        post_go[conn] = 1'b1;
        repeat ($urandom_range(1500, 6000)) @(posedge clk);

        // stall the MAC, so frames of the connection wait in the staging buffer at the stop
        stall_until[conn] = cycle + 64'($urandom_range(300, 2100));
        repeat ($urandom_range(100, 600)) @(posedge clk);
        stop_kind[conn] = read_error ? 4 : $urandom_range(3);
        drops_before[conn] = dropped_events[conn];
        case (stop_kind[conn])
          0: send_cmd(1'b1, CONN_STOP, conn);
          1: send_cmd(1'b1, CONN_DROP, conn);
          2: send_cmd(1'b0, CONN_STOP, conn);
          3: send_cmd(1'b0, CONN_CLOSE, conn);
          default: begin
            // Fail the next payload read and stop late, as erl does behind a full event queue
            error_cycle[conn] = 0;
            error_armed[conn] = 1'b1;
            deadline[conn] = cycle + 20_000;
            while (error_cycle[conn] == 0 && cycle < deadline[conn]) @(posedge clk);
            error_armed[conn] = 1'b0;
            repeat ($urandom_range(200, 1500)) @(posedge clk);
            send_cmd(1'b1, CONN_STOP, conn);
          end
        endcase
        working[conn].stop_cycle = stop_kind[conn] < 2 || stop_kind[conn] == 4 ? erl_taken[conn] :
            cmd_taken[conn];
        working[conn].stop_kind = stop_kind[conn];
        working[conn].stopped = 1'b1;
        stops_done[stop_kind[conn]]++;
        if (debug) begin
          $display("[%0d] conn %0d use %0d stopped by kind %0d at %0d", cycle, conn, number[conn],
                   stop_kind[conn], working[conn].stop_cycle);
        end

        // slots that the slot writer had started before it saw the stop
        late_left[conn] = $urandom_range(late_max);
        while (late_left[conn] != 0) begin
          late_left[conn]--;
          working[conn].late.push_back(build_pdu(working[conn]));
          working[conn].late_hints++;
          late_total++;
        end
        while (stall_until[conn] > cycle) @(posedge clk);

        if (stop_kind[conn] == 1) begin
          deadline[conn] = cycle + 50_000;
          while (dropped_events[conn] == drops_before[conn]) begin
            if (cycle > deadline[conn]) fail($sformatf("conn %0d: no EVT_DROPPED after the drop", conn));
            @(posedge clk);
          end
        end
        repeat ($urandom_range(100, 800)) @(posedge clk);
        if (stop_kind[conn] != 3) send_cmd(1'b0, CONN_CLOSE, conn);
        repeat ($urandom_range(50, 1500)) @(posedge clk);
      end else begin
        inbound_due[conn] = cycle;
        inbound_on[conn] = inbound_gap != 0;
        post_pdus(conn);
        deadline[conn] = cycle + 2_000_000;
        while (working[conn].peer_next !=
               working[conn].start + seq_t'(working[conn].image.size())) begin
          if (cycle > deadline[conn]) begin
            fail($sformatf("conn %0d use %0d: stream stops at %0d of %0d bytes", conn, number[conn],
                           working[conn].peer_next - working[conn].start,
                           working[conn].image.size()));
          end
          @(posedge clk);
        end
        inbound_on[conn] = 1'b0;
        $display("[%0d] conn %0d: last use sent %0d PDUs, %0d bytes, in %0d frames", cycle, conn,
                 working[conn].pdus_posted, working[conn].image.size(), working[conn].frames);
      end
      previous[conn] = working[conn];
      number[conn]++;
    end
    conns_done++;
  endtask

  // One process per connection runs its uses, and one posts its PDUs
  localparam int unsigned MaxConns = 8;

  for (genvar g = 0; g < MaxConns; g++) begin : g_conn
    initial begin
      post_go[g] = 1'b0;
      wait (started);
      if (g < conns) run_conn(g);
    end

    initial begin
      forever begin
        @(posedge clk);
        if (post_go[g]) begin
          post_go[g] = 1'b0;
          post_pdus(g);
        end
      end
    end
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("conns=%d", conns));
    void'($value$plusargs("uses=%d", uses));
    void'($value$plusargs("ring_shift=%d", ring_shift));
    void'($value$plusargs("pdus=%d", pdus));
    void'($value$plusargs("late=%d", late_max));
    debug = $test$plusargs("debug");
    void'($value$plusargs("inbound=%d", inbound_gap));
    void'($value$plusargs("post_gap=%d", post_gap));
    void'($value$plusargs("hint_wait=%d", hint_wait_max));
    void'($value$plusargs("stall_percent=%d", stall_percent));
    read_error = $test$plusargs("read_error");
    void'($urandom(seed));
    $display("tb_tcptx_reuse: seed %0d, %0d connections, %0d uses each, ring of %0d slots, %0d PDUs a use",
             seed, conns, uses, 1 << ring_shift, pdus);

    cfg.cfg = '0;
    cfg.cfg.tx_ring_base = RingBase;
    cfg.cfg.rto_min_us = 32'd200_000;
    cfg.cfg.rto_max_us = 32'd60_000_000;
    cfg.cfg.rto_initial_us = 32'd1_000_000;
    cfg.cfg.persist_min_us = 32'd200_000;
    cfg.cfg.persist_max_us = 32'd60_000_000;
    cfg.cfg.keepalive_idle_ms = 32'd7_200_000;
    cfg.cfg.keepalive_interval_ms = 32'd75_000;
    cfg.cfg.keepalive_probes = 8'd9;
    cfg.cfg.retx_limit = 8'd8;
    cfg.init_done = 1'b0;
    for (int unsigned conn = 0; conn < ConnCount; conn++) begin
      tx_mem[conn] = '0;
      rx_mem[conn] = '0;
      cfg_mem[conn] = '0;
      current[conn] = null;
      stall_until[conn] = 0;
      inbound_on[conn] = 1'b0;
      inbound_due[conn] = 0;
      error_armed[conn] = 1'b0;
      error_cycle[conn] = 0;
      peer_sent[conn] = 0;
      peer_acked[conn] = '0;
    end

    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    cfg.init_done = 1'b1;

    if ($test$plusargs("events_held")) begin
      events_held_phase();
      $display("TEST PASSED");
      $finish;
    end

    if (read_error) queue_raw_frames();
    started = 1'b1;
    while (conns_done < conns) begin
      if (cycle > limit_cycles) fail("run did not finish");
      if (cycle % 100_000 == 0) begin
        $display("[%0d] %0d frames checked, %0d with data, stops %0d/%0d/%0d/%0d", cycle,
                 frames_checked, data_frames, stops_done[0], stops_done[1], stops_done[2],
                 stops_done[3]);
      end
      @(posedge clk);
    end
    repeat (2000) @(posedge clk);
    $display("tb_tcptx_reuse: %0d frames, %0d with data, stops by erl STOP %0d, erl DROP %0d, STOP %0d, CLOSE %0d",
             frames_checked, data_frames, stops_done[0], stops_done[1], stops_done[2],
             stops_done[3]);
    $display("tb_tcptx_reuse: %0d frames of stopped connections dropped, %0d of %0d late hints dropped",
             frames_dropped, hints_dropped, late_total);
    $display("tb_tcptx_reuse: %0d inbound segments, longest hint wait %0d cycles", inbound_segments,
             hint_wait_worst);
    if (read_error) begin
      $display("tb_tcptx_reuse: %0d payload reads failed, %0d stops by read error, %0d frames dropped for it",
               errors_injected, stops_done[4], error_frames_dropped - raw_errors);
      $display("tb_tcptx_reuse: raw frames: %0d read errors, %0d at the MAC, %0d counted as sent",
               raw_errors, raw_frames_seen, raw_sent_count);
      if (errors_injected == 0) fail("no payload read was failed");
      if (raw_errors != 1 || raw_frames_seen != 1 || raw_sent_count != 2) begin
        fail("expected one raw read error, one raw frame at the MAC and two raw frames counted");
      end
      if (error_frames_dropped != errors_injected + raw_errors) begin
        fail($sformatf("%0d payload and raw reads failed but %0d frames dropped for them",
                       errors_injected + raw_errors, error_frames_dropped));
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
