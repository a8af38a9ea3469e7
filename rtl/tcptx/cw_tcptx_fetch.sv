// TCP transmit payload fetch, digests and checksum

module cw_tcptx_fetch
  import cw_pkg::*;
  import cw_tcptx_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input addr_t ring_base,

    // Connections whose slots pdutx is still writing, and connections that are stopped
    input logic [ConnCount-1:0] slot_writes,
    input logic [ConnCount-1:0] halted,

    // Segments and raw frames
    input  logic       desc_valid,
    input  seg_desc_t  desc,
    output logic       desc_pop,
    input  logic       raw_valid,
    input  raw_frame_t raw,
    output logic       raw_pop,

    // Payload reads
    output logic           req_valid,
    input  logic           req_ready,
    output dma_req_t       req,
    input  logic           rsp_valid,
    output logic           rsp_ready,
    // The tag only routes the beat to the fetch
    // verilator lint_off UNUSEDSIGNAL
    input  dma_read_data_t rsp,
    // verilator lint_on UNUSEDSIGNAL

    // Early payload beats
    output logic                                 early_look,
    output addr_t                                early_addr,
    output prefetch_end_t early_end,
    input  logic                                 early_hit,
    input  prefetch_entry_t                      early_hit_entry,
    output prefetch_entry_t                      early_entry,
    output prefetch_beat_t early_beat,
    input  logic                                 early_ready,
    input  logic                                 early_error,
    input  axi_data_t                            early_data,
    output logic                                 early_release,

    // Data digest write-back
    cw_dma_wr_if.client dma_wr,

    // Staging buffer
    output logic               stage_write,
    output stage_addr_t        stage_address,
    output mac_data_t          stage_data,
    input  logic               release_valid,
    input  logic        [12:0] release_beats,

    // Staged frames, the record as the frame starts and its sum once it is staged
    output logic        meta_valid,
    input  logic        meta_ready,
    output frame_meta_t meta,
    output logic        sum_valid,
    input  logic        sum_ready,
    output frame_sum_t  sum,

    output logic [13:0] reserved,
    output logic idle
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned BeatCountWidth = 13;
  localparam pdu_len_t BhsEnd = pdu_len_t'(BhsBytes);
  localparam logic [3:0] LaneCount = 4'd8;
  localparam logic [31:0] CrcSeed = 32'hFFFF_FFFF;
  localparam int unsigned DigestFieldOffset = 56;

  typedef struct packed {
    seg_desc_t                 desc;
    pdu_len_t                  seg_end;
    pdu_len_t                  data_start;
    pdu_len_t                  data_end;
    pdu_len_t                  pad_end;
    pdu_len_t                  wire_end;
    logic                      data_phase;
    logic                      bhs_phase;
    logic                      hd_phase;
    logic                      pad_phase;
    logic                      dd_phase;
    logic                      crc_enable;
    logic                      crc_from_start;
    logic                      crc_finish;
    addr_t                     slot_addr;
    addr_t                     dma_addr;
    dma_len_t                  dma_len;
    logic [BeatCountWidth-1:0] beats;
    // payload beats taken from an early read instead of a DMA read of its own
    logic                          from_early;
    prefetch_entry_t               early_entry;
    prefetch_end_t   early_end;
    prefetch_beat_t  early_first;
    prefetch_beat_t  early_last;
  } job_t;

  typedef enum logic [3:0] {
    PH_IDLE,
    PH_START,
    PH_BHS,
    PH_HD,
    PH_DATA,
    PH_PAD,
    PH_DD,
    PH_WRITE_BACK,
    PH_FLUSH,
    PH_META
  } phase_e;

  // Lanes [lo, hi) of a window of bytes at base that fall inside [start, finish)
  function automatic logic [7:0] lane_range(pdu_len_t start, pdu_len_t finish, pdu_len_t base,
                                            logic [3:0] width);
    logic [3:0] lo;
    logic [3:0] hi;
    pdu_len_t from_start;
    pdu_len_t from_finish;
    from_start = start - base;
    from_finish = finish - base;
    lo = start <= base ? 4'd0 : (from_start >= pdu_len_t'(width) ? width : from_start[3:0]);
    hi = finish <= base ? 4'd0 : (from_finish >= pdu_len_t'(width) ? width : from_finish[3:0]);
    return {lo, hi};
  endfunction

  function automatic mac_keep_t lane_mask(logic [3:0] lo, logic [3:0] hi);
    mac_keep_t mask;
    for (int unsigned lane = 0; lane < MacKeepWidth; lane++) begin
      mask[lane] = 4'(lane) >= lo && 4'(lane) < hi;
    end
    return mask;
  endfunction

  // ------------------------------------------------------------------------
  // Layout of the segment within the slot
  // ------------------------------------------------------------------------
  logic                            layout1_valid_q;
  job_t                            layout1_q;
  logic                            layout2_valid_q;
  job_t                            layout2_q;
  job_t                            layout2_next;
  logic                            layout_advance;
  logic                            take_desc;
  logic                            take_raw;
  logic                            queue_ready;
  logic                            queue_valid;
  job_t                            queue_head;
  logic                            queue_pop;
  logic                            issue;
  logic                            space_ok;
  logic [        BeatCountWidth:0] reserved_q;
  logic [$clog2(QueueDepth+1)-1:0] unused_queue_count;

  assign layout_advance = !layout2_valid_q || issue;
  assign take_desc = layout_advance && desc_valid;
  assign take_raw = layout_advance && !desc_valid && raw_valid;
  assign desc_pop = take_desc;
  assign raw_pop = take_raw;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      layout1_valid_q <= 1'b0;
      layout2_valid_q <= 1'b0;
    end else if (layout_advance) begin
      layout1_valid_q <= take_desc || take_raw;
      layout2_valid_q <= layout1_valid_q;
    end
  end

  // Place the pieces of the slot on the wire
  always_ff @(posedge clk) begin
    if (layout_advance) begin
      layout1_q <= '0;
      if (take_desc) begin
        layout1_q.desc <= desc;
        layout1_q.slot_addr <= ring_base + (addr_t'(desc.slot_index) << SlotShift);
        layout1_q.seg_end <= desc.offset + pdu_len_t'(desc.len);
        layout1_q.data_start <= BhsEnd +
            (desc.slot.header_digest_on ? pdu_len_t'(DigestBytes) : '0);
        layout1_q.data_end <= BhsEnd + (desc.slot.header_digest_on ? pdu_len_t'(DigestBytes) : '0) +
            desc.slot.data_len;
        layout1_q.beats <= BeatCountWidth'(
            ((desc.kind == SEG_DATA ? 15'(desc.len) : 15'd0) + 15'd7) >> 3);
      end else begin
        layout1_q.desc.kind <= SEG_RAW;
        layout1_q.desc.raw_addr <= raw.addr;
        layout1_q.desc.len <= payload_len_t'(raw.len);
        layout1_q.beats <= BeatCountWidth'((15'(raw.len) + 15'd7) >> 3);
      end
    end
  end

  always_comb begin
    begin
      job_t     j;
      pdu_len_t pad;
      pdu_len_t data_first;
      pdu_len_t data_last;
      j = layout1_q;
      pad = pdu_len_t'(pad_bytes(j.desc.slot.data_len[1:0]));
      j.pad_end = j.data_end + pad;
      j.wire_end = j.data_end + pad +
          ((j.desc.slot.data_digest_on && j.desc.slot.data_len != '0) ?
           pdu_len_t'(DigestBytes) : '0);
      data_first = j.desc.offset > j.data_start ? j.desc.offset : j.data_start;
      data_last = j.seg_end < j.data_end ? j.seg_end : j.data_end;
      if (j.desc.kind == SEG_RAW) begin
        j.data_phase = j.desc.len != '0;
        j.dma_addr = j.desc.raw_addr;
        j.dma_len = dma_len_t'(j.desc.len);
      end else if (j.desc.kind == SEG_DATA && j.desc.len != '0) begin
        j.data_phase = data_first < data_last;
        j.bhs_phase = j.desc.offset < j.data_start;
        j.hd_phase = j.desc.slot.header_digest_on && j.desc.offset < j.data_start &&
            j.seg_end > BhsEnd;
        j.pad_phase = j.seg_end > j.data_end && j.desc.offset < j.data_end + pad;
        j.dd_phase = j.wire_end != j.data_end + pad && j.seg_end > j.data_end + pad;
        j.dma_addr = j.desc.slot.data_addr + addr_t'(pdu_len_t'(data_first - j.data_start));
        j.dma_len = dma_len_t'(data_last - data_first);
        j.early_end = prefetch_end_t'(j.desc.slot.data_addr[3:0]) +
            prefetch_end_t'(data_last - j.data_start);
        j.early_first = prefetch_beat_t'((prefetch_end_t'(j.desc.slot.data_addr[3:0]) +
                                            prefetch_end_t'(data_first - j.data_start)) >> 4);
        j.early_last = prefetch_beat_t'((j.early_end - 1'b1) >> 4);
        j.crc_enable = j.desc.first_tx && j.desc.slot.data_digest_on;
        j.crc_from_start = data_first == j.data_start;
        // The digest covers the zero pad too, so it is complete in the segment with the last pad byte
        j.crc_finish = j.desc.first_tx && j.desc.slot.data_digest_on &&
            j.desc.slot.data_len != '0 && j.desc.offset < j.pad_end && j.seg_end >= j.pad_end;
      end
      layout2_next = j;
    end
  end

  always_ff @(posedge clk) begin
    if (layout_advance) begin
      layout2_q <= layout2_next;
    end
  end

  // Reserve staging space and issue the payload read, unless an early read holds the bytes
  logic use_early;
  logic direct_valid;
  dma_req_t direct_req;
  logic held_valid_q;
  dma_req_t held_req_q;
  job_t issue_job;

  assign space_ok = (reserved_q + (BeatCountWidth + 1)'(layout2_q.beats)) <=
      (BeatCountWidth + 1)'(StageDepth);
  assign early_look = issue && layout2_q.desc.kind == SEG_DATA && layout2_q.data_phase;
  assign early_addr = layout2_q.desc.slot.data_addr;
  assign early_end = layout2_q.early_end;
  assign use_early = layout2_q.desc.kind == SEG_DATA && layout2_q.data_phase && early_hit;
  assign direct_valid = layout2_valid_q && layout2_q.data_phase && space_ok && queue_ready &&
      !use_early && !held_valid_q;

  // The job is queued as its read is presented, taken or not. A read that is not taken waits
  // in the held register, so req_ready only loads held_valid_q and never the job queue.
  assign issue = layout2_valid_q && space_ok && queue_ready &&
      (!layout2_q.data_phase || use_early || !held_valid_q);

  always_comb begin
    issue_job = layout2_q;
    issue_job.from_early = use_early;
    issue_job.early_entry = early_hit_entry;
  end
  assign direct_req.addr = layout2_q.dma_addr;
  assign direct_req.len = layout2_q.dma_len;
  assign direct_req.tag = dma_tag_t'(1);
  assign direct_req.region = layout2_q.desc.kind == SEG_RAW ? REGION_FW_RING :
      (layout2_q.desc.kind == SEG_DATA ? REGION_TASK_BUFFER : REGION_TX_RING);
  assign direct_req.conn = layout2_q.desc.conn;

  // Hold a presented read until it is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
    end else begin
      held_valid_q <= req_valid && !req_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (!held_valid_q) begin
      held_req_q <= direct_req;
    end
  end

  assign req_valid = held_valid_q || direct_valid;
  assign req = held_valid_q ? held_req_q : direct_req;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + (issue ? (BeatCountWidth + 1)'(layout2_q.beats) : '0) -
          (release_valid ? (BeatCountWidth + 1)'(release_beats) : '0);
    end
  end

  cw_fifo #(
      .Width($bits(job_t)),
      .Depth(QueueDepth)
  ) u_job_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue),
      .push_ready(queue_ready),
      .push_data (issue_job),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_head),
      .count     (unused_queue_count)
  );

  // ------------------------------------------------------------------------
  // Assembly of the payload
  // ------------------------------------------------------------------------
  phase_e             phase_q;
  job_t               job_q;
  logic        [ 2:0] word_q;
  logic               half_q;
  logic        [16:0] position_q;
  logic        [31:0] crc_q;
  logic        [31:0] header_crc_q;
  logic               error_q;
  logic        [15:0] sum_q;
  stage_addr_t        write_pointer_q;
  stage_addr_t        start_q;
  logic               chunk_valid;
  mac_data_t          chunk_data;
  logic        [ 3:0] chunk_lo;
  logic        [ 3:0] chunk_hi;
  logic               step;
  logic               packer_ready;
  logic               packer_valid;
  mac_data_t          packer_data;
  logic        [ 3:0] packer_count;
  logic               packer_empty;
  logic               flush;
  logic        [31:0] crc_next;
  logic        [31:0] header_crc_next;
  logic        [15:0] sum_next;
  logic        [31:0] table_data;
  logic               table_write;
  logic        [31:0] digest;
  logic               write_back_busy;
  logic        [16:0] half_base;
  logic        [16:0] data_hi;
  logic               beat_valid;
  axi_data_t          beat_data;
  logic               beat_last;
  logic               beat_error;
  prefetch_beat_t early_beat_q;

  // Payload beats come from the DMA read or from the early read
  assign early_entry = job_q.early_entry;
  assign early_beat = early_beat_q;
  assign beat_valid = job_q.from_early ? early_ready : rsp_valid;
  assign beat_data = job_q.from_early ? early_data : rsp.data;
  assign beat_last = job_q.from_early ? early_beat_q == job_q.early_last : rsp.last;
  assign beat_error = job_q.from_early ? early_error : rsp.error;
  assign early_release = phase_q == PH_DATA && step && half_q && beat_last && job_q.from_early;

  assign queue_pop = phase_q == PH_IDLE && queue_valid;

  // Running data digest per connection, kept across segments of one slot, in one register
  // file macro rather than 2,048 flops
  cw_sram_1r1w #(
      .Depth(ConnCount),
      .Width(32),
      .Macro(1'b1)
  ) u_crc_table (
      .clk          (clk),
      .write_enable (table_write),
      .write_address(job_q.desc.conn),
      .write_data   (crc_q),
      .read_enable  (queue_pop),
      .read_address (queue_head.desc.conn),
      .read_data    (table_data)
  );

  // Chunk of the current phase
  assign half_base = position_q + (half_q ? 17'd8 : 17'd0);
  assign data_hi   = 17'(job_q.dma_len) - half_base;

  always_comb begin
    logic [7:0] range;
    chunk_valid = 1'b0;
    chunk_data = '0;
    range = '0;
    case (phase_q)
      PH_BHS: begin
        chunk_valid = 1'b1;
        chunk_data = job_q.desc.slot.bhs[{word_q, 6'd0}+:64];
        range =
            lane_range(job_q.desc.offset, job_q.seg_end, pdu_len_t'({word_q, 3'b000}), LaneCount);
      end
      PH_HD: begin
        chunk_valid = 1'b1;
        chunk_data = {32'h0, ~header_crc_q};
        range = lane_range(job_q.desc.offset, job_q.seg_end, BhsEnd, 4'(DigestBytes));
      end
      PH_DATA: begin
        chunk_valid = beat_valid;
        chunk_data = half_q ? beat_data[127:64] : beat_data[63:0];
        // lanes before the first requested byte and after the last are skipped
        range[7:4] = half_base[16] ? (half_base <= 17'h1FFF8 ? 4'd8 : 4'(-half_base)) : 4'd0;
        range[3:0] = (!half_base[16] && half_base >= 17'(job_q.dma_len)) ? 4'd0 :
            (data_hi >= 17'd8 ? 4'd8 : data_hi[3:0]);
      end
      PH_PAD: begin
        chunk_valid = 1'b1;
        range = lane_range(
          job_q.desc.offset,
          job_q.seg_end < job_q.pad_end ? job_q.seg_end : job_q.pad_end,
          job_q.data_end,
          4'd3
        );
      end
      PH_DD: begin
        chunk_valid = 1'b1;
        chunk_data = {32'h0, digest};
        range = lane_range(job_q.desc.offset, job_q.seg_end, job_q.pad_end, 4'(DigestBytes));
      end
      PH_IDLE, PH_START, PH_WRITE_BACK, PH_FLUSH, PH_META: ;
      default: ;
    endcase
    chunk_lo = range[7:4];
    chunk_hi = range[3:0] < range[7:4] ? range[7:4] : range[3:0];
  end

  assign step = chunk_valid && packer_ready;
  assign rsp_ready = phase_q == PH_DATA && half_q && packer_ready && !job_q.from_early;
  assign digest = job_q.desc.first_tx ? ~crc_q : job_q.desc.slot.data_digest;

  // Digests over the BHS and the data bytes
  cw_crc32c u_header_crc (
      .crc_in (header_crc_q),
      .data   (job_q.desc.slot.bhs[{word_q, 6'd0}+:64]),
      .keep   ('1),
      .crc_out(header_crc_next)
  );

  cw_crc32c u_data_crc (
      .crc_in (crc_q),
      .data   (chunk_data),
      .keep   (lane_mask(chunk_lo, chunk_hi)),
      .crc_out(crc_next)
  );

  cw_tcptx_packer u_packer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (step),
      .in_ready (packer_ready),
      .in_data  (chunk_data >> {chunk_lo, 3'b000}),
      .in_count (chunk_hi - chunk_lo),
      .flush    (flush),
      .out_valid(packer_valid),
      .out_ready(1'b1),
      .out_data (packer_data),
      .out_count(packer_count),
      .empty    (packer_empty)
  );

  assign flush = phase_q == PH_FLUSH;

  // Sum and stage the packed beats
  cw_csum u_sum (
      .sum_in (sum_q),
      .data   (packer_data),
      .keep   (lane_mask(4'd0, packer_count)),
      .sum_out(sum_next)
  );

  assign stage_write = packer_valid;
  assign stage_address = write_pointer_q;
  assign stage_data = packer_data;
  assign table_write = phase_q == PH_WRITE_BACK && job_q.crc_enable && !write_back_busy;

  // Step through the phases. The functions look at the phase flags of the job only.
  // verilator lint_off UNUSEDSIGNAL
  function automatic phase_e after_bhs(job_t j);
    if (j.hd_phase) return PH_HD;
    if (j.data_phase) return PH_DATA;
    if (j.pad_phase) return PH_PAD;
    if (j.dd_phase) return PH_DD;
    return PH_WRITE_BACK;
  endfunction

  function automatic phase_e after_data(job_t j);
    if (j.pad_phase) return PH_PAD;
    if (j.dd_phase) return PH_DD;
    return PH_WRITE_BACK;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= PH_IDLE;
      write_pointer_q <= '0;
      word_q <= '0;
      half_q <= 1'b0;
    end else begin
      if (packer_valid) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      case (phase_q)
        PH_IDLE: begin
          if (queue_pop) begin
            phase_q <= PH_START;
          end
        end
        PH_START: begin
          word_q <= '0;
          half_q <= 1'b0;
          if (!meta_ready) begin
            phase_q <= PH_START;
          end else if (job_q.bhs_phase) begin
            phase_q <= PH_BHS;
          end else if (job_q.data_phase) begin
            phase_q <= PH_DATA;
          end else begin
            phase_q <= after_data(job_q);
          end
        end
        PH_BHS: begin
          if (step) begin
            word_q <= word_q + 1'b1;
            if (word_q == 3'd5) begin
              phase_q <= after_bhs(job_q);
            end
          end
        end
        PH_HD: begin
          if (step) begin
            phase_q <= job_q.data_phase ? PH_DATA : after_data(job_q);
          end
        end
        PH_DATA: begin
          if (step) begin
            half_q <= !half_q;
            if (half_q && beat_last) begin
              phase_q <= after_data(job_q);
            end
          end
        end
        PH_PAD: begin
          if (step) begin
            phase_q <= job_q.dd_phase ? PH_DD : PH_WRITE_BACK;
          end
        end
        PH_DD: begin
          if (step) begin
            phase_q <= PH_WRITE_BACK;
          end
        end
        PH_WRITE_BACK: begin
          if (!write_back_busy) begin
            phase_q <= PH_FLUSH;
          end
        end
        PH_FLUSH: begin
          if (packer_empty) begin
            phase_q <= PH_META;
          end
        end
        PH_META: begin
          if (sum_ready) begin
            phase_q <= PH_IDLE;
          end
        end
        default: phase_q <= PH_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      job_q <= queue_head;
      header_crc_q <= CrcSeed;
      error_q <= 1'b0;
      sum_q <= '0;
      start_q <= write_pointer_q;
    end else begin
      if (phase_q == PH_START) begin
        crc_q <= job_q.crc_from_start ? CrcSeed : table_data;
        position_q <= -17'(job_q.dma_addr[3:0]);
        early_beat_q <= job_q.early_first;
      end
      if (phase_q == PH_DATA && step && half_q) begin
        early_beat_q <= early_beat_q + 1'b1;
      end
      if (phase_q == PH_BHS && step) begin
        header_crc_q <= header_crc_next;
      end
      if (phase_q == PH_PAD && step && job_q.crc_enable) begin
        crc_q <= crc_next;
      end
      if (phase_q == PH_DATA && step) begin
        if (job_q.crc_enable) begin
          crc_q <= crc_next;
        end
        if (half_q) begin
          position_q <= position_q + 17'd16;
          error_q <= error_q || beat_error;
        end
      end
      if (packer_valid) begin
        sum_q <= sum_next;
      end
    end
  end

  // Write the data digest back into the slot once the data is complete. A stopped connection
  // gets no write-back, because its frames are dropped at the MAC and its ring may be handed to
  // a new use.
  logic wb_start;

  assign wb_start = phase_q == PH_WRITE_BACK && !write_back_busy && job_q.crc_finish &&
      !halted[job_q.desc.conn];

  logic            wb_request_q;
  logic            wb_raised_q;
  logic            wb_data_q;
  addr_t           wb_addr_q;
  conn_t           wb_conn_q;
  logic     [63:0] wb_word_q;
  // Only the last eight bytes of the slot are written back
  // verilator lint_off UNUSEDSIGNAL
  tx_slot_t        finished_slot;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    finished_slot = job_q.desc.slot;
    finished_slot.data_digest = ~crc_q;
    finished_slot.data_digest_valid = 1'b1;
  end

  assign write_back_busy = wb_request_q || wb_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_request_q <= 1'b0;
      wb_data_q <= 1'b0;
    end else begin
      if (wb_start) begin
        wb_request_q <= 1'b1;
      end else if (dma_wr.req_valid && dma_wr.req_ready) begin
        wb_request_q <= 1'b0;
        wb_data_q <= 1'b1;
      end else if (dma_wr.data_valid && dma_wr.data_ready) begin
        wb_data_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wb_start) begin
      wb_addr_q <= job_q.slot_addr + addr_t'(DigestFieldOffset);
      wb_conn_q <= job_q.desc.conn;
      wb_word_q <= finished_slot[TxSlotBytes*8-1-:64];
    end
  end

  // Hold the write-back while pdutx may still be writing the slot, so the two never cross. A
  // request once raised stays up.
  assign dma_wr.req_valid = wb_request_q && (wb_raised_q || !slot_writes[wb_conn_q]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_raised_q <= 1'b0;
    end else begin
      wb_raised_q <= dma_wr.req_valid && !dma_wr.req_ready;
    end
  end
  assign dma_wr.req.addr = wb_addr_q;
  assign dma_wr.req.len = dma_len_t'(8);
  assign dma_wr.req.tag = '0;
  assign dma_wr.req.region = REGION_TX_RING;
  assign dma_wr.req.conn = wb_conn_q;
  assign dma_wr.data_valid = wb_data_q;
  assign dma_wr.data.data = {wb_word_q, 64'h0};
  assign dma_wr.data.strb = 16'hFF00;
  assign dma_wr.data.last = 1'b1;

  // Hand the frame to the MAC side as it starts, so the header is prepared while the payload
  // is staged, and its sum once the last byte is in
  assign meta_valid = phase_q == PH_START;
  assign meta.kind = job_q.desc.kind;
  assign meta.conn = job_q.desc.conn;
  assign meta.seq = job_q.desc.seq;
  assign meta.flags = job_q.desc.flags;
  assign meta.ip_id = job_q.desc.ip_id;
  assign meta.hdr = job_q.desc.hdr;
  assign meta.len = job_q.desc.kind == SEG_DATA || job_q.desc.kind == SEG_RAW ? job_q.desc.len : '0;
  assign meta.start = start_q;
  assign sum_valid = phase_q == PH_META;
  assign sum.payload_sum = sum_q;
  assign sum.error = error_q;

  assign reserved = reserved_q;
  assign idle = !layout1_valid_q && !layout2_valid_q && !queue_valid && phase_q == PH_IDLE &&
      !write_back_busy && !held_valid_q;

  (* unused *) logic unused;
  assign unused = ^{unused_queue_count, dma_wr.done_valid, dma_wr.done};

endmodule
