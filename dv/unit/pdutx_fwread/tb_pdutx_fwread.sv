// Firmware header fetch testbench

// The model indexes and counts with plain integers
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL

module tb_pdutx_fwread;
  import cw_pkg::*;
  import cw_pdutx_pkg::*;

  localparam int unsigned BeatBytes = AxiDataWidth / 8;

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
  longint unsigned cycle = 0;
  int unsigned errors = 0;

  // Unit ports
  logic                  enable;
  logic                  pdu_valid;
  logic                  pdu_ready;
  fw_pdu_t               pdu_data;
  logic                  replay_ready;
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
      .status_ring_base('0),
      .replay_valid    (1'b0),
      .replay_ready    (replay_ready),
      .replay_data     ('0),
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

  // Reference model: submissions and Rejects in the order they were taken
  typedef struct {
    fw_pdu_t pdu;
  } pdu_expect_t;

  typedef struct {
    tx_work_t            work;
    logic [BhsWidth-1:0] bhs;
  } reject_expect_t;

  typedef struct {
    dma_req_t    req;
    int unsigned beats;
    int unsigned sent;
  } read_t;

  typedef struct {
    fw_buffer_t  buffer;
    int unsigned wait_cycles;
  } hold_t;

  fw_pdu_t        pdu_queue[$];
  reject_expect_t reject_source[$];
  fw_pdu_t        pdu_expect[$];
  reject_expect_t reject_expect[$];
  read_t          reads[$];
  hold_t          holds[$];
  logic           held[FwBufferCount];

  int unsigned pdus_taken = 0;
  int unsigned rejects_taken = 0;
  int unsigned pdus_seen = 0;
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

  function automatic axi_data_t dram_beat(addr_t address);
    axi_data_t beat;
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

  // Offer the sources, answer the reads and take the items
  always @(posedge clk) begin
    if (!rst_n) begin
      pdu_valid <= 1'b0;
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
      if (!enable && (pdu_ready || reject_ready)) fail("input taken while not enabled");

      // Take a submission
      if (pdu_valid && pdu_ready) begin
        pdu_expect.push_back(pdu_queue.pop_front());
        pdus_taken++;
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
        read_t read;
        fw_pdu_t pdu;
        if (pdus_taken <= reads_issued) begin
          fail("read request without a submission");
        end else begin
          pdu = pdu_expect[reads_issued - pdus_seen];
          if (rd_req.addr !== pdu.addr || rd_req.len !== dma_len_t'(BhsBytes) ||
              rd_req.region !== REGION_CONTROL || rd_req.conn !== pdu.conn) begin
            fail($sformatf("read request addr %h len %0d conn %0d, expected addr %h conn %0d",
                           rd_req.addr, rd_req.len, rd_req.conn, pdu.addr, pdu.conn));
          end
        end
        read.req = rd_req;
        read.beats = (rd_req.addr[3:0] + BhsBytes + BeatBytes - 1) / BeatBytes;
        read.sent = 0;
        reads.push_back(read);
        reads_issued++;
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
          beat_addr = {reads[0].req.addr[AxiAddrWidth-1:4], 4'd0} +
              addr_t'(reads[0].sent * BeatBytes);
          rd_rsp_valid <= 1'b1;
          rd_rsp.data <= dram_beat(beat_addr);
          rd_rsp.last <= reads[0].sent + 1 == reads[0].beats;
          rd_rsp.error <= 1'b0;
          rd_rsp.tag <= reads[0].req.tag;
        end else begin
          rd_rsp_valid <= 1'b0;
        end
      end
      rd_req_ready <= $urandom_range(0, 99) < 70;

      // Check an item as it is taken
      if (item_valid && item_ready) begin
        if (held[item.fw_buffer]) begin
          fail($sformatf("item names buffer %0d, which is still held", item.fw_buffer));
        end
        if (item.kind == TXW_FIRMWARE) begin
          fw_pdu_t pdu;
          pdus_seen++;
          if (pdu_expect.size() == 0) begin
            fail("firmware item without a submission");
          end else begin
            pdu = pdu_expect.pop_front();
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
    void'($urandom(seed));
    $display("tb_pdutx_fwread: seed %0d, %0d submissions, %0d Rejects, beats %0d%%, items %0d%%",
             seed, pdu_target, reject_target, beat_percent, item_percent);
    for (int unsigned index = 0; index < pdu_target; index++) pdu_queue.push_back(random_pdu());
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

    // Run until every submission and Reject has come out and every buffer is back
    while (pdus_seen < pdu_target || rejects_seen < reject_target || busy || holds.size() != 0) begin
      @(posedge clk);
      if (cycle % 20000 == 0) begin
        $display("tb_pdutx_fwread: cycle %0d, %0d submissions and %0d Rejects out", cycle,
                 pdus_seen, rejects_seen);
      end
      if (cycle > 100 * longint'(pdu_target + reject_target) + 10000) begin
        fail($sformatf("timed out with %0d of %0d submissions and %0d of %0d Rejects out",
                       pdus_seen, pdu_target, rejects_seen, reject_target));
        break;
      end
    end
    repeat (4) @(posedge clk);

    $display("tb_pdutx_fwread: %0d reads, %0d beats, %0d items held for ready", reads_issued,
             beats_sent, items_held);
    $display("tb_pdutx_fwread: %0d Rejects taken beside a response beat, %0d of them a last beat",
             beat_meets, last_beat_meets);
    if (pdus_seen != pdu_target || rejects_seen != reject_target) begin
      fail($sformatf("%0d submissions and %0d Rejects out, expected %0d and %0d", pdus_seen,
                     rejects_seen, pdu_target, reject_target));
    end
    if (pdu_target != 0 && reject_target != 0 && last_beat_meets == 0) begin
      fail("no Reject met a last response beat");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
