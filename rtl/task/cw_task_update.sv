// Task engine update stage

module cw_task_update
  import cw_pkg::*;
  import cw_task_pkg::*;
(
    input  logic             clk,
    input  logic             free_clk,
    input  logic             rst_n,
    // Each stage reads only its own configuration fields
    // verilator lint_off UNUSEDSIGNAL
    input  cw_cfg_t          cfg,
    // verilator lint_on UNUSEDSIGNAL
    // issue stage registers and the record they read
    input  logic             stage_q,
    input  engine_source_e   stage_source_q,
    input  task_t            stage_task_q,
    input  eng_request_t     stage_request_q,
    input  pdu_end_t         stage_pdu_end_q,
    input  tx_done_t         stage_tx_done_q,
    input  backend_done_t    stage_backend_q,
    input  fw_completion_t   stage_fw_done_q,
    input  recover_t         stage_recover_q,
    input  logic [      3:0] stage_retire_generation_q,
    input  conn_t            stage_sweep_conn_q,
    input  recover_kind_e    stage_sweep_kind_q,
    input  sn_t              stage_sweep_sn_q,
    input  logic             sweep_noted_q,
    input  task_rec_t        current,
    input  ping_area_t       ping_current,
    // record write and R2T requests
    output task_rec_t        next,
    output logic             write_record,
    output logic             set_r2t,
    output logic             clear_r2t,
    output logic             hold_valid,
    // ping area of the staged connection
    output logic             ping_write,
    output conn_t            ping_write_conn,
    output ping_area_t       ping_write_data,
    // outputs of the engine
    output logic             hdr_rsp_push,
    output hdr_rsp_t         hdr_rsp,
    output logic             work_push,
    output tx_work_t         work,
    output logic             prefetch_push,
    output tx_prefetch_t     prefetch,
    output logic             fw_request_push,
    output fw_request_t      fw_request,
    output logic             submit_push,
    output backend_request_t submit,
    output logic             session_push,
    output sess_event_t      session_event,
    output logic             free_push,
    output logic             orphan_push,
    output conn_t            orphan_conn,
    output logic [     15:0] orphan_seconds
);

  // ---------------------------------------------------------------------------
  // Buffer and login slot addresses
  // ---------------------------------------------------------------------------
  conn_t   stage_conn;
  addr_t   buffer_addr;
  addr_t   record_addr;
  offset_t record_offset;
  addr_t   login_record_addr;
  addr_t   login_data_addr;
  addr_t   ping_data_addr;

  // Login slot of the request or of the PDU end
  assign stage_conn = stage_source_q == SOURCE_PDU_END ? stage_pdu_end_q.conn :
      stage_request_q.conn;

  cw_task_address u_address (
      .free_clk         (free_clk),
      .cfg              (cfg),
      .stage_task       (stage_task_q),
      .stage_conn       (stage_conn),
      .buffer_addr      (buffer_addr),
      .record_addr      (record_addr),
      .record_offset    (record_offset),
      .login_record_addr(login_record_addr),
      .login_data_addr  (login_data_addr),
      .ping_data_addr   (ping_data_addr)
  );

  // ---------------------------------------------------------------------------
  // Header requests
  // ---------------------------------------------------------------------------
  tx_work_t  work_default;
  task_rec_t request_next;
  logic      request_write;
  logic      request_hdr_rsp_push;
  hdr_rsp_t  request_hdr_rsp;
  logic      request_work_push;
  tx_work_t  request_work;
  logic      request_set_r2t;
  logic      request_deliver;
  logic      request_submit;
  logic      retire_generation_ok;

  // Transmit work of the staged task
  always_comb begin
    work_default = '0;
    work_default.conn = current.conn;
    work_default.task_index = stage_task_q;
    work_default.itt = current.itt;
    work_default.data_addr = buffer_addr;
  end

  cw_task_request u_request (
      .stage_request_q(stage_request_q),
      .stage_task_q   (stage_task_q),
      .current        (current),
      .work_default   (work_default),
      .buffer_addr    (buffer_addr),
      .record_offset  (record_offset),
      .login_data_addr(login_data_addr),
      .next           (request_next),
      .write_record   (request_write),
      .hdr_rsp_push   (request_hdr_rsp_push),
      .hdr_rsp        (request_hdr_rsp),
      .work_push      (request_work_push),
      .work           (request_work),
      .set_r2t        (request_set_r2t),
      .do_deliver     (request_deliver),
      .do_submit      (request_submit)
  );

  assign retire_generation_ok = current.generation == stage_retire_generation_q;

  // ---------------------------------------------------------------------------
  // Update stage
  // ---------------------------------------------------------------------------
  offset_t        r2t_length;
  offset_t        reassign_start;
  logic           reassign_sn_valid;

  always_comb begin
    offset_t remaining;
    remaining  = current.info.xfer_len - current.r2t_offset;
    r2t_length = remaining > current.params.max_burst ? current.params.max_burst : remaining;
  end

  // ---------------------------------------------------------------------------
  // R2T window
  // ---------------------------------------------------------------------------
  offset_t                  place_offset;
  offset_t                  place_length;
  offset_t                  unsol_start;
  logic                     place_unsolicited;
  logic    [R2tSlots-1:0]   slot_hit;
  logic    [R2tSlots-1:0]   slot_filled;
  logic                     place_hit;
  logic    [R2tSlots-1:0]   slot_past_start;
  logic    [R2tSlots-1:0]   slot_done;
  offset_t                  place_counted;
  offset_t                  bytes_missing;
  logic                     data_complete;
  logic                     gap_found;
  offset_t                  gap_length;
  logic                     unsol_filled;
  logic    [           3:0] oldest_slot;
  logic                     oldest_recovery;
  offset_t                  oldest_start;
  logic                     resend_recovery;
  offset_t                  resend_start;
  offset_t                  resend_stop;
  logic    [          15:0] window_now;
  logic    [          15:0] resend_back;
  logic                     window_room;
  logic                     window_room_retired;
  logic                     slot_free;
  offset_t                  gap_start;
  offset_t                  gap_from_next;
  offset_t                  gap_from_start;
  offset_t                  hit_start;

  // Find the range of a Data-Out or a lost range: a regular R2T of the window, or the
  // unsolicited part above the immediate data. Recovery R2Ts lie inside such a range.
  assign place_offset = stage_source_q == SOURCE_RECOVER ? stage_recover_q.offset :
      stage_pdu_end_q.offset;
  assign place_length = stage_source_q == SOURCE_RECOVER ? stage_recover_q.length :
      stage_pdu_end_q.length;
  assign unsol_start = immediate_end(current.info);
  assign place_unsolicited = place_offset < current.params.unsol_end &&
      place_offset >= unsol_start;

  // Compare with every slot at once and combine the per-slot results after the match, so that
  // no multiplexed range field feeds a compare or an adder
  always_comb begin
    offset_t hit_count;
    hit_count = '0;
    hit_start = '0;
    for (int unsigned k = 0; k < R2tSlots; k++) begin
      slot_hit[k] = current.r2t_slots[k].busy && !current.r2t_slots[k].recovery &&
          place_offset >= current.r2t_slots[k].start && place_offset < current.r2t_slots[k].stop;
      slot_past_start[k] = place_offset > current.r2t_slots[k].start;
      slot_filled[k] = current.r2t_slots[k].left <= place_length;
      slot_done[k] = current.r2t_slots[k].left == '0 || (slot_hit[k] && slot_filled[k]);
      hit_count = hit_count | (slot_hit[k] ?
          (slot_filled[k] ? current.r2t_slots[k].left : place_length) : '0);
      hit_start = hit_start | (slot_hit[k] ? current.r2t_slots[k].start : '0);
    end

    // Count a byte only while its range still waits for it, so a repeated one counts once
    if (place_hit) begin
      place_counted = hit_count;
    end else if (place_unsolicited) begin
      place_counted = unsol_filled ? current.unsol_left : place_length;
    end else begin
      place_counted = '0;
    end

    // A gap inside a sequence starts at data_next, or at the start of the range it falls in
    gap_from_start = place_hit ? place_offset - hit_start : place_offset - unsol_start;
  end

  assign place_hit = slot_hit != '0;
  assign unsol_filled = current.unsol_left <= place_length;
  assign bytes_missing = current.info.xfer_len - current.data_placed;
  assign data_complete = place_counted >= bytes_missing;

  // Keep the shorter of the two gap lengths. Only data fields wait for the length compare.
  assign gap_from_next = place_offset - current.data_next;
  always_comb begin
    logic next_above;
    next_above = gap_from_next < gap_from_start;
    gap_start = next_above ? current.data_next : place_hit ? hit_start : unsol_start;
    gap_length = next_above ? gap_from_next : gap_from_start;
    gap_found = place_offset > current.data_next &&
        (place_hit ? (slot_hit & slot_past_start) != '0 : place_offset > unsol_start);
  end

  assign oldest_slot = current.r2t_oldest[3:0];
  assign oldest_recovery = current.r2t_slots[oldest_slot].recovery;
  assign oldest_start = current.r2t_slots[oldest_slot].start;
  assign resend_recovery = current.r2t_slots[current.resend_sn[3:0]].recovery;
  assign resend_start = current.r2t_slots[current.resend_sn[3:0]].start;
  assign resend_stop = current.r2t_slots[current.resend_sn[3:0]].stop;
  assign window_now = window_count(current);
  assign resend_back = current.resend_sn - current.r2t_oldest;
  assign window_room = window_now < 16'(current.params.max_outstanding);
  assign window_room_retired = window_now <= 16'(current.params.max_outstanding);
  assign slot_free = window_now < 16'(R2tSlots);

  // Restart point of a reassigned WRITE: every byte below it has been placed
  assign reassign_start = current.unsol_left != '0 ? unsol_start :
      window_now != '0 ? oldest_start : current.r2t_offset;
  assign reassign_sn_valid = stage_recover_q.length != '0 &&
      stage_recover_q.length <= offset_t'(current.r2t_sn);

  // Ping area steps of the staged event
  logic ping_answer;
  logic ping_end;
  logic ping_echoed;
  logic ping_free;

  // The area is free again once ExpStatSN has passed the StatSN of the echo. ExpStatSN never
  // moves back, so the ping's own ExpStatSN is the newest the connection has sent.
  sn_t  ping_distance;
  logic ping_passed;

  assign ping_distance = stage_request_q.cmd_sn - ping_current.stat_sn;
  assign ping_passed = !ping_distance[$bits(sn_t)-1] && ping_distance != '0;
  assign ping_free = !ping_current.busy || (ping_current.echoed && ping_passed);

  // Count the drops of each connection in the task index bits above the connection, which an echo
  // carries to pdutx and its report brings back. A report of an echo sent before the last drop
  // then never marks the area of a later ping.
  localparam int unsigned DropCountWidth = TaskWidth - ConnWidth;
  typedef logic [DropCountWidth-1:0] drop_count_t;

  drop_count_t [ConnCount-1:0] drop_count_q;
  conn_t       report_conn;
  drop_count_t report_count;
  logic        report_current;
  logic        conn_dropped;

  assign report_conn = conn_t'(stage_tx_done_q.task_index);
  assign report_count = stage_tx_done_q.task_index[TaskWidth-1:ConnWidth];
  assign report_current = report_count == drop_count_q[report_conn];
  assign conn_dropped = stage_q && stage_source_q == SOURCE_RECOVER &&
      stage_recover_q.kind == RECOVER_CONN_DOWN;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_count_q <= '0;
    end else if (conn_dropped) begin
      drop_count_q[stage_recover_q.conn] <= drop_count_q[stage_recover_q.conn] + 1'b1;
    end
  end

  always_comb begin
    logic do_free;
    logic do_go;
    logic do_submit;
    logic do_r2t;
    logic do_deliver;
    logic deliver_submit;
    logic count_data;
    logic credit_data;
    logic window_pass;
    logic data_gap;
    logic recovery_sent;
    logic recovery_refused;
    logic recovery_wanted;
    offset_t recovery_offset;
    offset_t recovery_length;
    offset_t recovery_stop;
    logic unsol_done;
    logic end_task;
    logic reassign_task;
    logic oldest_done;
    logic retired;
    logic window_empty;

    next = current;
    write_record = 1'b0;
    ping_answer = 1'b0;
    ping_end = 1'b0;
    ping_echoed = 1'b0;
    ping_write = 1'b0;
    ping_write_data = '0;
    hdr_rsp_push = 1'b0;
    hdr_rsp = '0;
    work_push = 1'b0;
    prefetch_push = 1'b0;
    prefetch = '0;
    fw_request_push = 1'b0;
    fw_request = '0;
    submit_push = 1'b0;
    submit = '0;
    session_push = 1'b0;
    session_event = '0;
    free_push = 1'b0;
    hold_valid = 1'b0;
    set_r2t = 1'b0;
    clear_r2t = 1'b0;
    do_free = 1'b0;
    do_go = 1'b0;
    do_submit = 1'b0;
    do_r2t = 1'b0;
    do_deliver = 1'b0;
    deliver_submit = stage_source_q == SOURCE_REQUEST && stage_request_q.kind == ENG_DELIVER &&
        stage_request_q.submit;
    count_data = 1'b0;
    credit_data = 1'b0;
    window_pass = 1'b0;
    data_gap = 1'b0;
    recovery_sent = 1'b0;
    recovery_refused = 1'b0;
    recovery_wanted = 1'b0;
    recovery_offset = '0;
    recovery_length = '0;
    recovery_stop = '0;
    unsol_done = 1'b0;
    end_task = 1'b0;
    reassign_task = 1'b0;
    oldest_done = 1'b0;
    retired = 1'b0;
    window_empty = 1'b0;
    orphan_push = 1'b0;
    orphan_conn = stage_sweep_conn_q;
    orphan_seconds = current.params.retain_seconds;

    session_event.session = current.session;
    session_event.conn = current.conn;
    session_event.borrowed = current.immediate && !current.info.nop_reply;
    session_event.slot = current.cmd_sn[SlotWidth-1:0];
    session_event.immediate = current.immediate;
    session_event.retained = current.retained;
    session_event.hashed = !current.task_set_full;
    session_event.task_index = stage_task_q;

    work = work_default;

    if (stage_q) begin
      unique case (stage_source_q)
        SOURCE_REQUEST: begin
          next = request_next;
          write_record = request_write;
          hdr_rsp_push = request_hdr_rsp_push;
          hdr_rsp = request_hdr_rsp;
          if (stage_request_q.kind == ENG_PING) begin
            ping_answer = 1'b1;
          end
          work_push = request_work_push;
          work = request_work;
          set_r2t = request_set_r2t;
          do_deliver = request_deliver;
          do_submit = request_submit;
        end

        SOURCE_PDU_END: begin
          if (stage_pdu_end_q.ping) begin
            ping_end = 1'b1;
          end else if (stage_pdu_end_q.kind == HDR_NON_SCSI &&
              stage_pdu_end_q.data_sn[5:0] == OP_LOGIN_REQ) begin
            // Login Request: to firmware at once, unless its data digest failed
            if (stage_pdu_end_q.commit) begin
              fw_request_push = 1'b1;
              fw_request.kind = EXC_LOGIN;
              fw_request.conn = stage_pdu_end_q.conn;
              fw_request.session = login_session(stage_pdu_end_q.task_index);
              fw_request.record_addr = login_record_addr;
              fw_request.data_addr = login_data_addr;
              fw_request.data_len = 32'(stage_pdu_end_q.length);
            end
          end else if (!stage_pdu_end_q.task_valid) begin
            // Touch no record for a header that was answered without an entry
          end else if (stage_pdu_end_q.kind == HDR_DATA_OUT) begin
            if (current.state == TASK_ORDERING || current.state == TASK_COLLECTING) begin
              write_record = 1'b1;
              window_pass = 1'b1;
              if (stage_pdu_end_q.offset + stage_pdu_end_q.length > current.data_next) begin
                next.data_next = stage_pdu_end_q.offset + stage_pdu_end_q.length;
              end

              // Ask again for a range that the initiator skipped inside a sequence, at ERL 1
              // and 2. Only with DataPDUInOrder and DataSequenceInOrder both Yes does every byte
              // arrive in offset order, so that a skip is a gap. DataSN 0 starts a sequence and
              // is never judged. A Data-Out that failed its digest moves data_next on too,
              // because erl asks for its range. Only a placed Data-Out reveals a gap, because the
              // range below a refused one is still on its way.
              data_gap = stage_pdu_end_q.commit && stage_pdu_end_q.data_sn != '0 &&
                  current.params.in_order && gap_found &&
                  current.params.erl != 2'd0 && !current.ending &&
                  (place_hit || place_unsolicited);
              if (data_gap) begin
                recovery_wanted = 1'b1;
                recovery_offset = gap_start;
                recovery_length = gap_length;
                recovery_stop = stage_pdu_end_q.offset;
              end
              count_data = stage_pdu_end_q.commit;
              credit_data = stage_pdu_end_q.commit;
            end
          end else if (current.state == TASK_PROVISIONAL && current.conn == stage_pdu_end_q.conn &&
                       stage_pdu_end_q.kind != HDR_SNACK) begin
            write_record = 1'b1;
            if (stage_pdu_end_q.commit) begin
              // Commit: the entry joins the reorder ring, or runs now if immediate
              next.state = TASK_ORDERING;
              next.data_placed = stage_pdu_end_q.length;
              next.data_next = stage_pdu_end_q.length;
              if (current.immediate) begin
                do_deliver = 1'b1;
              end else begin
                next.in_ring = 1'b1;
                session_push = 1'b1;
                session_event.kind = SESS_COMMIT;
              end
            end else begin
              // Release: no CmdSN consumed
              next = current;
              next.state = TASK_FREE;
              next.generation = current.generation + 4'd1;
              free_push = 1'b1;
              session_push = 1'b1;
              session_event.kind = SESS_RELEASE;
            end
          end
        end

        SOURCE_TX_DONE: begin
          if (stage_tx_done_q.kind == TXDONE_PING) begin
            ping_echoed = 1'b1;
          end else if (stage_tx_done_q.kind == TXDONE_CREDIT && current.state == TASK_SENDING) begin
            write_record = 1'b1;
            next.state = TASK_STATUS_SENT;
            next.retained = 1'b1;
            next.stat_sn = stage_tx_done_q.stat_sn;
            // A status sent again after reassignment is already counted as retained
            session_push = !current.retained;
            session_event.kind = SESS_RETAIN;
          end else if (stage_tx_done_q.kind == TXDONE_ACKED && !current.orphaned &&
                       (current.state == TASK_SENDING || current.state == TASK_STATUS_SENT)) begin
            // ERL 1 and 2 keep the entry until ExpStatSN passes its status
            if (current.params.erl == 2'd0 || current.ending) begin
              do_free = 1'b1;
            end else begin
              hold_valid = 1'b1;
            end
          end
        end

        SOURCE_RETIRE: begin
          if (current.state == TASK_STATUS_SENT && retire_generation_ok && !current.orphaned) begin
            do_free = 1'b1;
          end
        end

        SOURCE_BACKEND: begin
          if (current.state == TASK_SUBMITTED && current.backend_held &&
              current.generation == stage_backend_q.generation) begin
            write_record = 1'b1;
            next.backend_held = 1'b0;
            if (current.ending) begin
              do_free = 1'b1;
            end else begin
              // Hand the completion to pdutx and tcptx together
              next.state = TASK_SENDING;
              work_push = 1'b1;
              work.status = stage_backend_q.status;
              work.sense_len = stage_backend_q.sense_len;
              work.residual = stage_backend_q.residual;
              work.length = current.info.xfer_len;
              if (current.kind == KIND_READ && stage_backend_q.status == ScsiGood) begin
                work.kind = TXW_DATA_IN;
                prefetch_push = 1'b1;
                prefetch.conn = current.conn;
                prefetch.task_index = stage_task_q;
                prefetch.data_addr = buffer_addr;
                prefetch.length = current.info.xfer_len;
              end else begin
                work.kind = TXW_STATUS;
              end
            end
          end
        end

        SOURCE_FW_DONE: begin
          if (current.state == TASK_FIRMWARE) begin
            if (current.kind == KIND_TOKEN || current.ending) begin
              do_free = 1'b1;
            end else begin
              write_record = 1'b1;
              next.state = TASK_SENDING;
              work_push = 1'b1;
              work.status = stage_fw_done_q.status;
              work.sense_len = stage_fw_done_q.sense_len;
              work.residual = stage_fw_done_q.residual;
              if (current.info.read_dir && stage_fw_done_q.status == ScsiGood) begin
                work.kind = TXW_DATA_IN;
                work.length = stage_fw_done_q.residual[31:24] == '0 &&
                    stage_fw_done_q.residual[23:0] < current.edtl ?
                    offset_t'(current.edtl - stage_fw_done_q.residual[23:0]) : '0;
              end else begin
                work.kind   = TXW_STATUS;
                work.length = current.data_placed;
              end
            end
          end
        end

        SOURCE_RECOVER: begin
          if (stage_recover_q.kind == RECOVER_DIGEST_ERROR) begin
            // ERL 0: the lost bytes answer their R2T without being placed, no R2T follows, and
            // the task ends with CHECK CONDITION once its window is empty. ERL 1 and 2 ask for
            // them again with a recovery R2T, whose bytes the range they fall in counts.
            if (current.state == TASK_ORDERING || current.state == TASK_COLLECTING) begin
              write_record = 1'b1;
              window_pass = 1'b1;
              if (current.params.erl == 2'd0 || current.ending) begin
                next.digest_error = current.params.erl == 2'd0 || current.digest_error;
                credit_data = 1'b1;
              end else if (place_hit || place_unsolicited) begin
                recovery_wanted = 1'b1;
                recovery_offset = stage_recover_q.offset;
                recovery_length = stage_recover_q.length;
                recovery_stop = stage_recover_q.offset + stage_recover_q.length;
              end
            end
          end else if (stage_recover_q.kind == RECOVER_REASSIGN) begin
            if (current.orphaned && !current.ending && current.state != TASK_FREE &&
                current.conn == stage_recover_q.conn) begin
              reassign_task = 1'b1;
            end
          end else if (stage_recover_q.kind == RECOVER_TASK_ABORT &&
                       current.state != TASK_FREE) begin
            // The sweep kinds also pass here with task index 0 and must not end that task
            write_record = 1'b1;
            next.ending = 1'b1;
            next.orphaned = 1'b0;
            if (!current.in_ring && !current.backend_held &&
                (current.state == TASK_COLLECTING || current.state == TASK_STATUS_SENT ||
                 (current.orphaned && current.state == TASK_SENDING))) begin
              do_free = 1'b1;
            end else if (current.state == TASK_COLLECTING) begin
              do_go = 1'b1;
            end
          end
        end

        SOURCE_R2T: begin
          if (current.state == TASK_COLLECTING && !current.ending && !current.orphaned) begin
            if (current.resend_left != '0) begin
              // Resend the R2Ts named by a SNACK one a pass, skipping any that left meanwhile
              write_record = 1'b1;
              set_r2t = 1'b1;
              if (resend_back < window_now) begin
                work_push = 1'b1;
                work.kind = resend_recovery ? TXW_RECOVERY_R2T : TXW_R2T;
                work.sn = 32'(current.resend_sn);
                work.offset = resend_start;
                work.length = resend_stop - resend_start;
              end
              next.resend_sn = current.resend_sn + 16'd1;
              next.resend_left = current.resend_left - 5'd1;
            end else begin
              do_r2t = 1'b1;
              window_pass = 1'b1;
            end
          end
        end

        default: begin
          // Connection down: end its tasks once nothing else can touch their buffers, or leave
          // ERL 2 tasks waiting. Time2Retain and the status acknowledgement end waiting tasks.
          if (current.state != TASK_FREE && current.conn == stage_sweep_conn_q) begin
            if (stage_sweep_kind_q == RECOVER_CONN_DOWN) begin
              if (current.state == TASK_PROVISIONAL) begin
                write_record = 1'b1;
                next.state = TASK_FREE;
                next.generation = current.generation + 4'd1;
                free_push = 1'b1;
                session_push = 1'b1;
                session_event.kind = SESS_RELEASE;
              end else if (current.params.erl != 2'd2 || current.params.retain_seconds == '0 ||
                           current.kind == KIND_TOKEN) begin
                // Only SCSI tasks wait for reassignment
                end_task = 1'b1;
              end else if (!current.ending) begin
                write_record = 1'b1;
                next.orphaned = 1'b1;
                clear_r2t = 1'b1;
                orphan_push = !sweep_noted_q;
              end
            end else if (current.orphaned && (stage_sweep_kind_q == RECOVER_CONN_QUIET ||
                                              (current.state == TASK_STATUS_SENT &&
                                               seq_lt(current.stat_sn, stage_sweep_sn_q)))) begin
              end_task = 1'b1;
            end
          end
        end
      endcase

      if (end_task) begin
        write_record = 1'b1;
        next.ending = 1'b1;
        next.orphaned = 1'b0;
        if (!current.in_ring && !current.backend_held &&
            (current.state == TASK_COLLECTING || current.state == TASK_SENDING ||
             current.state == TASK_STATUS_SENT)) begin
          do_free = 1'b1;
        end else if (current.state == TASK_COLLECTING) begin
          do_go = 1'b1;
        end
      end

      // Move a waiting task to its new connection
      if (reassign_task) begin
        write_record = 1'b1;
        next.conn = stage_recover_q.new_conn;
        next.orphaned = 1'b0;
        if (current.info.write_dir &&
            (current.state == TASK_ORDERING || current.state == TASK_COLLECTING)) begin
          // Solicit everything from the first byte not received, the unsolicited part included,
          // and count it afresh from there. R2TSN goes on from the request's ExpDataSN, the
          // first R2T the initiator has not seen. ExpDataSN 0 acknowledges nothing, so R2TSN
          // then goes on from the oldest R2T still in the window, which may have been lost with
          // the old connection.
          next.data_placed = reassign_start;
          next.data_next = reassign_start;
          next.params.unsol_end = reassign_start;
          next.unsol_left = '0;
          next.r2t_offset = reassign_start;
          next.r2t_sn = reassign_sn_valid ? 16'(stage_recover_q.length) : current.r2t_oldest;
          next.r2t_oldest = reassign_sn_valid ? 16'(stage_recover_q.length) : current.r2t_oldest;
          for (int unsigned k = 0; k < R2tSlots; k++) begin
            next.r2t_slots[k].busy = 1'b0;
          end
          next.resend_left = '0;
          set_r2t = current.state == TASK_COLLECTING;
        end else if (current.state == TASK_SENDING || current.state == TASK_STATUS_SENT) begin
          next.state = TASK_SENDING;
          next.rebase_sn = 16'(stage_recover_q.sn);
          work_push = 1'b1;
          work.conn = stage_recover_q.new_conn;
          work.status = current.done_status;
          work.sense_len = current.done_sense_len;
          work.residual = current.done_residual;
          if (current.info.read_dir && current.done_status == ScsiGood &&
              current.done_length != '0) begin
            work.kind = TXW_DATA_IN;
            work.sn = stage_recover_q.sn;
            work.offset = stage_recover_q.offset > current.done_length ? current.done_length :
                stage_recover_q.offset;
            work.length = current.done_length - work.offset;
            work.reason[DataInRestartBit] = stage_recover_q.sn != '0 &&
                work.offset != current.done_length;
          end else begin
            work.kind   = TXW_STATUS;
            work.length = current.done_length;
          end
        end
      end

      // Take placed or lost bytes off the range they fall in
      if (credit_data) begin
        for (int unsigned k = 0; k < R2tSlots; k++) begin
          if (slot_hit[k]) begin
            next.r2t_slots[k].left = slot_filled[k] ? '0 :
                current.r2t_slots[k].left - place_length;
          end
        end
        if (!place_hit && place_unsolicited) begin
          next.unsol_left = unsol_filled ? '0 : current.unsol_left - place_length;
        end
      end
      if (count_data) begin
        next.data_placed = current.data_placed + place_counted;
      end

      // Send a recovery R2T with the next R2TSN, even past MaxOutstandingR2T, because the range
      // that lost the bytes cannot leave without them. With every slot taken the task ends as
      // at ERL 0, and the range of a gap counts as answered.
      if (recovery_wanted) begin
        if (slot_free) begin
          recovery_sent = 1'b1;
          work_push = 1'b1;
          work.kind = TXW_RECOVERY_R2T;
          work.sn = 32'(current.r2t_sn);
          work.offset = recovery_offset;
          work.length = recovery_length;
          next.r2t_sn = current.r2t_sn + 16'd1;
          next.r2t_slots[current.r2t_sn[3:0]] = '{
              busy: 1'b1,
              recovery: 1'b1,
              start: recovery_offset,
              stop: recovery_stop,
              left: '0
          };
        end else begin
          // The next pass retires what this one completed
          recovery_refused = 1'b1;
          next.digest_error = 1'b1;
          set_r2t = current.state == TASK_COLLECTING;
          if (data_gap) begin
            for (int unsigned k = 0; k < R2tSlots; k++) begin
              if (slot_hit[k]) next.r2t_slots[k].left = '0;
            end
            if (!place_hit) next.unsol_left = '0;
          end else begin
            for (int unsigned k = 0; k < R2tSlots; k++) begin
              if (slot_hit[k]) begin
                next.r2t_slots[k].left = slot_filled[k] ? '0 :
                    current.r2t_slots[k].left - place_length;
              end
            end
            if (!place_hit) next.unsol_left = unsol_filled ? '0 : current.unsol_left - place_length;
          end
        end
      end

      // Retire the oldest R2T once its range is complete. A recovery R2T is complete once the
      // older R2Ts have left, because its range lies in one of them, or in the unsolicited part.
      unsol_done = current.unsol_left == '0 ||
          (credit_data && !place_hit && place_unsolicited && unsol_filled);
      if (window_pass && window_now != '0) begin
        if (oldest_recovery) begin
          oldest_done = oldest_start >= current.params.unsol_end || unsol_done;
        end else begin
          oldest_done = current.r2t_slots[oldest_slot].left == '0 ||
              (credit_data && slot_done[oldest_slot]);
        end
      end
      if (oldest_done) begin
        retired = 1'b1;
        write_record = 1'b1;
        next.r2t_slots[oldest_slot].busy = 1'b0;
        next.r2t_oldest = current.r2t_oldest + 16'd1;
        set_r2t = current.state == TASK_COLLECTING;
      end
      window_empty = (window_now == '0 || (window_now == 16'd1 && retired)) && !recovery_sent;

      if (window_pass && current.state == TASK_COLLECTING) begin
        if (bytes_missing == '0 || (count_data && data_complete)) begin
          do_go = 1'b1;
        end else if (next.digest_error) begin
          // Answer once every outstanding R2T and the unsolicited part have been answered
          do_go = window_empty && unsol_done;
        end else if (count_data && !current.ending) begin
          do_r2t = 1'b1;
        end
      end

      // Delivery in CmdSN order: collect WRITE data, else queue for submission
      if (do_deliver) begin
        write_record = 1'b1;
        if (!current.ending && !current.task_set_full && current.info.write_dir &&
            next.data_placed < current.info.xfer_len &&
            !(current.digest_error && window_now == '0 && current.unsol_left == '0)) begin
          next.state = TASK_COLLECTING;
          do_r2t = 1'b1;
        end else begin
          do_go = 1'b1;
        end
      end

      // One R2T per pass, the rest through the pending vector. R2T n goes out only once every
      // R2T numbered n - MaxOutstandingR2T or lower has left, and never after a digest error
      // at ERL 0. A pass that sent a recovery R2T leaves the next R2T to the vector.
      if (do_r2t && (recovery_sent || recovery_refused)) begin
        set_r2t = 1'b1;
      end else if (do_r2t && !next.digest_error) begin
        if (current.r2t_offset < current.info.xfer_len &&
            (retired ? window_room_retired : window_room)) begin
          write_record = 1'b1;
          work_push = 1'b1;
          work.kind = TXW_R2T;
          work.sn = 32'(current.r2t_sn);
          work.offset = current.r2t_offset;
          work.length = r2t_length;
          next.r2t_slots[current.r2t_sn[3:0]] = '{
              busy: 1'b1,
              recovery: 1'b0,
              start: current.r2t_offset,
              stop: current.r2t_offset + r2t_length,
              left: r2t_length
          };
          next.r2t_offset = current.r2t_offset + r2t_length;
          next.r2t_sn = current.r2t_sn + 16'd1;
          set_r2t = current.r2t_offset + r2t_length < current.info.xfer_len;
        end
      end

      // Data complete or task ending: move the ring on, or run at once if immediate or if the
      // window has already passed the ring head on
      if (do_go) begin
        write_record = 1'b1;
        next.state   = TASK_DRAINING;
        if (current.in_ring && !deliver_submit) begin
          session_push = 1'b1;
          session_event.kind = SESS_GO;
        end else begin
          do_submit = 1'b1;
        end
      end

      // Submit or answer the task. Test the flags as this pass leaves them, because a task
      // outside the ring is submitted in the same pass as the digest error that ends its data.
      if (do_submit) begin
        write_record = 1'b1;
        next.in_ring = 1'b0;
        if (next.ending) begin
          do_free = !current.backend_held;
        end else if (current.task_set_full) begin
          next.state  = TASK_SENDING;
          work_push   = 1'b1;
          work.kind   = TXW_STATUS;
          work.status = ScsiTaskSetFull;
        end else if (next.digest_error) begin
          // The submission stage writes the sense data and answers like a backend completion
          next.state = TASK_SUBMITTED;
          next.backend_held = 1'b1;
          submit_push = 1'b1;
          submit.task_index = stage_task_q;
          submit.generation = current.generation;
          submit.session = current.session;
          submit.sense = 1'b1;
          submit.conn = current.conn;
        end else if (current.kind == KIND_READ || current.kind == KIND_WRITE) begin
          next.state = TASK_SUBMITTED;
          next.backend_held = 1'b1;
          submit_push = 1'b1;
          submit.task_index = stage_task_q;
          submit.generation = current.generation;
          submit.session = current.session;
          submit.opcode = current.kind == KIND_READ ? BE_OP_READ : BE_OP_WRITE;
          submit.lba = current.lba;
          submit.blocks = current.blocks;
          submit.lun = current.lun;
          submit.byte_count = 32'(current.blocks) << cfg.lun_block_shift[current.lun];
        end else if (current.info.nop_ping) begin
          next.state = TASK_SENDING;
          work_push = 1'b1;
          work.kind = TXW_NOP_REPLY;
          work.sn = current.cmd_sn;
          work.data_addr = buffer_addr;
          work.length = offset_t'(current.info.dsl);
        end else if (current.info.nop_reply) begin
          do_free = 1'b1;
        end else begin
          next.state = TASK_FIRMWARE;
          fw_request_push = 1'b1;
          fw_request.kind = current.info.fw_kind;
          fw_request.conn = current.conn;
          fw_request.session = current.session;
          fw_request.task_index = stage_task_q;
          fw_request.record_addr = record_addr;
          fw_request.data_addr = buffer_addr;
          fw_request.data_len = 32'(next.data_placed);
        end
      end

      // Free the entry and bump its generation
      if (do_free) begin
        write_record = 1'b1;
        next.state = TASK_FREE;
        next.generation = current.generation + 4'd1;
        next.ending = 1'b0;
        next.in_ring = 1'b0;
        next.backend_held = 1'b0;
        next.retained = 1'b0;
        next.orphaned = 1'b0;
        clear_r2t = 1'b1;
        free_push = 1'b1;
        session_push = 1'b1;
        session_event.kind = SESS_FREE;
      end

      // Keep each completion for a reassignment, and send nothing for a waiting task
      if (work_push && !reassign_task && (work.kind == TXW_DATA_IN || work.kind == TXW_STATUS)) begin
        write_record = 1'b1;
        next.done_status = work.status;
        next.done_sense_len = work.sense_len;
        next.done_residual = work.residual;
        next.done_length = work.length;
      end
      if (next.orphaned && !ping_end) begin
        work_push = 1'b0;
        prefetch_push = 1'b0;
      end

      // Answer a ping from the ping area state of its connection. A ping with data writes its
      // word back whether it takes the area or not, so the write enable comes from flops and not
      // from the StatSN compare.
      if (ping_answer) begin
        hdr_rsp_push = 1'b1;
        hdr_rsp = '0;
        hdr_rsp.conn = stage_request_q.conn;
        if (stage_request_q.info.dsl == '0) begin
          hdr_rsp.verdict = HDR_PING;
        end else begin
          ping_write = 1'b1;
          ping_write_data = ping_current;
          if (ping_free) begin
            hdr_rsp.verdict = HDR_PING;
            hdr_rsp.data_addr = ping_data_addr;
            hdr_rsp.data_limit = offset_t'(PingAreaBytes);
            ping_write_data = '0;
            ping_write_data.busy = 1'b1;
          end else begin
            hdr_rsp.verdict = HDR_TOO_MANY_IMMEDIATE;
          end
        end
      end

      // Echo a ping whose data is in place, or free the area of one whose data was lost
      if (ping_end) begin
        if (stage_pdu_end_q.commit) begin
          work_push = 1'b1;
          work = '0;
          work.kind = TXW_PING_ECHO;
          work.conn = stage_pdu_end_q.conn;
          work.task_index = {drop_count_q[stage_pdu_end_q.conn], stage_pdu_end_q.conn};
          work.itt = stage_pdu_end_q.itt;
          work.length = stage_pdu_end_q.length;
          work.data_addr = ping_data_addr;
        end else if (stage_pdu_end_q.length != '0) begin
          ping_write = 1'b1;
        end
      end

      // Note the StatSN of the echo of a ping with data, and write the word back otherwise
      if (ping_echoed) begin
        ping_write = 1'b1;
        ping_write_data = ping_current;
        if (ping_current.busy && report_current) begin
          ping_write_data.echoed = 1'b1;
          ping_write_data.stat_sn = stage_tx_done_q.stat_sn;
        end
      end

      // A connection that goes down sends no echo, so its ping area is free again
      if (conn_dropped) begin
        ping_write = 1'b1;
      end
    end
  end

  always_comb begin
    unique case (stage_source_q)
      SOURCE_PDU_END: ping_write_conn = stage_pdu_end_q.conn;
      SOURCE_TX_DONE: ping_write_conn = conn_t'(stage_tx_done_q.task_index);
      SOURCE_RECOVER: ping_write_conn = stage_recover_q.conn;
      default: ping_write_conn = stage_request_q.conn;
    endcase
  end

  logic unused;
  assign unused = ^{stage_pdu_end_q, stage_tx_done_q.task_index, stage_request_q,
                    stage_recover_q, stage_fw_done_q.task_index, stage_backend_q.task_index};

endmodule
