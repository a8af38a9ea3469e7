// Task engine header requests

module cw_task_request
  import cw_pkg::*;
  import cw_task_pkg::*;
(
    input  eng_request_t stage_request_q,
    input  task_t        stage_task_q,
    input  task_rec_t    current,
    input  tx_work_t     work_default,
    input  addr_t        buffer_addr,
    input  offset_t      record_offset,
    input  addr_t        login_data_addr,
    output task_rec_t    next,
    output logic         write_record,
    output logic         hdr_rsp_push,
    output hdr_rsp_t     hdr_rsp,
    output logic         work_push,
    output tx_work_t     work,
    output logic         set_r2t,
    output logic         do_deliver,
    output logic         do_submit
);

  // A SNACK arrives as an immediate lookup, with BegRun and RunLength in its CmdSN. A DataACK
  // names its task by Target Transfer Tag, the others by ITT. An R-Data SNACK carries its SNACK
  // Tag in the CmdSN instead, because its BegRun and RunLength are always 0.
  logic           snack;
  logic           snack_data_ack;
  logic           snack_rdata;
  logic           snack_below_ack;
  logic           snack_below_rebase;
  logic           snack_task_live;
  logic    [15:0] snack_beg_run;
  logic    [15:0] snack_run_length;
  logic    [15:0] snack_window;
  logic    [15:0] snack_back;
  logic    [15:0] snack_count;
  logic           snack_r2t_ok;
  logic           snack_data_ok;
  logic           unsolicited;
  offset_t        unsolicited_start;

  assign snack = stage_request_q.kind == ENG_LOOKUP && stage_request_q.immediate;
  assign snack_beg_run = stage_request_q.cmd_sn[31:16];
  assign snack_run_length = stage_request_q.cmd_sn[15:0];
  assign snack_data_ack = snack && stage_request_q.check_generation;
  assign snack_rdata = snack && stage_request_q.rdata;
  assign snack_below_ack = 16'(snack_beg_run - current.data_acked) >= 16'h8000;
  assign snack_below_rebase = 16'(snack_beg_run - current.rebase_sn) >= 16'h8000;
  assign snack_task_live = stage_request_q.found && current.state != TASK_FREE &&
      current.conn == stage_request_q.conn;

  // R2Ts leave the window in R2TSN order, so the outstanding ones run from r2t_oldest up to
  // r2t_sn - 1 and each keeps its range in the slot of its R2TSN
  assign snack_window = window_count(current);
  assign snack_back = snack_beg_run - current.r2t_oldest;
  assign snack_count = snack_run_length != '0 ? snack_run_length : snack_window - snack_back;
  assign snack_r2t_ok = current.kind == KIND_WRITE && current.state == TASK_COLLECTING &&
      snack_back < snack_window && snack_count <= snack_window - snack_back;

  // Unsolicited Data-Out is found by ITT and must stay between the immediate data and the end
  // of the unsolicited part
  assign unsolicited = !stage_request_q.check_generation;
  assign unsolicited_start = immediate_end(current.info);
  assign snack_data_ok = current.kind == KIND_READ &&
      (current.state == TASK_SENDING || current.state == TASK_STATUS_SENT) &&
      !snack_below_ack && !snack_below_rebase;

  always_comb begin
    next = current;
    write_record = 1'b0;
    hdr_rsp_push = 1'b0;
    hdr_rsp = '0;
    work_push = 1'b0;
    work = work_default;
    set_r2t = 1'b0;
    do_deliver = 1'b0;
    do_submit = 1'b0;

    unique case (stage_request_q.kind)
      // Discarded header: answer only
      ENG_HDR_REPLY: begin
        hdr_rsp_push = 1'b1;
        hdr_rsp.conn = stage_request_q.conn;
        hdr_rsp.verdict = stage_request_q.verdict;
      end

      // Fill a new provisional entry
      ENG_ALLOC: begin
        write_record = 1'b1;
        next = '0;
        next.generation = current.generation;
        next.state = TASK_PROVISIONAL;
        next.kind = stage_request_q.info.fast ?
            (stage_request_q.info.read_dir ? KIND_READ : KIND_WRITE) :
            (stage_request_q.info.scsi ? KIND_FIRMWARE : KIND_TOKEN);
        next.session = stage_request_q.session;
        next.conn = stage_request_q.conn;
        next.itt = stage_request_q.itt;
        next.cmd_sn = stage_request_q.cmd_sn;
        next.edtl = stage_request_q.info.edtl;
        next.lba = stage_request_q.info.lba;
        next.blocks = stage_request_q.info.blocks;
        next.lun = stage_request_q.info.lun;
        next.info = stage_request_q.info;
        next.params = stage_request_q.params;
        next.r2t_offset = stage_request_q.params.unsol_end;
        next.unsol_left = stage_request_q.params.unsol_end - immediate_end(stage_request_q.info);
        next.immediate = stage_request_q.immediate;
        next.task_set_full = stage_request_q.verdict == HDR_TASK_SET_FULL;
        hdr_rsp_push = 1'b1;
        hdr_rsp.conn = stage_request_q.conn;
        hdr_rsp.verdict = stage_request_q.verdict;
        hdr_rsp.task_index = stage_task_q;
        if (stage_request_q.info.scsi && stage_request_q.info.write_dir &&
            !stage_request_q.params.immediate_ok) begin
          // A limit of 0 makes pdurx refuse forbidden immediate data with a Reject
          hdr_rsp.data_addr = buffer_addr;
          hdr_rsp.data_limit = '0;
        end else if (stage_request_q.info.fast) begin
          hdr_rsp.data_addr = buffer_addr;
          hdr_rsp.data_limit = stage_request_q.info.write_dir ?
              stage_request_q.info.xfer_len : '0;
        end else begin
          // Data from offset 0, the header record after the data limit
          hdr_rsp.data_addr = buffer_addr;
          hdr_rsp.data_limit = record_offset;
        end
      end

      // Data-Out header: name the buffer or refuse
      // A provisional entry is accepted too, because the header of unsolicited Data-Out
      // can overtake the pdu_end of its command, which waits for the immediate data writes.
      ENG_LOOKUP: begin
        hdr_rsp_push = 1'b1;
        hdr_rsp.conn = stage_request_q.conn;
        hdr_rsp.task_index = stage_task_q;
        if (snack_data_ack) begin
          // DataACK at ERL 1 and 2: Data-In below BegRun can no longer be asked for. One
          // for a task that has ended is dropped, because the A bit asked for it.
          hdr_rsp.verdict = HDR_DISCARD;
          if (snack_task_live && current.generation == stage_request_q.generation) begin
            if (current.params.erl == 2'd0) begin
              hdr_rsp.verdict = HDR_PROTOCOL_ERROR;
            end else if (current.kind == KIND_READ && !snack_below_ack) begin
              write_record = 1'b1;
              next.data_acked = snack_beg_run;
            end
          end
        end else if (snack_rdata) begin
          // R-Data SNACK at ERL 1 and 2: resend the Data-In of a READ's completion from the last
          // DataACK with the current segment length, then a SCSI Response with the SNACK Tag
          hdr_rsp.verdict = HDR_DISCARD;
          if (!snack_task_live || current.ending || current.params.erl == 2'd0 ||
              current.kind != KIND_READ ||
              !(current.state == TASK_SENDING || current.state == TASK_STATUS_SENT)) begin
            hdr_rsp.verdict = HDR_PROTOCOL_ERROR;
          end else begin
            work_push = 1'b1;
            work = datain_replay_work('{
                conn: current.conn,
                task_index: stage_task_q,
                itt: current.itt,
                data_addr: buffer_addr,
                length: current.done_length,
                begin_sn: 32'(current.data_acked),
                offset_given: 1'b0,
                begin_offset: '0,
                run_length: '0,
                resegment: 1'b1,
                rdata: 1'b1,
                snack_tag: stage_request_q.cmd_sn,
                status: current.done_status,
                sense_len: current.done_sense_len
            });
          end
        end else if (snack) begin
          // Data/R2T SNACK at ERL 1 and 2: resend the named R2Ts one a pass, or hand the
          // Data-In run to pdutx. Anything else is rejected.
          hdr_rsp.verdict = HDR_DISCARD;
          if (!snack_task_live || current.ending || current.params.erl == 2'd0 ||
              !(snack_r2t_ok || snack_data_ok)) begin
            hdr_rsp.verdict = HDR_PROTOCOL_ERROR;
          end else if (snack_r2t_ok) begin
            write_record = 1'b1;
            set_r2t = 1'b1;
            next.resend_sn = snack_beg_run;
            next.resend_left = 5'(snack_count);
          end else begin
            work_push = 1'b1;
            work = datain_replay_work('{
                conn: current.conn,
                task_index: stage_task_q,
                itt: current.itt,
                data_addr: buffer_addr,
                length: current.info.xfer_len,
                begin_sn: 32'(snack_beg_run),
                offset_given: 1'b0,
                begin_offset: '0,
                run_length: 32'(snack_run_length),
                resegment: 1'b0,
                rdata: 1'b0,
                snack_tag: '0,
                status: '0,
                sense_len: '0
            });
          end
        end else if (stage_request_q.found && current.info.write_dir && !current.ending &&
            (current.state == TASK_PROVISIONAL || current.state == TASK_ORDERING ||
             current.state == TASK_COLLECTING) &&
            current.conn == stage_request_q.conn &&
            (!stage_request_q.check_generation ||
             current.generation == stage_request_q.generation) &&
            !(unsolicited && current.params.unsol_end <= unsolicited_start)) begin
          // pdurx rejects unsolicited data past FirstBurstLength against the limit
          hdr_rsp.verdict = HDR_ACCEPT;
          hdr_rsp.data_addr = buffer_addr;
          hdr_rsp.data_limit = unsolicited ? current.params.unsol_end : current.info.xfer_len;
        end else begin
          // pdurx passes the refused header to erl for the Reject
          hdr_rsp.verdict = HDR_PROTOCOL_ERROR;
        end
      end

      // Login Request: no entry, only the login slot of its connection
      ENG_LOGIN: begin
        hdr_rsp_push = 1'b1;
        hdr_rsp.conn = stage_request_q.conn;
        hdr_rsp.verdict = HDR_ACCEPT;
        hdr_rsp.task_index = login_tag(stage_request_q.session);
        hdr_rsp.data_addr = login_data_addr;
        hdr_rsp.data_limit = offset_t'(LoginDataBytes);
      end

      // A ping in the ping area has no entry, and the update stage answers it
      ENG_PING: begin
      end

      ENG_DELIVER: begin
        if (current.state == TASK_ORDERING) begin
          do_deliver = 1'b1;
        end
      end

      default: begin
        if (current.in_ring) begin
          write_record = 1'b1;
          next.in_ring = 1'b0;
          do_submit = 1'b1;
        end
      end
    endcase
  end

  logic unused;
  assign unused = ^{stage_request_q.task_index, stage_request_q.submit, current};

endmodule
