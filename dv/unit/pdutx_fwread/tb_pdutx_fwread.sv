// Firmware header fetch testbench

// The model indexes and counts with plain integers
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL

module tb_pdutx_fwread;
  import cw_pkg::*;
  import cw_pdutx_pkg::*;

  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam addr_t StatusRingBase = 40'h31_4000_0000;
  localparam logic [7:0] ErrorByte = 8'hee;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int unsigned seed;
  int unsigned pdu_target;
  int unsigned reject_target;
  int unsigned offer_percent;
  int unsigned reject_percent;
  int unsigned beat_percent;
  int unsigned item_percent;
  int unsigned hold_max;
  int unsigned replay_target;
  int unsigned error_percent;
  longint unsigned cycle = 0;
  int unsigned errors = 0;

  // Unit ports
  logic                  enable;
  logic                  pdu_valid;
  logic                  pdu_ready;
  fw_pdu_t               pdu_data;
  logic                  replay_valid;
  logic                  replay_ready;
  tx_work_t              replay_data;
  logic                  reject_valid;
  logic                  reject_ready;
  tx_work_t              reject_work;
  logic [  BhsWidth-1:0] reject_bhs;
  logic                  rd_req_valid;
  logic                  rd_req_ready;
  dma_req_t              rd_req;
  logic                  rd_rsp_valid;
  logic                  rd_rsp_ready;
  dma_read_data_t        rd_rsp;
  logic                  item_valid;
  logic                  item_ready;
  item_t                 item;
  fw_buffer_t            bhs_select;
  logic [  BhsWidth-1:0] bhs;
  logic                  release_valid;
  fw_buffer_t            release_buffer;
  logic                  busy;

  cw_pdutx_fwread u_fwread (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .pdu_valid       (pdu_valid),
      .pdu_ready       (pdu_ready),
      .pdu_data        (pdu_data),
      .status_ring_base(StatusRingBase),
      .replay_valid    (replay_valid),
      .replay_ready    (replay_ready),
      .replay_data     (replay_data),
      .writes_open     ('0),
      .reject_valid    (reject_valid),
      .reject_ready    (reject_ready),
      .reject_work     (reject_work),
      .reject_bhs      (reject_bhs),
      .rd_req_valid    (rd_req_valid),
      .rd_req_ready    (rd_req_ready),
      .rd_req          (rd_req),
      .rd_rsp_valid    (rd_rsp_valid),
      .rd_rsp_ready    (rd_rsp_ready),
      .rd_rsp          (rd_rsp),
      .item_valid      (item_valid),
      .item_ready      (item_ready),
      .item            (item),
      .bhs_select      (bhs_select),
      .bhs             (bhs),
      .release_valid   (release_valid),
      .release_buffer  (release_buffer),
      .busy            (busy)
  );

  // Reference model: submissions, replays and Rejects in the order they were taken. A read
  // that gets an error response must give no item.
  typedef struct {
    logic    replay;
    fw_pdu_t pdu;
    addr_t   addr;
    logic    failed;
  } read_expect_t;

  typedef struct {
    tx_work_t            work;
    logic [BhsWidth-1:0] bhs;
  } reject_expect_t;

  typedef struct {
    dma_req_t    req;
    int unsigned beats;
    int unsigned sent;
    logic        failed;
    logic        erred;
  } read_t;

  typedef struct {
    fw_buffer_t  buffer;
    int unsigned wait_cycles;
  } hold_t;

  fw_pdu_t        pdu_queue[$];
  tx_work_t       replay_queue[$];
  reject_expect_t reject_source[$];
  read_expect_t   pdu_expect[$];
  reject_expect_t reject_expect[$];
  read_t          reads[$];
  hold_t          holds[$];
  logic           held[FwBufferCount];

  int unsigned pdus_taken = 0;
  int unsigned rejects_taken = 0;
  int unsigned pdus_seen = 0;
  int unsigned replays_taken = 0;
  int unsigned replays_seen = 0;
  int unsigned reads_failed = 0;
  int unsigned failed_seen = 0;
  int unsigned error_beats = 0;
  int unsigned rejects_seen = 0;
  int unsigned reads_issued = 0;
  int unsigned beats_sent = 0;
  int unsigned last_beat_meets = 0;
  int unsigned beat_meets = 0;
  int unsigned items_held = 0;

  // DRAM contents, a fixed function of the byte address
  function automatic logic [7:0] dram_byte(addr_t address);
    logic [63:0] mixed;
    mixed = 64'(address) * 64'h9e37_79b9_7f4a_7c15;
    return mixed[47:40] ^ mixed[15:8];
  endfunction

  function automatic logic [BhsWidth-1:0] dram_header(addr_t address);
    logic [BhsWidth-1:0] header;
    for (int unsigned index = 0; index < BhsBytes; index++) begin
      header[index*8+:8] = dram_byte(address + addr_t'(index));
    end
    return header;
  endfunction

  // Status ring entries hold a status-bearing copy whose StatSN is a function of its address
  function automatic logic [23:0] entry_sn_high(addr_t address);
    return {dram_byte(address + 40'd1), dram_byte(address + 40'd2), dram_byte(address + 40'd3)};
  endfunction

  function automatic status_entry_t dram_entry(addr_t address);
    status_entry_t entry;
    sn_t           stat_sn;
    entry = '0;
    entry.bhs = dram_header(address);
    stat_sn = {entry_sn_high(address), address[StatusEntryShift+:8]};
    for (int unsigned index = 0; index < 4; index++) begin
      entry.bhs[(24+index)*8+:8] = stat_sn[(3-index)*8+:8];
    end
    entry.status_bearing = 1'b1;
    entry.data_addr = {dram_byte(address + 40'd4), dram_byte(address + 40'd5), 24'(address)};
    entry.data_len = pdu_len_t'({dram_byte(address + 40'd6), dram_byte(address + 40'd7)});
    return entry;
  endfunction

  function automatic addr_t entry_addr(tx_work_t replay);
    return StatusRingBase + (addr_t'({replay.conn, replay.sn[7:0]}) << StatusEntryShift);
  endfunction

  function automatic axi_data_t dram_beat(addr_t address);
    axi_data_t beat;
    addr_t     ring_offset;
    ring_offset = address - StatusRingBase;
    if (address >= StatusRingBase && ring_offset < (addr_t'(ConnCount) << (StatusEntryShift + 8))) begin
      status_entry_t entry;
      entry = dram_entry({address[AxiAddrWidth-1:StatusEntryShift], 7'd0});
      return entry[address[StatusEntryShift-1:4]*AxiDataWidth+:AxiDataWidth];
    end
    for (int unsigned index = 0; index < BeatBytes; index++) begin
      beat[index*8+:8] = dram_byte(address + addr_t'(index));
    end
    return beat;
  endfunction

  task automatic fail(string message);
    errors++;
    $display("tb_pdutx_fwread: ERROR at cycle %0d: %s", cycle, message);
  endtask

  function automatic fw_pdu_t random_pdu();
    fw_pdu_t pdu;
    pdu.conn = conn_t'($urandom);
    pdu.addr = {8'($urandom), 32'($urandom)};
    pdu.data_len = pdu_len_t'($urandom_range(0, 8192));
    pdu.fill_stat_sn = 1'($urandom);
    pdu.advance_stat_sn = 1'($urandom);
    pdu.fill_cmd_sn = 1'($urandom);
    return pdu;
  endfunction

  // Name an entry that holds the StatSN asked for
  function automatic tx_work_t random_replay();
    tx_work_t replay;
    replay = '0;
    replay.kind = TXW_STATUS_REPLAY;
    replay.conn = conn_t'($urandom);
    replay.sn[7:0] = 8'($urandom);
    replay.sn[31:8] = entry_sn_high(entry_addr(replay));
    return replay;
  endfunction

  function automatic reject_expect_t random_reject();
    reject_expect_t reject;
    reject.work = '0;
    reject.work.kind = TXW_REJECT;
    reject.work.conn = conn_t'($urandom);
    reject.work.task_index = task_t'($urandom);
    reject.work.itt = $urandom;
    reject.work.reason = 8'($urandom_range(1, 12));
    for (int unsigned word = 0; word < BhsWidth / 32; word++) begin
      reject.bhs[word*32+:32] = $urandom;
    end
    return reject;
  endfunction

  // Tell whether the item offered came from the oldest read, which failed
  function automatic logic pdu_wanted_failed_item();
    if (pdu_expect.size() == 0 || !pdu_expect[0].failed || item.kind != TXW_FIRMWARE) return 1'b0;
    if (pdu_expect[0].replay) begin
      status_entry_t entry;
      entry = dram_entry(pdu_expect[0].addr);
      return item.status_replay && item.conn == pdu_expect[0].pdu.conn &&
          item.data_addr == entry.data_addr;
    end
    return !item.status_replay && item.data_addr == pdu_expect[0].addr + addr_t'(BhsBytes);
  endfunction

  // Offer the sources, answer the reads and take the items
  always @(posedge clk) begin
    if (!rst_n) begin
      pdu_valid <= 1'b0;
      replay_valid <= 1'b0;
      reject_valid <= 1'b0;
      rd_req_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
      rd_rsp <= '0;
      item_ready <= 1'b0;
      release_valid <= 1'b0;
      release_buffer <= '0;
    end else begin
      cycle++;

      // Check the enable
      if (!enable && (pdu_ready || replay_ready || reject_ready)) begin
        fail("input taken while not enabled");
      end

      // Take a submission or a replay
      if (pdu_valid && pdu_ready && replay_valid && replay_ready) begin
        fail("a submission and a replay taken in one cycle");
      end
      if (pdu_valid && pdu_ready) begin
        fw_pdu_t pdu;
        pdu = pdu_queue.pop_front();
        pdu_expect.push_back('{replay: 1'b0, pdu: pdu, addr: pdu.addr, failed: 1'b0});
        pdus_taken++;
      end
      if (replay_valid && replay_ready) begin
        tx_work_t replay;
        fw_pdu_t  pdu;
        replay = replay_queue.pop_front();
        pdu = '0;
        pdu.conn = replay.conn;
        pdu_expect.push_back('{replay: 1'b1, pdu: pdu, addr: entry_addr(replay), failed: 1'b0});
        replays_taken++;
      end

      // Take a Reject, and count those that meet a response beat
      if (reject_valid && reject_ready) begin
        if (rd_rsp_valid) begin
          beat_meets++;
          if (rd_rsp.last) last_beat_meets++;
          if (rd_rsp_ready) fail("a response beat was taken in the cycle of a Reject");
        end
        reject_expect.push_back(reject_source.pop_front());
        rejects_taken++;
      end

      // Check a read request against the submission it belongs to
      if (rd_req_valid && rd_req_ready) begin
        read_t        read;
        read_expect_t wanted;
        int unsigned  position;
        position = reads_issued - (pdus_seen + replays_seen + failed_seen);
        read.failed = $urandom_range(0, 99) < error_percent;
        if (pdus_taken + replays_taken <= reads_issued) begin
          fail("read request without a submission");
        end else begin
          wanted = pdu_expect[position];
          if (rd_req.addr !== wanted.addr || rd_req.conn !== wanted.pdu.conn ||
              rd_req.len !== dma_len_t'(wanted.replay ? TxSlotBytes : BhsBytes) ||
              rd_req.region !== (wanted.replay ? REGION_STATUS_RING : REGION_CONTROL)) begin
            fail($sformatf("read request addr %h len %0d conn %0d, expected addr %h conn %0d",
                           rd_req.addr, rd_req.len, rd_req.conn, wanted.addr, wanted.pdu.conn));
          end
          pdu_expect[position].failed = read.failed;
        end
        read.req = rd_req;
        read.beats = (rd_req.addr[3:0] + rd_req.len + BeatBytes - 1) / BeatBytes;
        read.sent = 0;
        read.erred = 1'b0;
        reads.push_back(read);
        reads_issued++;
        if (read.failed) reads_failed++;
      end

      // Send the next beat of the oldest read, held until it is taken
      if (rd_rsp_valid && rd_rsp_ready) begin
        reads[0].sent++;
        beats_sent++;
        if (reads[0].sent == reads[0].beats) void'(reads.pop_front());
      end
      if (!(rd_rsp_valid && !rd_rsp_ready)) begin
        if (reads.size() != 0 && $urandom_range(0, 99) < beat_percent) begin
          addr_t beat_addr;
          logic  last;
          logic  beat_error;
          beat_addr = {reads[0].req.addr[AxiAddrWidth-1:4], 4'd0} +
              addr_t'(reads[0].sent * BeatBytes);
          last = reads[0].sent + 1 == reads[0].beats;

          // Fail some beats of a failing read, at least its last one if none before
          beat_error = reads[0].failed && ($urandom_range(0, 1) == 1 || (last && !reads[0].erred));
          if (beat_error) begin
            reads[0].erred = 1'b1;
            error_beats++;
          end
          rd_rsp_valid <= 1'b1;
          rd_rsp.data <= beat_error ? {BeatBytes{ErrorByte}} : dram_beat(beat_addr);
          rd_rsp.last <= last;
          rd_rsp.error <= beat_error;
          rd_rsp.tag <= reads[0].req.tag;
        end else begin
          rd_rsp_valid <= 1'b0;
        end
      end
      rd_req_ready <= $urandom_range(0, 99) < 70;

      // Check an item as it is taken
      if (item_valid && item_ready) begin
        logic from_failed;
        if (held[item.fw_buffer]) begin
          fail($sformatf("item names buffer %0d, which is still held", item.fw_buffer));
        end
        // Pass over the reads that failed, which must give no item
        from_failed = pdu_wanted_failed_item();
        if (from_failed) begin
          fail($sformatf("item of conn %0d built from a read of %h that got an error response",
                         item.conn, pdu_expect[0].addr));
          void'(pdu_expect.pop_front());
          failed_seen++;
        end
        while (!from_failed && pdu_expect.size() != 0 && pdu_expect[0].failed &&
               item.kind != TXW_REJECT) begin
          void'(pdu_expect.pop_front());
          failed_seen++;
        end
        if (from_failed) begin
        end else if (item.kind == TXW_FIRMWARE && item.status_replay) begin
          read_expect_t  wanted;
          status_entry_t entry;
          replays_seen++;
          if (pdu_expect.size() == 0 || !pdu_expect[0].replay) begin
            fail("replay item without a replay");
          end else begin
            wanted = pdu_expect.pop_front();
            entry = dram_entry(wanted.addr);
            if (item.conn !== wanted.pdu.conn || item.data_addr !== entry.data_addr ||
                item.length !== entry.data_len || item.fill_stat_sn !== 1'b0 ||
                item.advance_stat_sn !== 1'b0 || item.fill_cmd_sn !== 1'b1) begin
              fail($sformatf("replay item conn %0d addr %h len %0d, expected conn %0d addr %h len %0d",
                             item.conn, item.data_addr, item.length, wanted.pdu.conn,
                             entry.data_addr, entry.data_len));
            end
            if (bhs !== entry.bhs) begin
              fail($sformatf("header of the replay of entry %h differs from DRAM", wanted.addr));
            end
          end
        end else if (item.kind == TXW_FIRMWARE) begin
          fw_pdu_t pdu;
          pdus_seen++;
          if (pdu_expect.size() == 0 || pdu_expect[0].replay) begin
            fail("firmware item without a submission");
          end else begin
            read_expect_t wanted;
            wanted = pdu_expect.pop_front();
            pdu = wanted.pdu;
            if (item.conn !== pdu.conn || item.data_addr !== pdu.addr + addr_t'(BhsBytes) ||
                item.length !== pdu.data_len || item.fill_stat_sn !== pdu.fill_stat_sn ||
                item.advance_stat_sn !== pdu.advance_stat_sn ||
                item.fill_cmd_sn !== pdu.fill_cmd_sn || item.status_replay !== 1'b0) begin
              fail($sformatf("firmware item conn %0d addr %h len %0d, expected conn %0d addr %h len %0d",
                             item.conn, item.data_addr, item.length, pdu.conn,
                             pdu.addr + addr_t'(BhsBytes), pdu.data_len));
            end
            if (bhs !== dram_header(pdu.addr)) begin
              fail($sformatf("header of the submission at %h differs from DRAM", pdu.addr));
            end
          end
        end else if (item.kind == TXW_REJECT) begin
          reject_expect_t reject;
          rejects_seen++;
          if (reject_expect.size() == 0) begin
            fail("Reject item without a Reject");
          end else begin
            reject = reject_expect.pop_front();
            if (item.conn !== reject.work.conn || item.task_index !== reject.work.task_index ||
                item.itt !== reject.work.itt || item.reason !== reject.work.reason ||
                item.length !== pdu_len_t'(BhsBytes)) begin
              fail($sformatf("Reject item conn %0d itt %h reason %0d, expected conn %0d itt %h reason %0d",
                             item.conn, item.itt, item.reason, reject.work.conn, reject.work.itt,
                             reject.work.reason));
            end
            if (bhs !== reject.bhs) fail("header of a Reject differs from the one offered");
          end
        end else begin
          fail($sformatf("item of kind %0d", item.kind));
        end
        held[item.fw_buffer] = 1'b1;
        holds.push_back('{buffer: item.fw_buffer, wait_cycles: $urandom_range(0, hold_max)});
      end
      if (item_valid && !item_ready) items_held++;
      item_ready <= $urandom_range(0, 99) < item_percent;

      // Release the header buffers after the build stage would have read them
      release_valid <= 1'b0;
      foreach (holds[index]) begin
        if (holds[index].wait_cycles != 0) holds[index].wait_cycles--;
      end
      if (holds.size() != 0 && holds[0].wait_cycles == 0) begin
        release_valid <= 1'b1;
        release_buffer <= holds[0].buffer;
        held[holds[0].buffer] = 1'b0;
        void'(holds.pop_front());
      end

      // Offer the next submission and Reject, each held until it is taken
      if (!(pdu_valid && !pdu_ready)) begin
        if (pdu_queue.size() != 0 && $urandom_range(0, 99) < offer_percent) begin
          pdu_valid <= 1'b1;
          pdu_data <= pdu_queue[0];
        end else begin
          pdu_valid <= 1'b0;
        end
      end
      if (!(replay_valid && !replay_ready)) begin
        if (replay_queue.size() != 0 && $urandom_range(0, 99) < offer_percent) begin
          replay_valid <= 1'b1;
          replay_data <= replay_queue[0];
        end else begin
          replay_valid <= 1'b0;
        end
      end
      if (!(reject_valid && !reject_ready)) begin
        if (reject_source.size() != 0 && $urandom_range(0, 99) < reject_percent) begin
          reject_valid <= 1'b1;
          reject_work <= reject_source[0].work;
          reject_bhs <= reject_source[0].bhs;
        end else begin
          reject_valid <= 1'b0;
        end
      end
    end
  end

  // Point the header read at the offered item, as the build stage does
  assign bhs_select = item.fw_buffer;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("pdus=%d", pdu_target)) pdu_target = 2000;
    if (!$value$plusargs("rejects=%d", reject_target)) reject_target = 1000;
    if (!$value$plusargs("offer=%d", offer_percent)) offer_percent = 60;
    if (!$value$plusargs("reject=%d", reject_percent)) reject_percent = 30;
    if (!$value$plusargs("beat=%d", beat_percent)) beat_percent = 70;
    if (!$value$plusargs("item=%d", item_percent)) item_percent = 70;
    if (!$value$plusargs("hold=%d", hold_max)) hold_max = 6;
    if (!$value$plusargs("replays=%d", replay_target)) replay_target = 0;
    if (!$value$plusargs("error=%d", error_percent)) error_percent = 0;
    void'($urandom(seed));
    $display("tb_pdutx_fwread: seed %0d, %0d submissions, %0d replays, %0d Rejects, beats %0d%%, items %0d%%, failed reads %0d%%",
             seed, pdu_target, replay_target, reject_target, beat_percent, item_percent,
             error_percent);
    for (int unsigned index = 0; index < pdu_target; index++) pdu_queue.push_back(random_pdu());
    for (int unsigned index = 0; index < replay_target; index++) begin
      replay_queue.push_back(random_replay());
    end
    for (int unsigned index = 0; index < reject_target; index++) begin
      reject_source.push_back(random_reject());
    end
    for (int unsigned index = 0; index < FwBufferCount; index++) held[index] = 1'b0;

    // Hold the unit disabled for a while after reset, with both sources offering
    enable = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    enable <= 1'b1;

    // Run until every input has been taken and answered and every buffer is back
    while (pdu_queue.size() != 0 || replay_queue.size() != 0 || rejects_seen < reject_target ||
           reads_issued != pdus_taken + replays_taken || reads.size() != 0 || busy ||
           holds.size() != 0) begin
      @(posedge clk);
      if (cycle % 20000 == 0) begin
        $display("tb_pdutx_fwread: cycle %0d, %0d submissions, %0d replays and %0d Rejects out",
                 cycle, pdus_seen, replays_seen, rejects_seen);
      end
      if (cycle > 100 * longint'(pdu_target + replay_target + reject_target) + 10000) begin
        fail($sformatf("timed out with %0d of %0d submissions and %0d of %0d Rejects out",
                       pdus_seen, pdu_target, rejects_seen, reject_target));
        break;
      end
    end
    repeat (4) @(posedge clk);

    // Count the failed reads that gave no item
    while (pdu_expect.size() != 0 && pdu_expect[0].failed) begin
      void'(pdu_expect.pop_front());
      failed_seen++;
    end

    $display("tb_pdutx_fwread: %0d reads, %0d beats, %0d items held for ready", reads_issued,
             beats_sent, items_held);
    $display("tb_pdutx_fwread: %0d reads failed with %0d error beats, %0d dropped", reads_failed,
             error_beats, failed_seen);
    $display("tb_pdutx_fwread: %0d Rejects taken beside a response beat, %0d of them a last beat",
             beat_meets, last_beat_meets);
    if (pdus_seen + replays_seen + failed_seen != pdu_target + replay_target ||
        failed_seen != reads_failed || rejects_seen != reject_target || pdu_expect.size() != 0) begin
      fail($sformatf("%0d submissions, %0d replays, %0d failed reads and %0d Rejects out, expected %0d, %0d with %0d failed, and %0d",
                     pdus_seen, replays_seen, failed_seen, rejects_seen, pdu_target,
                     replay_target, reads_failed, reject_target));
    end
    if (error_percent != 0 && reads_failed == 0) fail("no read failed");
    if (pdu_target != 0 && reject_target != 0 && last_beat_meets == 0) begin
      fail("no Reject met a last response beat");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
