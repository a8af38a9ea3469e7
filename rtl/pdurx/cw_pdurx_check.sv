// PDU receive digest check and header dispatch

module cw_pdurx_check
  import cw_pkg::*;
  import cw_pdurx_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          advance,
    input  logic                          sub_valid,
    input  sub_beat_t                     sub_beat,
    input  logic           [        31:0] load_crc,
    input  logic           [BhsWidth-1:0] load_bhs,
    // Only the fields written back are read here
    // verilator lint_off UNUSEDSIGNAL
    input  parse_state_t                  parse_state,
    // verilator lint_on UNUSEDSIGNAL
    output logic                          write_valid,
    output conn_t                         write_conn,
    output rx_context_t                   write_data,
    output logic                          request_valid,
    output hdr_req_t                      request,
    input  logic                          request_ready,
    input  logic                          response_valid,
    // The connection of the answer is known from the header
    // verilator lint_off UNUSEDSIGNAL
    input  hdr_rsp_t                      response,
    // verilator lint_on UNUSEDSIGNAL
    output logic                          response_ready,
    output logic                          resolve_valid,
    output resolve_t                      resolve,
    input  logic                          resolve_taken,
    output logic                          release_valid,
    output conn_t                         release_conn,
    output logic                          item_valid,
    output place_item_t                   item,
    output logic                          error_valid,
    output rx_error_t                     error,
    input  logic                          error_room,
    // immediate requests without data, parked until fw takes them
    output logic                          park_valid,
    output conn_t                         park_conn,
    output park_place_e                   park_place,
    output park_record_t                  park_record,
    input  logic           [ParkPlaces-1:0][ConnCount-1:0] parked,
    input  logic                          writes_idle,
    // target MaxRecvDataSegmentLength of a connection, written at its open or update
    input  logic                          limit_write,
    input  conn_t                         limit_conn,
    input  pdu_len_t                      limit_value,
    output logic                          hold,
    output logic                          busy
);

  localparam int unsigned LaneCount = MacKeepWidth;
  localparam int unsigned RecordWords = ControlRecordBytes / LaneCount;
  localparam int unsigned BhsWords = BhsBytes / LaneCount;

  typedef enum logic [3:0] {
    HEADER_IDLE,
    HEADER_DECODE,
    HEADER_REQUEST,
    HEADER_RESPONSE,
    HEADER_RECORD,
    HEADER_FIRMWARE,
    HEADER_RESOLVE,
    HEADER_REJECT,
    HEADER_REJECT_DRAIN,
    HEADER_REJECT_REPORT
  } header_state_e;

  logic            [        31:0] crc_q;
  logic            [BhsWidth-1:0] bhs_q;
  header_state_e                  header_state_q;
  logic                           header_ok_q;
  conn_t                          header_conn_q;
  logic            [BhsWidth-1:0] header_bhs_q;
  sess_t                          header_session_q;
  logic                           header_digest_q;
  logic                           data_digest_q;
  logic                           header_parked_q;
  logic            [        32:0] limit_sum_q;
  offset_t                        record_offset_q;
  logic            [         2:0] record_word_q;
  logic                           request_valid_q;
  hdr_req_t                       request_q;
  resolve_t                       resolve_q;
  logic                           item_valid_q;
  place_item_t                    item_q;
  logic                           error_valid_q;
  rx_error_t                      error_q;
  logic                           reject_resolve_q;

  // Fold the run into the running CRC
  logic [        31:0] crc_current;
  logic [BhsWidth-1:0] bhs_current;
  logic [        31:0] crc_folded;
  logic [        31:0] crc_next;
  logic [BhsWidth-1:0] bhs_next;
  logic                header_ok;
  logic                data_ok;

  assign crc_current = sub_beat.load ? load_crc : crc_q;
  assign bhs_current = sub_beat.load ? load_bhs : bhs_q;

  // Gate the keep with the stage valid and the reset, because the run register holds no reset
  // value and the stage valid is unknown until the first clock edge in reset
  mac_keep_t crc_keep;

  assign crc_keep = (rst_n && sub_valid) ? sub_beat.keep : '0;

  cw_crc32c u_crc32c (
      .crc_in (crc_current),
      .data   (sub_beat.data),
      .keep   (crc_keep),
      .crc_out(crc_folded)
  );

  assign header_ok = !sub_beat.check_header || crc_folded == CrcResidue;
  assign data_ok   = !sub_beat.check_data || crc_folded == CrcResidue;
  assign crc_next  = (sub_beat.header_done || sub_beat.pdu_done) ? CrcSeed : crc_folded;

  // Records and the release of a parked header take over the place stage input, but only between
  // placement groups, because the place stage merges a group into shared partial beats. Runs go
  // on until the open group is flushed. A second header or a digest-checked PDU end waits for
  // the dispatch.
  logic run_step;
  logic data_failed;
  logic releasing;
  logic dispatch_busy;
  logic needs_place;
  logic place_owned;
  logic place_claimed_q;
  logic group_open_q;

  assign releasing = header_state_q == HEADER_RESOLVE && header_parked_q;
  assign dispatch_busy = header_state_q != HEADER_IDLE;
  assign needs_place = header_state_q inside {HEADER_RECORD, HEADER_REJECT, HEADER_REJECT_DRAIN,
      HEADER_REJECT_REPORT} || releasing;
  assign place_owned = needs_place && (place_claimed_q || !group_open_q);
  assign hold = place_owned ||
      (sub_valid && dispatch_busy && (sub_beat.header_done || sub_beat.check_data));
  assign run_step = advance && sub_valid && !hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      place_claimed_q <= 1'b0;
    end else begin
      place_claimed_q <= place_owned;
    end
  end
  assign data_failed = run_step && sub_beat.pdu_done && !data_ok;

  // Merge BHS bytes, rotating the beat so lane i lands on every position p with p mod 8 == i
  logic [          2:0]      rotate;
  logic [LaneCount-1:0][7:0] rotated;
  logic [ BhsBytes-1:0]      bhs_mask;

  assign rotate = sub_beat.first_lane - sub_beat.bhs_position[2:0];
  logic [8:0] count_mask;

  assign count_mask = (9'h1 << sub_beat.count) - 9'h1;
  assign bhs_mask   = BhsBytes'(count_mask) << sub_beat.bhs_position;

  always_comb begin
    logic [2:0] source;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      source = 3'(lane) + rotate;
      rotated[lane] = sub_beat.data[{source, 3'b000}+:8];
    end
  end

  always_comb begin
    bhs_next = bhs_current;
    if (sub_beat.phase == PARSE_BHS) begin
      for (int unsigned index = 0; index < BhsBytes; index++) begin
        if (bhs_mask[index]) begin
          bhs_next[8*index+:8] = rotated[index%LaneCount];
        end
      end
    end
  end

  // Write the context back at the end of each chunk
  rx_context_t run_context;
  rx_context_t release_context;
  logic        release_write;

  always_comb begin
    run_context = '0;
    run_context.format_error = parse_state.format_error;
    run_context.end_wanted = parse_state.end_wanted;
    run_context.header_digest = parse_state.header_digest;
    run_context.data_digest = parse_state.data_digest;
    run_context.session = parse_state.session;
    run_context.bhs = bhs_next;
    run_context.phase = parse_state.phase;
    run_context.bhs_count      = parse_state.phase == PARSE_BHS ?
        6'(BhsBytes) - parse_state.remaining[5:0] : 6'(BhsBytes);
    run_context.remaining = parse_state.remaining;
    run_context.crc = crc_next;
    run_context.dest = parse_state.dest;
    run_context.task_index = parse_state.task_index;
    run_context.task_valid = parse_state.task_valid;
    run_context.buffer_offset = parse_state.buffer_offset;
    run_context.control_offset = parse_state.control_offset;
  end

  assign write_data  = release_write ? release_context : run_context;

  assign write_valid = (run_step && sub_beat.chunk_end) || release_write;
  assign write_conn  = release_write ? header_conn_q : sub_beat.conn;

  // Describe the end of a PDU
  function automatic pdu_end_t describe_end(logic [BhsWidth-1:0] bhs, conn_t conn,
                                            task_t task_index, logic task_valid, logic commit,
                                            logic ping);
    pdu_end_t  message;
    hdr_kind_e kind;
    kind                = opcode_kind(bhs[5:0]);
    message             = '0;
    message.kind        = kind;
    message.conn        = conn;
    message.task_index  = task_index;
    message.task_valid  = task_valid;
    message.commit      = commit;
    message.final_flag  = bhs[8*BhsFlagsByte+7];
    message.exp_stat_sn = bhs_word(bhs, BhsExpStatSnByte);
    message.length      = offset_t'(bhs_data_length(bhs));
    message.ping        = ping;
    message.itt         = bhs_word(bhs, BhsIttByte);
    if (kind == HDR_DATA_OUT) begin
      message.offset  = offset_t'(bhs_word(bhs, BhsBufferOffsetByte));
      message.data_sn = bhs_word(bhs, BhsDataSnByte);
    end else begin
      // Name the opcode, so task can tell a Login Request from the other requests
      message.data_sn = 32'(bhs[5:0]);
    end
    return message;
  endfunction

  pdu_end_t end_message;

  assign end_message = describe_end(
      bhs_current, sub_beat.conn, sub_beat.task_index, sub_beat.task_valid,
      data_ok && !sub_beat.format_error, sub_beat.dest inside {DEST_PING, DEST_PING_SKIP}
  );

  // Pass runs and header records to the place stage
  place_item_t run_item;
  place_item_t record_item;

  always_comb begin
    run_item             = '0;
    run_item.conn        = sub_beat.conn;
    run_item.data        = sub_beat.data;
    run_item.first_lane  = sub_beat.first_lane;
    run_item.count       = sub_beat.count;
    run_item.place       = sub_beat.place;
    run_item.dest        = sub_beat.dest;
    run_item.task_index  = sub_beat.task_index;
    run_item.offset      = sub_beat.offset;
    run_item.flush       = sub_beat.flush;
    run_item.stop        = sub_beat.stop;
    run_item.end_valid   = sub_beat.pdu_done && sub_beat.end_wanted;
    run_item.end_message = end_message;
  end

  logic    [8*ControlRecordBytes-1:0] record_source;
  offset_t                            record_word_offset;
  logic                               login_request;

  assign record_word_offset = record_offset_q + offset_t'({record_word_q, 3'b000});

  assign record_source = (8 * ControlRecordBytes)'(header_bhs_q);

  always_comb begin
    record_item            = '0;
    record_item.conn       = header_conn_q;
    record_item.count      = 4'(LaneCount);
    record_item.place      = 1'b1;
    record_item.dest       = login_request ? DEST_CONTROL : DEST_TASK;
    record_item.task_index = resolve_q.task_index;
    record_item.offset     = record_word_offset;
    record_item.flush      = record_word_q == 3'(RecordWords - 1);
    if (32'(record_word_q) < BhsWords) begin
      record_item.data = record_source[{record_word_q, 6'b000000}+:64];
    end
  end

  // Decode the header. A Data/R2T SNACK goes to task, which finds its task by ITT and answers it.
  // BegRun and RunLength travel in the CmdSN field, 16 bits each, because task numbers no more
  // R2Ts or Data-In than that. A SNACK that names more goes to erl, which rejects it. A DataACK
  // names its task in the Target Transfer Tag, so it travels as a Data-Out header. An R-Data
  // SNACK goes to task only with BegRun and RunLength 0, and its SNACK Tag takes the CmdSN field.
  function automatic logic snack_to_task(logic [BhsWidth-1:0] bhs);
    logic [3:0] snack_type;
    logic [31:0] begin_run;
    logic [31:0] run_length;
    snack_type = bhs[8*BhsFlagsByte+:4];
    begin_run = bhs_word(bhs, BhsBufferOffsetByte);
    run_length = bhs_word(bhs, BhsBufferOffsetByte + 4);
    return bhs[8*BhsOpcodeByte+:6] == OP_SNACK_REQ && begin_run <= 32'hffff &&
        run_length <= 32'hffff &&
        (snack_type == 4'(SNACK_DATA_R2T) || snack_type == 4'(SNACK_DATA_ACK) ||
         (snack_type == 4'(SNACK_RDATA) && begin_run == '0 && run_length == '0));
  endfunction

  function automatic logic needs_task(logic [BhsWidth-1:0] bhs);
    logic [5:0] code;
    code = bhs[8*BhsOpcodeByte+:6];
    return code == OP_SCSI_CMD || code == OP_DATA_OUT || code == OP_NOP_OUT ||
        code == OP_TMF_REQ || code == OP_TEXT_REQ || code == OP_LOGOUT_REQ ||
        code == OP_LOGIN_REQ || snack_to_task(
        bhs
    );
  endfunction

  function automatic hdr_req_t header_request(logic [BhsWidth-1:0] bhs, conn_t conn,
                                              sess_t session);
    hdr_req_t message;
    logic [5:0] code;
    code              = bhs[8*BhsOpcodeByte+:6];
    message           = '0;
    message.kind      = opcode_kind(code);
    message.conn      = conn;
    message.session   = session;
    message.immediate = bhs[6] || code == OP_LOGIN_REQ;
    message.cmd_sn    = bhs_word(bhs, BhsCmdSnByte);
    message.itt       = bhs_word(bhs, BhsIttByte);
    message.ttt       = bhs_word(bhs, BhsTttByte);
    message.bhs       = bhs;

    // A Data-Out is never immediate, so task takes an immediate lookup for a SNACK
    if (code == OP_DATA_OUT) begin
      message.immediate = 1'b0;
    end
    if (snack_to_task(bhs)) begin
      message.kind = bhs[8*BhsFlagsByte+:4] == 4'(SNACK_DATA_ACK) ? HDR_DATA_OUT : HDR_SNACK;
      message.immediate = 1'b1;
      message.cmd_sn = {
        16'(bhs_word(bhs, BhsBufferOffsetByte)), 16'(bhs_word(bhs, BhsBufferOffsetByte + 4))
      };
      if (bhs[8*BhsFlagsByte+:4] == 4'(SNACK_RDATA)) begin
        message.kind = HDR_RDATA;
        message.cmd_sn = bhs_word(bhs, BhsTttByte);
      end
    end
    return message;
  endfunction

  logic      [5:0] opcode;
  hdr_kind_e       header_kind;
  pdu_len_t        header_length;
  logic            direct_request;

  assign opcode = header_bhs_q[8*BhsOpcodeByte+:6];
  assign header_kind = opcode_kind(opcode);
  assign header_length = bhs_data_length(header_bhs_q);

  // Read the connection's segment limit as its header is dispatched, and compare the data segment
  // length in the next cycle. A Login Request is bounded by its slot instead, because RFC 7143
  // sets 8192 bytes for the login phase.
  logic     limit_read;
  pdu_len_t limit_data;
  logic     limit_due_q;
  logic     too_long_q;
  logic     too_long;

  assign limit_read = header_state_q == HEADER_IDLE && run_step && sub_beat.header_done;

  cw_sram_1r1w #(
      .Depth(ConnCount),
      .Width(PduLenWidth),
      .Macro(1'b1),
      .Hold (1'b0)
  ) u_limits (
      .clk          (clk),
      .write_enable (limit_write),
      .write_address(limit_conn),
      .write_data   (limit_value),
      .read_enable  (limit_read),
      .read_address (sub_beat.conn),
      .read_data    (limit_data)
  );

  assign too_long = limit_due_q ? header_length > limit_data && opcode != 6'(OP_LOGIN_REQ) :
      too_long_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_due_q <= 1'b0;
    end else begin
      limit_due_q <= limit_read;
    end
  end

  always_ff @(posedge clk) begin
    if (limit_due_q) begin
      too_long_q <= too_long;
    end
  end

  // Send a good header that task must see straight from the run, skipping the decode cycle
  assign direct_request = header_ok && needs_task(bhs_next);

  // Judge the task's answer in the cycle it arrives. A request for fw whose park place is taken
  // is refused like an immediate request that finds no entry.
  logic            place_allowed;
  park_place_e     header_place;
  logic            place_refused;
  logic            names_entry;
  logic            limit_ok;
  logic            wants_record;
  resolve_t        answer;

  assign place_allowed = response.verdict inside {HDR_ACCEPT, HDR_TO_FIRMWARE, HDR_PING};
  assign header_place = opcode == 6'(OP_TMF_REQ) ? PARK_MANAGEMENT : PARK_OTHER;
  assign place_refused = response.verdict == HDR_HEADER_TO_FIRMWARE &&
      parked[header_place][header_conn_q];

  // Only these verdicts come with an entry, and a login's task index is its session
  assign names_entry = response.verdict inside {HDR_ACCEPT, HDR_TO_FIRMWARE, HDR_TASK_SET_FULL} &&
      !login_request;
  assign limit_ok = limit_sum_q <= 33'(response.data_limit);
  assign login_request = header_kind == HDR_NON_SCSI && opcode == 6'(OP_LOGIN_REQ);
  // A request for firmware gets a header record: a login in its slot, any other at the data limit
  // of its task buffer. A ping in the ping area needs none.
  assign wants_record =
      (header_kind == HDR_NON_SCSI && place_allowed && response.verdict != HDR_PING) ||
      (header_kind == HDR_COMMAND && response.verdict == HDR_TO_FIRMWARE) ||
      response.verdict == HDR_PROTOCOL_ERROR;

  always_comb begin
    answer = '0;
    answer.task_index = response.task_index;
    answer.task_valid = names_entry;
    answer.end_wanted = 1'b1;
    answer.format_error = (place_allowed && !limit_ok) || too_long || place_refused ||
        response.verdict inside {HDR_PROTOCOL_ERROR, HDR_TOO_MANY_IMMEDIATE};
    answer.control_offset = response.verdict == HDR_PING ? control_offset_t'(PingAreaOffset) :
        control_offset_t'(LoginDataOffset);
    if (header_kind == HDR_DATA_OUT) begin
      answer.buffer_offset = offset_t'(bhs_word(header_bhs_q, BhsBufferOffsetByte));
    end
    // Mark a ping that task accepted even when its data is skipped, so task frees the ping area
    // at its end
    if (place_allowed && limit_ok && !too_long) begin
      if (response.verdict == HDR_PING) begin
        answer.dest = DEST_PING;
      end else begin
        answer.dest = login_request ? DEST_CONTROL : DEST_TASK;
      end
    end else begin
      answer.dest = response.verdict == HDR_PING ? DEST_PING_SKIP : DEST_DISCARD;
    end
  end

  // Report errors found at the header
  rx_error_t header_error;
  resolve_t  local_answer;
  logic      header_needs_record;

  // A header digest error drops the connection, and a DataACK is not answered by a Reject
  assign header_needs_record = header_ok_q && !(opcode == OP_SNACK_REQ &&
      header_bhs_q[8*BhsFlagsByte+:4] == 4'(SNACK_DATA_ACK));

  always_comb begin
    header_error      = '0;
    header_error.conn = header_conn_q;
    header_error.bhs  = header_bhs_q;
    local_answer      = '0;
    local_answer.dest = DEST_DISCARD;
    if (!header_ok_q) begin
      header_error.kind = RXERR_HEADER_DIGEST;
      local_answer.stop = 1'b1;
    end else if (opcode == OP_SNACK_REQ && !too_long) begin
      // Name the session, so erl can look up its error recovery level
      header_error.kind       = RXERR_SNACK;
      header_error.task_index = task_t'(header_session_q);
      local_answer.end_wanted = 1'b1;
    end else begin
      header_error.kind = RXERR_FORMAT;
    end
  end

  rx_error_t      answer_error;
  rx_error_kind_e answer_kind;

  assign answer_kind = (response.verdict == HDR_TOO_MANY_IMMEDIATE || place_refused) && !too_long ?
      RXERR_IMMEDIATE : RXERR_FORMAT;

  always_comb begin
    answer_error            = '0;
    answer_error.kind       = answer_kind;
    answer_error.conn       = header_conn_q;
    answer_error.task_index = response.task_index;
    answer_error.task_valid = answer.task_valid;
    answer_error.bhs        = header_bhs_q;
  end

  // Data digest failures
  rx_error_t data_error;

  always_comb begin
    data_error            = '0;
    data_error.kind       = RXERR_DATA_DIGEST;
    data_error.conn       = sub_beat.conn;
    data_error.task_index = sub_beat.task_index;
    data_error.task_valid = sub_beat.task_valid;
    data_error.bhs        = bhs_current;
  end

  // Release a parked header: store its answer in the context and end a PDU with no data
  place_item_t release_item;
  logic        release_end;

  assign release_write = releasing && advance && place_owned;
  assign release_end   = !resolve_q.stop && header_length == '0 && resolve_q.end_wanted;

  always_comb begin
    release_context                = '0;
    release_context.header_digest  = header_digest_q;
    release_context.data_digest    = data_digest_q;
    release_context.session        = header_session_q;
    release_context.bhs            = header_bhs_q;
    release_context.bhs_count      = 6'(BhsBytes);
    release_context.crc            = CrcSeed;
    release_context.dest           = resolve_q.dest;
    release_context.task_index     = resolve_q.task_index;
    release_context.task_valid     = resolve_q.task_valid;
    release_context.buffer_offset  = resolve_q.buffer_offset;
    release_context.control_offset = resolve_q.control_offset;
    release_context.format_error   = resolve_q.format_error;
    release_context.end_wanted     = resolve_q.end_wanted;
    if (resolve_q.stop) begin
      release_context.phase = PARSE_STOPPED;
    end else if (header_length != '0) begin
      release_context.phase     = PARSE_DATA;
      release_context.remaining = header_length;
    end else begin
      release_context.phase          = PARSE_BHS;
      release_context.remaining      = pdu_len_t'(BhsBytes);
      release_context.dest           = DEST_NONE;
      release_context.task_valid     = 1'b0;
      release_context.buffer_offset  = '0;
      release_context.control_offset = '0;
      release_context.format_error   = 1'b0;
      release_context.end_wanted     = 1'b0;
    end
  end

  always_comb begin
    release_item = '0;
    release_item.conn = header_conn_q;
    release_item.end_valid = 1'b1;
    release_item.end_message =
        describe_end(header_bhs_q, header_conn_q, resolve_q.task_index, resolve_q.task_valid,
                     !resolve_q.format_error, resolve_q.dest inside {DEST_PING, DEST_PING_SKIP});
  end

  assign release_valid = release_write;
  assign release_conn  = header_conn_q;

  // Step the running CRC and BHS
  always_ff @(posedge clk) begin
    if (run_step) begin
      crc_q <= crc_next;
      bhs_q <= bhs_next;
    end
  end

  // Keep the dispatched header apart from the running registers, which the next chunk reloads
  always_ff @(posedge clk) begin
    if (header_state_q == HEADER_IDLE && run_step && sub_beat.header_done) begin
      request_q        <= header_request(bhs_next, sub_beat.conn, parse_state.session);
      header_bhs_q     <= bhs_next;
      header_session_q <= parse_state.session;
      header_digest_q  <= parse_state.header_digest;
      data_digest_q    <= parse_state.data_digest;
    end
  end

  // Step the header dispatch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_state_q  <= HEADER_IDLE;
      request_valid_q <= 1'b0;
      error_valid_q   <= 1'b0;
      header_ok_q     <= 1'b0;
      header_conn_q   <= '0;
      header_parked_q <= 1'b0;
      record_word_q   <= '0;
    end else begin
      error_valid_q <= 1'b0;
      case (header_state_q)
        HEADER_IDLE: begin
          if (data_failed) begin
            reject_resolve_q <= 1'b0;
            header_state_q   <= HEADER_REJECT;
          end else if (run_step && sub_beat.header_done) begin
            header_state_q  <= direct_request ? HEADER_REQUEST : HEADER_DECODE;
            request_valid_q <= direct_request;
            header_ok_q     <= header_ok;
            header_conn_q   <= sub_beat.conn;
            header_parked_q <= sub_beat.park;
          end
        end
        HEADER_DECODE: begin
          if (header_needs_record) begin
            reject_resolve_q <= 1'b1;
            header_state_q   <= HEADER_REJECT;
          end else if (error_room) begin
            error_valid_q  <= 1'b1;
            header_state_q <= HEADER_RESOLVE;
          end
        end
        HEADER_REQUEST: begin
          if (request_ready) begin
            request_valid_q <= 1'b0;
            header_state_q  <= HEADER_RESPONSE;
          end
        end
        HEADER_RESPONSE: begin
          record_word_q <= '0;
          if (response_valid) begin
            if (answer.format_error) begin
              reject_resolve_q <= 1'b1;
              header_state_q   <= HEADER_REJECT;
            end else if (response.verdict == HDR_HEADER_TO_FIRMWARE) begin
              header_state_q <= HEADER_FIRMWARE;
            end else begin
              header_state_q <= wants_record ? HEADER_RECORD : HEADER_RESOLVE;
            end
          end
        end
        HEADER_FIRMWARE: header_state_q <= HEADER_RESOLVE;
        HEADER_RECORD: begin
          if (advance && place_owned) begin
            record_word_q <= record_word_q + 3'd1;
            if (record_word_q == 3'(RecordWords - 1)) begin
              header_state_q <= HEADER_RESOLVE;
            end
          end
        end
        HEADER_RESOLVE: begin
          if (resolve_taken || release_write) begin
            header_state_q <= HEADER_IDLE;
          end
        end

        // Report the error once every write taken before it has completed, so a data digest
        // error follows the end of its PDU
        HEADER_REJECT: begin
          if (place_owned) begin
            header_state_q <= HEADER_REJECT_DRAIN;
          end
        end
        HEADER_REJECT_DRAIN: begin
          if (place_owned && !item_valid_q && writes_idle) begin
            header_state_q <= HEADER_REJECT_REPORT;
          end
        end
        HEADER_REJECT_REPORT: begin
          if (place_owned && error_room) begin
            error_valid_q  <= 1'b1;
            header_state_q <= reject_resolve_q ? HEADER_RESOLVE : HEADER_IDLE;
          end
        end
        default: header_state_q <= HEADER_IDLE;
      endcase
    end
  end

  // Hold the header's data
  always_ff @(posedge clk) begin
    case (header_state_q)
      HEADER_DECODE: begin
        resolve_q <= local_answer;
        error_q   <= header_error;
      end
      HEADER_REQUEST: begin
        if (header_kind == HDR_DATA_OUT) begin
          limit_sum_q <= 33'(bhs_word(header_bhs_q, BhsBufferOffsetByte)) + 33'(header_length);
        end else begin
          limit_sum_q <= 33'(header_length);
        end
      end
      HEADER_RESPONSE: begin
        record_offset_q <= login_request ? '0 : response.data_limit;
        resolve_q       <= answer;
        error_q         <= answer_error;
      end
      default: ;
    endcase
    if (data_failed) begin
      error_q <= data_error;
    end
  end

  // Register the place stage input and follow the open placement group
  logic        item_next_valid;
  place_item_t item_next;

  always_comb begin
    item_next_valid = sub_valid && !hold;
    item_next = run_item;
    if (place_owned) begin
      case (header_state_q)
        HEADER_RECORD: begin
          item_next_valid = 1'b1;
          item_next = record_item;
        end
        HEADER_RESOLVE: begin
          item_next_valid = release_end;
          item_next = release_item;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      item_valid_q <= 1'b0;
      group_open_q <= 1'b0;
    end else if (advance) begin
      item_valid_q <= item_next_valid;
      if (item_next_valid && item_next.stop) begin
        group_open_q <= 1'b0;
      end else if (item_next_valid && item_next.place) begin
        group_open_q <= !item_next.flush;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      item_q <= item_next;
    end
  end

  assign request_valid  = request_valid_q;
  assign request        = request_q;
  assign response_ready = header_state_q == HEADER_RESPONSE;
  assign resolve_valid  = header_state_q == HEADER_RESOLVE && !header_parked_q;
  assign resolve        = resolve_q;
  assign item_valid     = item_valid_q;
  assign item           = item_q;
  assign error_valid    = error_valid_q;
  assign error          = error_q;

  // Park the header of an immediate request without data until fw takes it, and end the PDU at
  // once, so the connection goes on while fw has no room
  always_comb begin
    park_record         = '0;
    park_record.session = header_session_q;
    park_record.bhs     = header_bhs_q;
  end

  assign park_valid = header_state_q == HEADER_FIRMWARE;
  assign park_conn  = header_conn_q;
  assign park_place = header_place;
  assign busy           = header_state_q != HEADER_IDLE || item_valid_q || error_valid_q;

endmodule
