// Firmware PDU header fetch

module cw_pdutx_fwread
  import cw_pkg::*;
  import cw_pdutx_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           enable,
    // firmware submissions
    input  logic                           pdu_valid,
    output logic                           pdu_ready,
    input  fw_pdu_t                        pdu_data,
    // status replays from erl
    input  addr_t                          status_ring_base,
    input  logic                           replay_valid,
    output logic                           replay_ready,
    input  tx_work_t                       replay_data,
    input  logic           [ConnCount-1:0] writes_open,
    // Rejects from erl with the header they carry
    input  logic                           reject_valid,
    output logic                           reject_ready,
    input  tx_work_t                       reject_work,
    input  logic           [ BhsWidth-1:0] reject_bhs,
    // header reads
    output logic                           rd_req_valid,
    input  logic                           rd_req_ready,
    output dma_req_t                       rd_req,
    input  logic                           rd_rsp_valid,
    output logic                           rd_rsp_ready,
    // Reads return in request order, so the tag is not read
    // verilator lint_off UNUSEDSIGNAL
    (* maybe_unused *)
    input  dma_read_data_t                 rd_rsp,
    // verilator lint_on UNUSEDSIGNAL
    // items to the work lists
    output logic                           item_valid,
    input  logic                           item_ready,
    output item_t                          item,
    // headers for the build stage
    input  fw_buffer_t                     bhs_select,
    output logic           [ BhsWidth-1:0] bhs,
    input  logic                           release_valid,
    input  fw_buffer_t                     release_buffer,
    output logic                           busy
);

  localparam int unsigned GatherWidth = 4 * AxiDataWidth;
  localparam int unsigned StatSnByte = 24;

  logic       [FwBufferCount-1:0] used_q;
  logic       [     BhsWidth-1:0] buffer_q       [FwBufferCount];
  fw_buffer_t                     free_buffer;
  logic                           free_available;

  // Request register
  logic                           req_valid_q;
  dma_req_t                       req_q;
  fw_pdu_t                        pdu_q;
  logic                           replay_q;
  sn_t                            stat_sn_q;
  fw_buffer_t                     buffer_index_q;
  logic                           accept;
  logic                           take_pdu;
  logic                           take_replay;
  logic                           replay_clear;
  logic                           replay_turn_q;
  logic                           request_ready;
  addr_t                          replay_addr;

  // Reads in flight, in request order
  typedef struct packed {
    fw_pdu_t    pdu;
    logic       replay;
    sn_t        stat_sn;
    fw_buffer_t buffer;
  } pending_t;

  logic                            pending_push_ready;
  logic                            pending_valid;
  pending_t                        pending_head;
  logic          [            2:0] pending_count;
  logic          [GatherWidth-1:0] gather_q;
  logic          [            1:0] beat_q;
  logic                            done_valid_q;
  pending_t                        done_q;
  logic                            last_beat;
  logic          [GatherWidth-1:0] gathered;
  status_entry_t                   entry;
  sn_t                             entry_stat_sn;
  logic                            entry_match;
  addr_t                           replay_data_addr_q;
  pdu_len_t                        replay_data_len_q;
  logic                            replay_match_q;
  logic                            done_drop;
  logic                            failed_q;
  logic                            read_failed;
  logic                            done_failed_q;
  logic                            take_reject;
  logic                            done_reject_q;
  tx_work_t                        done_work_q;

  // Pick the lowest free header buffer
  always_comb begin
    free_buffer = '0;
    free_available = 1'b0;
    for (int unsigned index = 0; index < FwBufferCount; index++) begin
      if (!used_q[index] && !free_available) begin
        free_buffer = fw_buffer_t'(index);
        free_available = 1'b1;
      end
    end
  end

  // A Reject needs no read, so it takes a buffer and the output register directly. It goes
  // ahead of a new read and of a response beat, so that no ready depends on rd_rsp_valid.
  assign take_reject = enable && reject_valid && free_available && !done_valid_q;
  assign reject_ready = take_reject;

  // Take a submission when a buffer and a pending place are free, firmware and replays in turn
  assign request_ready = enable && !req_valid_q && free_available && pending_push_ready &&
      !take_reject;
  assign take_pdu = request_ready && pdu_valid && !(replay_valid && replay_turn_q);
  // A replay waits while a status copy of its connection may still be on its way to DRAM
  assign replay_clear = !writes_open[replay_data.conn];
  assign take_replay = request_ready && replay_valid && replay_clear && !take_pdu;
  assign pdu_ready = request_ready && !(replay_valid && replay_turn_q);
  assign replay_ready = request_ready && replay_clear && !take_pdu;
  assign accept = take_pdu || take_replay;

  // Find the status ring entry of the replayed StatSN
  assign replay_addr = status_ring_base +
      (addr_t'({replay_data.conn, replay_data.sn[StatusRingShift-1:0]}) << StatusEntryShift);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_turn_q <= 1'b0;
    end else if (accept) begin
      replay_turn_q <= take_pdu;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (accept) begin
      req_valid_q <= 1'b1;
    end else if (rd_req_ready) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take_pdu) begin
      pdu_q <= pdu_data;
      replay_q <= 1'b0;
      stat_sn_q <= '0;
      buffer_index_q <= free_buffer;
      req_q.addr <= pdu_data.addr;
      req_q.len <= dma_len_t'(BhsBytes);
      req_q.tag <= dma_tag_t'(free_buffer);
      req_q.region <= REGION_CONTROL;
      req_q.conn <= pdu_data.conn;
    end
    if (take_replay) begin
      pdu_q <= '0;
      pdu_q.conn <= replay_data.conn;
      pdu_q.addr <= replay_addr;
      replay_q <= 1'b1;
      stat_sn_q <= replay_data.sn;
      buffer_index_q <= free_buffer;
      req_q.addr <= replay_addr;
      req_q.len <= dma_len_t'(TxSlotBytes);
      req_q.tag <= dma_tag_t'(free_buffer);
      req_q.region <= REGION_STATUS_RING;
      req_q.conn <= replay_data.conn;
    end
  end

  assign rd_req_valid = req_valid_q;
  assign rd_req = req_q;

  cw_fifo #(
      .Width($bits(pending_t)),
      .Depth(FwBufferCount)
  ) u_pending (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rd_req_valid && rd_req_ready),
      .push_ready(pending_push_ready),
      .push_data ({pdu_q, replay_q, stat_sn_q, buffer_index_q}),
      .pop_valid (pending_valid),
      .pop_ready (rd_rsp_valid && rd_rsp_ready && rd_rsp.last),
      .pop_data  (pending_head),
      .count     (pending_count)
  );

  // Gather the beats of one header, then drop the leading bytes
  assign rd_rsp_ready = !done_valid_q && pending_valid && !take_reject;
  assign last_beat = rd_rsp_valid && rd_rsp_ready && rd_rsp.last;
  always_comb begin
    gathered = gather_q;
    gathered[{beat_q, 7'd0}+:AxiDataWidth] = rd_rsp.data;
  end

  // Replay only an entry that still holds the StatSN asked for, because the ring wraps
  assign entry = status_entry_t'(gathered);
  always_comb begin
    for (int unsigned byte_index = 0; byte_index < 4; byte_index++) begin
      entry_stat_sn[(3-byte_index)*8+:8] = entry.bhs[(StatSnByte+byte_index)*8+:8];
    end
  end
  assign entry_match = entry.status_bearing && entry_stat_sn == pending_head.stat_sn;

  // Drop a read that got an AXI error response on any beat. dma reports the error, and erl stops
  // the connection.
  assign read_failed = failed_q || rd_rsp.error;
  assign done_drop = done_valid_q && (done_failed_q || (done_q.replay && !replay_match_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
      failed_q <= 1'b0;
      done_valid_q <= 1'b0;
    end else begin
      if (rd_rsp_valid && rd_rsp_ready) begin
        beat_q <= rd_rsp.last ? '0 : beat_q + 1'b1;
        failed_q <= !rd_rsp.last && read_failed;
      end
      if (last_beat || take_reject) begin
        done_valid_q <= 1'b1;
      end else if (item_ready || done_drop) begin
        done_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_rsp_valid && rd_rsp_ready) begin
      gather_q <= gathered;
    end
    if (last_beat) begin
      done_q <= pending_head;
      done_reject_q <= 1'b0;
      done_failed_q <= read_failed;
      buffer_q[pending_head.buffer] <= BhsWidth'(gathered >> (pending_head.pdu.addr[3:0] * 8));
      replay_data_addr_q <= entry.data_addr;
      replay_data_len_q <= entry.data_len;
      replay_match_q <= entry_match;
    end
    if (take_reject) begin
      done_q <= '{pdu: '0, replay: 1'b0, stat_sn: '0, buffer: free_buffer};
      done_reject_q <= 1'b1;
      done_failed_q <= 1'b0;
      done_work_q <= reject_work;
      buffer_q[free_buffer] <= reject_bhs;
    end
  end

  // Build the item
  always_comb begin
    item = '0;
    item.kind = TXW_FIRMWARE;
    item.conn = done_q.pdu.conn;
    item.data_addr = done_q.pdu.addr + addr_t'(BhsBytes);
    item.length = done_q.pdu.data_len;
    item.fill_stat_sn = done_q.pdu.fill_stat_sn;
    item.advance_stat_sn = done_q.pdu.advance_stat_sn;
    item.fill_cmd_sn = done_q.pdu.fill_cmd_sn;
    item.fw_buffer = done_q.buffer;

    // Send a replay as it was, with the command window of today
    if (done_q.replay) begin
      item.data_addr = replay_data_addr_q;
      item.length = replay_data_len_q;
      item.fill_stat_sn = 1'b0;
      item.advance_stat_sn = 1'b0;
      item.fill_cmd_sn = 1'b1;
      item.status_replay = 1'b1;
    end

    // A Reject keeps its work item, and its header waits in the buffer
    if (done_reject_q) begin
      item = '0;
      item.kind = TXW_REJECT;
      item.conn = done_work_q.conn;
      item.task_index = done_work_q.task_index;
      item.itt = done_work_q.itt;
      item.reason = done_work_q.reason;
      item.length = pdu_len_t'(BhsBytes);
      item.fw_buffer = done_q.buffer;
    end
  end
  assign item_valid = done_valid_q && !done_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q <= '0;
    end else begin
      for (int unsigned index = 0; index < FwBufferCount; index++) begin
        if ((accept || take_reject) && free_buffer == fw_buffer_t'(index)) begin
          used_q[index] <= 1'b1;
        end else if (release_valid && release_buffer == fw_buffer_t'(index)) begin
          used_q[index] <= 1'b0;
        end else if (done_drop && done_q.buffer == fw_buffer_t'(index)) begin
          used_q[index] <= 1'b0;
        end
      end
    end
  end

  // A replay reads only the connection and StatSN of its request, and a few fields of its entry
  logic unused_fields;
  assign unused_fields = ^{replay_data, done_q.stat_sn, entry, done_work_q};

  assign bhs = buffer_q[bhs_select];
  assign busy = req_valid_q || pending_count != '0 || done_valid_q;


endmodule
