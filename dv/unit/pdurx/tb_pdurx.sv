// PDU receive unit testbench

module tb_pdurx;
  import cw_pkg::*;

  localparam int NumConns = 6;
  localparam logic [4:0] TaskShift = 5'd16;
  localparam addr_t TaskBase = 40'h01_0000_0000;
  localparam addr_t ControlBase = 40'h02_0000_0000;
  localparam longint ControlArea = 32768;
  localparam longint LoginData = 64;
  localparam int RecordOffset = (1 << TaskShift) - 64;

  // Knobs
  int unsigned seed;
  int          pdus_per_conn;
  int          quiet_stops;
  int          gap_percent;
  int          stall_percent;
  int          max_cycles;
  bit          do_reset;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  longint      cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Interfaces and unit
  cw_cfg_if cfg_bus (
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
      .T(hdr_req_t)
  ) hdr_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(hdr_rsp_t)
  ) hdr_rsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(pdu_end_t)
  ) pdu_end (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(rx_error_t)
  ) rx_error (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(fw_header_t)
  ) fw_header (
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
      .T(conn_t)
  ) stopped (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(pdu_rx_ctx_t),
      .Depth(ConnCount)
  ) pdu_rx (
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
  cw_ctx_if #(
      .T(sess_cfg_t),
      .Depth(SessCount)
  ) sess_cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_ctx_if #(
      .T(task_cmd_t),
      .Depth(TaskCount)
  ) task_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_dma_wr_if dma_wr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  logic busy;
  logic [ConnCount-1:0] error_backlog;

  // Gate the unit's clock as the top level does, on busy and the valid of every input
  logic        dut_clk;
  logic        dut_enable;
  int unsigned gated_cycles = 0;

  assign dut_enable = busy || rx_chunk.valid || hdr_rsp.valid || conn_cmd.valid ||
      erl_cmd.valid || pdu_rx.rsp_valid || conn_cfg.rsp_valid || sess_cfg.rsp_valid ||
      task_cmd.rsp_valid || dma_wr.done_valid || !rst_n;

  cw_clock_gate u_gate (
      .clk        (clk),
      .enable     (dut_enable),
      .test_enable(1'b0),
      .gated_clk  (dut_clk)
  );

  always @(posedge clk) if (!dut_enable) gated_cycles++;

  cw_pdurx u_dut (
      .clk        (dut_clk),
      .rst_n      (rst_n),
      .cfg        (cfg_bus),
      .busy       (busy),
      .error_backlog(error_backlog),
      .rx_chunk   (rx_chunk),
      .hdr_req    (hdr_req),
      .hdr_rsp    (hdr_rsp),
      .pdu_end    (pdu_end),
      .rx_error   (rx_error),
      .fw_header  (fw_header),
      .conn_cmd   (conn_cmd),
      .erl_cmd    (erl_cmd),
      .stopped    (stopped),
      .pdu_rx     (pdu_rx),
      .conn_cfg   (conn_cfg),
      .sess_cfg   (sess_cfg),
      .task_cmd   (task_cmd),
      .dma_wr     (dma_wr)
  );

  // Configuration
  always_comb begin
    cfg_bus.cfg = '0;
    cfg_bus.cfg.task_buffer_base = TaskBase;
    cfg_bus.cfg.task_buffer_shift = TaskShift;
    cfg_bus.cfg.control_base = ControlBase;
    cfg_bus.init_done = 1'b1;
  end

  function automatic void fail(string message);
    $display("[%0d] FAIL: %s", cycle, message);
    $fatal(1, "TEST FAILED");
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // Reference CRC32C, bit by bit (RFC 3720, appendix B.4 gives the byte order)
  function automatic logic [31:0] crc32c(byte unsigned bytes[$]);
    logic [31:0] crc = 32'hFFFF_FFFF;
    foreach (bytes[index]) begin
      crc = crc ^ 32'(bytes[index]);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? (crc >> 1) ^ 32'h82F6_3B78 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  // PDU model
  class pdu_c;
    int                 id;
    int                 conn;
    byte unsigned       bhs           [48];
    byte unsigned       ahs           [ $];
    byte unsigned       data          [ $];
    int                 dsl;
    logic         [5:0] opcode;
    bit                 header_bad;
    bit                 data_bad;
    bit                 full_limit;
    // verdict a directed case asks task for
    hdr_verdict_e       wanted_verdict;
    bit                 verdict_given;
    bit                 needs_request;
    bit                 end_wanted;
    bit                 answered;
    hdr_rsp_t           response;
    bit                 format_error;
    bit                 firmware_wanted;
    bit                 firmware_seen;
    bit                 errors_final;
    rx_error_t          errors        [ $];
    longint             addrs         [ $];
    hdr_kind_e          kind;
    hdr_kind_e          request_kind;
    bit                 snack_lookup;
    bit                 rdata;

    function automatic logic [31:0] word(int first);
      return {bhs[first], bhs[first+1], bhs[first+2], bhs[first+3]};
    endfunction

    function automatic logic [BhsWidth-1:0] bhs_bits();
      logic [BhsWidth-1:0] bits;
      for (int index = 0; index < 48; index++) bits[8*index+:8] = bhs[index];
      return bits;
    endfunction
  endclass

  pdu_c         conn_pdus              [NumConns] [$];
  int           request_ptr            [NumConns];
  int           end_ptr                [NumConns];
  int           error_ptr              [NumConns];
  byte unsigned streams                [NumConns] [$];
  bit           conn_hd                [NumConns];
  bit           conn_dd                [NumConns];
  sess_t        conn_session           [NumConns];
  bit           conn_dead              [NumConns];
  bit           conn_closed            [NumConns];
  int           next_task;
  int           pdu_count;
  int           three_chunk_headers;
  int           checked_requests;
  int           checked_ends;
  int           checked_errors;
  int           checked_bytes;
  int           checked_stops;
  int           checked_login_commits;
  int           checked_login_releases;
  int           checked_ping_commits;
  int           checked_ping_releases;
  int           checked_updates;
  longint       last_progress;

  // Expected DRAM bytes
  byte unsigned expected_value         [longint];
  int           expected_owner         [longint];
  bit           byte_written           [longint];
  bit           byte_done              [longint];

  // Tell whether task's answer hands out an entry. A login's task index is its session.
  function automatic logic names_entry(pdu_c pdu);
    return pdu.answered && pdu.opcode != OP_LOGIN_REQ &&
        pdu.response.verdict inside {HDR_ACCEPT, HDR_TO_FIRMWARE, HDR_TASK_SET_FULL};
  endfunction

  // Errors that are answered by a Reject, which takes its header from the error itself
  int           checked_rejects;

  function automatic void count_reject(rx_error_t error);
    if (error.kind == RXERR_HEADER_DIGEST) return;
    if (error.kind == RXERR_SNACK && error.bhs[8+:4] == 4'(SNACK_DATA_ACK)) return;
    checked_rejects++;
  endfunction

  bit login_sent[NumConns];
  // A ping's data holds the ping area of its connection until its end, as task keeps it busy
  bit area_held[NumConns];

  function automatic void expect_bytes(pdu_c pdu, longint addr, byte unsigned bytes[$]);
    foreach (bytes[index]) begin
      longint byte_addr = addr + longint'(index);
      if (expected_value.exists(byte_addr)) fail($sformatf("model overlap at %h", byte_addr));
      expected_value[byte_addr] = bytes[index];
      expected_owner[byte_addr] = pdu.id;
      pdu.addrs.push_back(byte_addr);
    end
  endfunction

  // Build one PDU of a connection
  function automatic pdu_c make_pdu(int conn, bit header_bad, int force_opcode = -1,
                                    int force_dsl = -1, int force_data_bad = -1);
    pdu_c pdu = new();
    int pick = $urandom % 100;
    int ahs_words = 0;
    byte unsigned header[$];
    byte unsigned body[$];
    logic [31:0] digest;
    pdu.id   = pdu_count++;
    pdu.conn = conn;
    foreach (pdu.bhs[index]) pdu.bhs[index] = 8'($urandom);
    if (pick < 30) begin
      pdu.opcode = OP_SCSI_CMD;
      pdu.dsl = chance(50) ? int'($urandom % 1500) : 0;
      ahs_words = chance(20) ? int'(1 + $urandom % 3) : 0;
    end else if (pick < 60) begin
      pdu.opcode = OP_DATA_OUT;
      pdu.dsl = 1 + $urandom % 2000;
    end else if (pick < 68) begin
      pdu.opcode = OP_NOP_OUT;
      pdu.dsl = $urandom % 300;
    end else if (pick < 74) begin
      pdu.opcode = OP_TEXT_REQ;
      pdu.dsl = $urandom % 400;
    end else if (pick < 78) begin
      pdu.opcode = OP_TMF_REQ;
      pdu.dsl = 0;
    end else if (pick < 81) begin
      pdu.opcode = OP_LOGOUT_REQ;
      pdu.dsl = 0;
    end else if (pick < 88) begin
      pdu.opcode = OP_SNACK_REQ;
      pdu.dsl = 0;
    end else if (pick < 92) begin
      // A connection has one login slot, so a phase sends at most one Login Request on each
      pdu.opcode = login_sent[conn] ? OP_TEXT_REQ : OP_LOGIN_REQ;
      pdu.dsl = $urandom % 100;
      login_sent[conn] = 1'b1;
    end else begin
      pdu.opcode = 6'h3C;
      pdu.dsl = $urandom % 100;
    end
    if (force_opcode >= 0) begin
      pdu.opcode = 6'(force_opcode);
      pdu.dsl = force_dsl;
      ahs_words = 0;
    end
    pdu.bhs[0] = {1'b0, 1'(chance(30)), pdu.opcode};
    if (pdu.opcode == OP_NOP_OUT && chance(30)) begin
      pdu.bhs[16]   = 8'hFF;
      pdu.bhs[17]   = 8'hFF;
      pdu.bhs[18]   = 8'hFF;
      pdu.bhs[19]   = 8'hFF;
      pdu.bhs[0][6] = 1'b1;
    end
    if (pdu.opcode == OP_DATA_OUT) begin
      int offset = $urandom % 40000;
      {pdu.bhs[40], pdu.bhs[41], pdu.bhs[42], pdu.bhs[43]} = 32'(offset);
    end

    // Half the SNACKs are Data/R2T SNACKs or DataACKs whose BegRun and RunLength fit 16 bits, or
    // R-Data SNACKs with both 0
    if (pdu.opcode == OP_SNACK_REQ && chance(50)) begin
      pdu.bhs[1][3:0] = chance(40) ? 4'(SNACK_DATA_R2T) : chance(60) ? 4'(SNACK_DATA_ACK) :
          4'(SNACK_RDATA);
      {pdu.bhs[40], pdu.bhs[41]} = 16'h0000;
      {pdu.bhs[44], pdu.bhs[45]} = 16'h0000;
      if (pdu.bhs[1][3:0] == 4'(SNACK_RDATA)) begin
        {pdu.bhs[42], pdu.bhs[43]} = 16'h0000;
        {pdu.bhs[46], pdu.bhs[47]} = 16'h0000;
        {pdu.bhs[20], pdu.bhs[21], pdu.bhs[22], pdu.bhs[23]} = $urandom;
      end
    end
    pdu.bhs[4] = 8'(ahs_words);
    {pdu.bhs[5], pdu.bhs[6], pdu.bhs[7]} = 24'(pdu.dsl);
    for (int index = 0; index < 4 * ahs_words; index++) pdu.ahs.push_back(8'($urandom));
    for (int index = 0; index < pdu.dsl; index++) pdu.data.push_back(8'($urandom));
    pdu.header_bad = header_bad;
    pdu.data_bad   = !header_bad && conn_dd[conn] && pdu.dsl != 0 && chance(6);
    if (force_data_bad >= 0) pdu.data_bad = force_data_bad != 0;
    pdu.kind = pdu.opcode == OP_SCSI_CMD ? HDR_COMMAND : pdu.opcode == OP_DATA_OUT ?
        HDR_DATA_OUT : pdu.opcode == OP_SNACK_REQ ? HDR_SNACK : HDR_NON_SCSI;
    pdu.rdata = pdu.opcode == OP_SNACK_REQ && pdu.bhs[1][3:0] == 4'(SNACK_RDATA) &&
        pdu.word(40) == 0 && pdu.word(44) == 0;
    pdu.snack_lookup = pdu.rdata || pdu.opcode == OP_SNACK_REQ && pdu.word(40) < 32'h10000 &&
        pdu.word(44) < 32'h10000 && pdu.bhs[1][3:0] inside {4'(SNACK_DATA_R2T), 4'(SNACK_DATA_ACK)};
    pdu.request_kind = pdu.snack_lookup && pdu.bhs[1][3:0] == 4'(SNACK_DATA_ACK) ? HDR_DATA_OUT :
        pdu.rdata ? HDR_RDATA : pdu.kind;
    pdu.needs_request = !header_bad && (pdu.snack_lookup ||
                                        pdu.opcode inside {OP_SCSI_CMD, OP_DATA_OUT, OP_NOP_OUT,
                                                           OP_TEXT_REQ, OP_TMF_REQ, OP_LOGOUT_REQ,
                                                           OP_LOGIN_REQ});
    pdu.end_wanted = !header_bad && (pdu.needs_request || pdu.opcode == OP_SNACK_REQ);

    // Serialise with digests and padding
    foreach (pdu.bhs[index]) header.push_back(pdu.bhs[index]);
    foreach (pdu.ahs[index]) header.push_back(pdu.ahs[index]);
    foreach (header[index]) streams[conn].push_back(header[index]);
    if (conn_hd[conn]) begin
      digest = crc32c(header);
      if (header_bad) digest ^= 32'h1 << ($urandom % 32);
      for (int index = 0; index < 4; index++) streams[conn].push_back(digest[8*index+:8]);
    end
    if (pdu.dsl != 0) begin
      foreach (pdu.data[index]) body.push_back(pdu.data[index]);
      while (body.size() % 4 != 0) body.push_back(8'($urandom));
      foreach (body[index]) streams[conn].push_back(body[index]);
      if (conn_dd[conn]) begin
        digest = crc32c(body);
        if (pdu.data_bad) digest ^= 32'h1 << ($urandom % 32);
        for (int index = 0; index < 4; index++) streams[conn].push_back(digest[8*index+:8]);
      end
    end

    // Errors known without the task's answer
    if (!pdu.needs_request) begin
      rx_error_t error = '0;
      error.conn = conn_t'(conn);
      error.bhs  = pdu.bhs_bits();
      if (header_bad) error.kind = RXERR_HEADER_DIGEST;
      else if (pdu.opcode == OP_SNACK_REQ) error.kind = RXERR_SNACK;
      else error.kind = RXERR_FORMAT;
      if (error.kind == RXERR_SNACK) error.task_index = task_t'(conn_session[conn]);
      pdu.errors.push_back(error);
      if (pdu.data_bad) begin
        error.kind = RXERR_DATA_DIGEST;
        error.task_index = '0;
        pdu.errors.push_back(error);
      end
      pdu.errors_final = 1'b1;
    end
    return pdu;
  endfunction

  // Task model: answer each header and record what must be placed. Answers for one connection
  // can be held back, to show that the others go on meanwhile.
  hdr_rsp_t response_queue[$];
  longint   response_due  [$];
  bit       answers_held = 1'b0;
  int       held_conn = 0;
  bit       ends_held = 1'b0;
  bit       firmware_held = 1'b0;

  // Tell whether an earlier request of the connection holds the park place that a request needs
  function automatic bit place_taken(pdu_c pdu);
    foreach (conn_pdus[pdu.conn][index]) begin
      pdu_c other = conn_pdus[pdu.conn][index];
      if (other != pdu && other.answered && other.firmware_wanted && !other.firmware_seen &&
          (other.opcode == OP_TMF_REQ) == (pdu.opcode == OP_TMF_REQ))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void answer(pdu_c pdu);
    hdr_rsp_t response = '0;
    int pick = $urandom % 100;
    int limit;
    bit place;
    bit limit_ok;
    bit refused = 1'b0;
    int base_offset = 0;
    rx_error_t error = '0;
    response.conn = conn_t'(pdu.conn);
    if (pdu.kind == HDR_NON_SCSI) begin
      // task accepts every Login Request into the login slot, and names the task buffer of
      // any other request, whose header record follows the data limit
      if (pdu.opcode == OP_LOGIN_REQ) response.verdict = HDR_ACCEPT;
      else if (pdu.word(16) == 32'hFFFF_FFFF) response.verdict = HDR_DISCARD;
      else if (pick < 75) response.verdict = HDR_ACCEPT;
      else if (pick < 85) response.verdict = HDR_DISCARD;
      else if (pick < 93) response.verdict = HDR_PROTOCOL_ERROR;
      else response.verdict = HDR_TOO_MANY_IMMEDIATE;
      // An immediate request without data goes to firmware with its header and no entry
      if (pdu.opcode != OP_LOGIN_REQ && pdu.opcode != OP_NOP_OUT && pdu.bhs[0][6] &&
          pdu.dsl == 0 && chance(60)) begin
        response.verdict = HDR_HEADER_TO_FIRMWARE;
        pdu.firmware_wanted = 1'b1;
      end
      // task echoes an immediate ping of up to 16 KiB from the ping area of its connection
      if (pdu.opcode == OP_NOP_OUT && pdu.bhs[0][6] && pdu.word(16) != 32'hFFFF_FFFF &&
          pdu.dsl <= PingAreaBytes && response.verdict == HDR_ACCEPT) begin
        response.verdict = pdu.dsl != 0 && area_held[pdu.conn] ? HDR_TOO_MANY_IMMEDIATE : HDR_PING;
      end
      if (pdu.verdict_given) response.verdict = pdu.wanted_verdict;
      // pdurx parks one Task Management and one Text or Logout request per connection. A request
      // whose place is taken is refused while firmware holds the queue. Otherwise firmware may
      // free the place before the answer arrives, so the model answers it with a discard.
      if (response.verdict == HDR_HEADER_TO_FIRMWARE && place_taken(pdu)) begin
        pdu.firmware_wanted = 1'b0;
        if (firmware_held) refused = 1'b1;
        else response.verdict = HDR_DISCARD;
      end
      if (response.verdict == HDR_HEADER_TO_FIRMWARE) begin
        response.task_index = '0;
        limit = 0;
      end else if (response.verdict == HDR_PING) begin
        response.task_index = '0;
        response.data_addr = ControlBase +
            addr_t'(longint'(pdu.conn) * ControlArea + longint'(PingAreaOffset));
        limit = chance(10) && !pdu.full_limit ? pdu.dsl / 2 : PingAreaBytes;
      end else if (pdu.opcode == OP_LOGIN_REQ) begin
        response.task_index = task_t'($urandom);
        response.data_addr = ControlBase + addr_t'(longint'(pdu.conn) * ControlArea + LoginData);
        // Draw the short limit even when it is not used, so the random stream stays the same
        limit = chance(10) && !pdu.full_limit ? pdu.dsl / 2 : 8192;
      end else begin
        response.task_index = task_t'(next_task);
        next_task = (next_task + 1) % 256;
        response.data_addr = TaskBase + (addr_t'(response.task_index) << TaskShift);
        limit = chance(10) ? pdu.dsl / 2 : RecordOffset;
      end
    end else begin
      if (pick < 70) response.verdict = HDR_ACCEPT;
      else if (pick < 78) response.verdict = HDR_TO_FIRMWARE;
      else if (pick < 86) response.verdict = HDR_DISCARD;
      else if (pick < 93) response.verdict = HDR_TASK_SET_FULL;
      else response.verdict = HDR_PROTOCOL_ERROR;
      response.task_index = task_t'(next_task);
      next_task = (next_task + 1) % 256;
      response.data_addr = TaskBase + (addr_t'(response.task_index) << TaskShift);
      if (pdu.kind == HDR_DATA_OUT) base_offset = int'(pdu.word(40));
      if (pdu.snack_lookup) begin
        response.verdict = pick < 70 ? HDR_DISCARD : HDR_PROTOCOL_ERROR;
      end
      limit = chance(10) ? base_offset + pdu.dsl / 2 : base_offset + pdu.dsl + int'($urandom % 64);
      if (pdu.kind == HDR_COMMAND && response.verdict == HDR_TO_FIRMWARE && !chance(10))
        limit = RecordOffset;
    end
    response.data_limit = offset_t'(limit);
    pdu.response = response;
    pdu.answered = 1'b1;

    place = response.verdict inside {HDR_ACCEPT, HDR_TO_FIRMWARE, HDR_PING};
    limit_ok = base_offset + pdu.dsl <= limit;
    pdu.format_error = (place && !limit_ok) || refused ||
        response.verdict inside {HDR_PROTOCOL_ERROR, HDR_TOO_MANY_IMMEDIATE};

    // Header record of a request for firmware: a login's at the start of its slot, any other's at
    // the data limit of its task buffer. A header that fails gets no record, and neither does a
    // ping in the ping area.
    if ((pdu.kind == HDR_NON_SCSI || (pdu.kind == HDR_COMMAND &&
                                      response.verdict == HDR_TO_FIRMWARE)) && place && limit_ok &&
        response.verdict != HDR_PING) begin
      byte unsigned record[$];
      longint record_addr;
      foreach (pdu.bhs[index]) record.push_back(pdu.bhs[index]);
      repeat (16) record.push_back(8'h00);
      if (pdu.opcode == OP_LOGIN_REQ) record_addr = longint'(response.data_addr) - LoginData;
      else record_addr = longint'(response.data_addr) + longint'(limit);
      expect_bytes(pdu, record_addr, record);
    end
    if (place && limit_ok && pdu.dsl != 0)
      expect_bytes(pdu, longint'(response.data_addr) + longint'(base_offset), pdu.data);
    if (response.verdict == HDR_PING && place && limit_ok && pdu.dsl != 0)
      area_held[pdu.conn] = 1'b1;

    // Errors, in the order they are found
    error.conn = conn_t'(pdu.conn);
    error.task_index = response.task_index;
    error.task_valid = names_entry(pdu);
    error.bhs = pdu.bhs_bits();
    if (pdu.format_error) begin
      error.kind = response.verdict == HDR_TOO_MANY_IMMEDIATE || refused ? RXERR_IMMEDIATE :
          RXERR_FORMAT;
      pdu.errors.push_back(error);
    end
    if (pdu.data_bad) begin
      error.kind = RXERR_DATA_DIGEST;
      pdu.errors.push_back(error);
    end
    pdu.errors_final = 1'b1;
    response_queue.push_back(response);
    response_due.push_back(cycle + longint'(int'($urandom % 12)));
  endfunction

  // Error backlog: the errors of each connection between the push into the unit's error queue
  // and their handshake on rx_error. The bit must follow this count within two cycles.
  int  queued_errors   [ConnCount];
  int  steady_cycles   [ConnCount];
  bit  backlog_expected[ConnCount];
  int  backlog_cycles = 0;
  int  backlog_pairs = 0;
  bit  errors_held = 1'b0;
  logic                 busy_before = 1'b0;
  logic [ConnCount-1:0] backlog_before = '0;

  task automatic backlog_model();
    int set_now = 0;
    if (u_dut.u_error_fifo.push_valid && u_dut.u_error_fifo.push_ready)
      queued_errors[int'(u_dut.error.conn)]++;
    if (rx_error.valid && rx_error.ready) queued_errors[int'(rx_error.data.conn)]--;
    for (int conn = 0; conn < ConnCount; conn++) begin
      bit expected = queued_errors[conn] != 0;
      if (queued_errors[conn] < 0) fail($sformatf("rx_error of conn %0d never queued", conn));
      if (expected != backlog_expected[conn]) steady_cycles[conn] = 0;
      else steady_cycles[conn]++;
      backlog_expected[conn] = expected;
      if (steady_cycles[conn] >= 2 && error_backlog[conn] != expected)
        fail($sformatf("error_backlog[%0d] is %0b with %0d errors queued for %0d cycles", conn,
                       error_backlog[conn], queued_errors[conn], steady_cycles[conn] + 1));
      if (error_backlog[conn]) set_now++;
    end
    if (set_now != 0) backlog_cycles++;
    if (set_now >= 2) backlog_pairs++;

    // The top level stops the unit's clock while busy and every wake input are low, so the
    // vector may change only after a cycle with busy set
    if (!busy_before && error_backlog != backlog_before)
      fail($sformatf("error_backlog changed from %h to %h after a cycle without busy",
                     backlog_before, error_backlog));
    busy_before = busy;
    backlog_before = error_backlog;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (queued_errors[conn]) begin
        queued_errors[conn] = 0;
        steady_cycles[conn] = 0;
        backlog_expected[conn] = 1'b0;
      end
      busy_before = 1'b1;
    end else begin
      backlog_model();
    end
  end

  // Drive registers, updated only with nonblocking assignments
  logic        hdr_req_ready_d;
  logic        hdr_rsp_valid_d;
  hdr_rsp_t    hdr_rsp_data_d;
  logic        pdu_end_ready_d;
  logic        rx_error_ready_d;
  logic        fw_header_ready_d;
  logic        stopped_ready_d;
  logic        dma_req_ready_d;
  logic        dma_data_ready_d;
  logic        dma_done_valid_d;
  logic        context_req_ready_d;
  logic        context_rsp_valid_d;
  pdu_rx_ctx_t context_rsp_data_d;
  logic        config_req_ready_d;
  logic        config_rsp_valid_d;
  conn_cfg_t   config_rsp_data_d;

  assign hdr_req.ready = hdr_req_ready_d;
  assign hdr_rsp.valid = hdr_rsp_valid_d;
  assign hdr_rsp.data = hdr_rsp_data_d;
  assign pdu_end.ready = pdu_end_ready_d;
  assign rx_error.ready = rx_error_ready_d;
  assign fw_header.ready = fw_header_ready_d;
  assign stopped.ready = stopped_ready_d;
  assign dma_wr.req_ready = dma_req_ready_d;
  assign dma_wr.data_ready = dma_data_ready_d;
  assign dma_wr.done_valid = dma_done_valid_d;
  assign dma_wr.done = '0;
  assign pdu_rx.req_ready = context_req_ready_d;
  assign pdu_rx.rsp_valid = context_rsp_valid_d;
  assign pdu_rx.rsp_data = context_rsp_data_d;
  assign conn_cfg.req_ready = config_req_ready_d;
  assign conn_cfg.rsp_valid = config_rsp_valid_d;
  assign conn_cfg.rsp_data = config_rsp_data_d;
  assign sess_cfg.req_ready = 1'b1;
  assign sess_cfg.rsp_valid = 1'b0;
  assign sess_cfg.rsp_data = '0;
  assign task_cmd.req_ready = 1'b1;
  assign task_cmd.rsp_valid = 1'b0;
  assign task_cmd.rsp_data = '0;

  // Header requests
  task automatic take_request();
    begin
      hdr_req_t request = hdr_req.data;
      int conn = int'(request.conn);
      pdu_c pdu;
      if (conn >= NumConns) fail("request for an unused connection");
      while (request_ptr[conn] < conn_pdus[conn].size() &&
             !conn_pdus[conn][request_ptr[conn]].needs_request)
      request_ptr[conn]++;
      if (request_ptr[conn] >= conn_pdus[conn].size())
        fail($sformatf("unexpected hdr_req conn %0d", conn));
      pdu = conn_pdus[conn][request_ptr[conn]++];
      // A Data-Out's I bit is reserved and passed as 0, and a SNACK for task is immediate with
      // BegRun and RunLength in its CmdSN, or the SNACK Tag of an R-Data SNACK
      if (request.kind != pdu.request_kind || request.session != conn_session[conn] ||
          request.immediate != (pdu.snack_lookup || pdu.opcode == OP_LOGIN_REQ ||
                                (pdu.bhs[0][6] && pdu.opcode != OP_DATA_OUT)) ||
          request.cmd_sn != (pdu.rdata ? pdu.word(20) : pdu.snack_lookup ?
                             {pdu.word(40)[15:0], pdu.word(44)[15:0]} : pdu.word(24)) ||
          request.itt != pdu.word(
              16
          ) || request.ttt != pdu.word(
              20
          ) || request.bhs != pdu.bhs_bits())
        fail($sformatf(
             "hdr_req mismatch conn %0d pdu %0d: got %p expected bhs %h session %0d",
             conn,
             pdu.id,
             request,
             pdu.bhs_bits(),
             conn_session[conn]
             ));
      answer(pdu);
      checked_requests++;
      last_progress = cycle;
    end
  endtask

  // PDU ends
  task automatic take_end();
    begin
      pdu_end_t message = pdu_end.data;
      int conn = int'(message.conn);
      pdu_c pdu;
      pdu_end_t expected = '0;
      if (conn >= NumConns) fail("pdu_end for an unused connection");
      while (end_ptr[conn] < conn_pdus[conn].size() && !conn_pdus[conn][end_ptr[conn]].end_wanted)
      end_ptr[conn]++;
      if (end_ptr[conn] >= conn_pdus[conn].size())
        fail($sformatf("unexpected pdu_end conn %0d", conn));
      pdu = conn_pdus[conn][end_ptr[conn]++];
      expected.kind = pdu.kind;
      expected.conn = conn_t'(conn);
      expected.task_index = pdu.answered ? pdu.response.task_index : '0;
      expected.task_valid = names_entry(pdu);
      expected.commit = !pdu.data_bad && !pdu.format_error;
      expected.final_flag = pdu.bhs[1][7];
      expected.exp_stat_sn = pdu.word(28);
      expected.length = offset_t'(pdu.dsl);
      expected.itt = pdu.word(16);
      expected.ping = pdu.answered && pdu.response.verdict == HDR_PING;
      if (expected.ping) begin
        area_held[conn] = 1'b0;
        if (expected.commit) checked_ping_commits++;
        else checked_ping_releases++;
      end
      if (pdu.kind == HDR_DATA_OUT) begin
        expected.offset  = offset_t'(pdu.word(40));
        expected.data_sn = pdu.word(36);
      end else begin
        expected.data_sn = 32'(pdu.opcode);
      end
      if (pdu.opcode == OP_LOGIN_REQ) begin
        if (expected.commit) checked_login_commits++;
        else checked_login_releases++;
      end
      if (message != expected)
        fail(
            $sformatf(
            "pdu_end mismatch conn %0d pdu %0d: got %p expected %p", conn, pdu.id, message, expected
            ));
      foreach (pdu.addrs[index]) begin
        longint byte_addr = pdu.addrs[index];
        if (!byte_done.exists(byte_addr))
          fail($sformatf("pdu_end before byte %h completed", byte_addr));
        expected_value.delete(byte_addr);
        expected_owner.delete(byte_addr);
        byte_written.delete(byte_addr);
        byte_done.delete(byte_addr);
        checked_bytes++;
      end
      checked_ends++;
      last_progress = cycle;
    end
  endtask

  // Receive errors
  task automatic take_error();
    begin
      rx_error_t error = rx_error.data;
      int conn = int'(error.conn);
      bit matched = 1'b0;
      if (conn >= NumConns) fail("rx_error for an unused connection");
      while (!matched) begin
        pdu_c pdu;
        if (error_ptr[conn] >= conn_pdus[conn].size())
          fail($sformatf("unexpected rx_error %s conn %0d", error.kind.name(), conn));
        pdu = conn_pdus[conn][error_ptr[conn]];
        if (pdu.errors.size() != 0) begin
          count_reject(pdu.errors[0]);
          if (error != pdu.errors[0])
            fail($sformatf(
                 "rx_error mismatch conn %0d pdu %0d (opcode %h, %0d bytes): got %s expected %s",
                 conn,
                 pdu.id,
                 pdu.opcode,
                 pdu.dsl,
                 error.kind.name(),
                 pdu.errors[0].kind.name()
                 ));
          void'(pdu.errors.pop_front());
          matched = 1'b1;
        end else if (pdu.errors_final) begin
          error_ptr[conn]++;
        end else begin
          fail($sformatf(
               "rx_error %s conn %0d before its header was answered", error.kind.name(), conn));
        end
      end
      checked_errors++;
      last_progress = cycle;
    end
  endtask

  // Headers handed to firmware, in stream order per connection
  int checked_firmware = 0;

  task automatic take_firmware();
    fw_header_t message = fw_header.data;
    int conn = int'(message.conn);
    bit matched = 1'b0;
    if (conn >= NumConns) fail("fw_header for an unused connection");
    foreach (conn_pdus[conn][index]) begin
      pdu_c pdu = conn_pdus[conn][index];
      if (matched || !pdu.firmware_wanted || pdu.firmware_seen) continue;
      if (!pdu.answered) fail($sformatf("fw_header on conn %0d before its header was answered", conn));
      if (message.bhs != pdu.bhs_bits())
        fail($sformatf("fw_header on conn %0d carries another header than PDU %0d", conn, pdu.id));
      if (message.kind != (pdu.opcode == OP_TMF_REQ ? EXC_TMF :
                           pdu.opcode == OP_LOGOUT_REQ ? EXC_LOGOUT : EXC_TEXT))
        fail($sformatf("fw_header of PDU %0d has kind %s", pdu.id, message.kind.name()));
      pdu.firmware_seen = 1'b1;
      matched = 1'b1;
    end
    if (!matched) fail($sformatf("unexpected fw_header on conn %0d", conn));
    checked_firmware++;
    last_progress = cycle;
  endtask

  // Stops
  localparam int QuietConn = NumConns - 1;

  int stop_expected[$];
  bit stop_pending[NumConns];

  // Stop and reopen a connection without traffic while the others place their data. Each stop
  // closes the placement run that is open at that moment.
  task automatic stop_quiet_connection();
    for (int round = 0; round < quiet_stops; round++) begin
      repeat (20 + $urandom % 300) @(posedge clk);
      send_command(chance(50), CONN_STOP, QuietConn);
      while (stop_pending[QuietConn]) @(posedge clk);
      send_command(chance(50), CONN_OPEN, QuietConn);
      conn_closed[QuietConn] = 1'b0;
    end
    $display("[%0d] %0d stops of connection %0d under traffic", cycle, quiet_stops, QuietConn);
  endtask

  task automatic take_stop();
    begin
      int conn = int'(stopped.data);
      if (stop_expected.size() == 0 || stop_expected[0] != conn)
        fail($sformatf("unexpected stop %0d", conn));
      void'(stop_expected.pop_front());
      stop_pending[conn] = 1'b0;
      if (dma_outstanding[conn] != 0)
        fail($sformatf("stop of %0d before its writes completed", conn));
      conn_closed[conn] = 1'b1;
      checked_stops++;
      last_progress = cycle;
    end
  endtask

  // DMA write model
  typedef struct {
    longint addr;
    int     len;
    int     beats;
    int     sent;
    int     conn;
    longint bytes[$];
  } dma_request_t;

  dma_request_t dma_requests   [       $];
  dma_request_t dma_finished   [       $];
  longint       dma_due        [       $];
  int           dma_outstanding[NumConns];

  task automatic dma_model();
    if (dma_wr.req_valid && dma_wr.req_ready) begin
      dma_request_t request;
      request.addr  = longint'(dma_wr.req.addr);
      request.len   = int'(dma_wr.req.len);
      request.beats = (int'(dma_wr.req.addr[3:0]) + request.len + 15) / 16;
      request.sent  = 0;
      request.conn  = int'(dma_wr.req.conn);
      if (request.len == 0) fail("zero-length write");
      if (request.conn >= NumConns || conn_closed[request.conn])
        fail($sformatf("write for stopped or unused connection %0d", request.conn));
      if (!(dma_wr.req.region inside {REGION_TASK_BUFFER, REGION_CONTROL})) fail("bad region");
      if ((dma_wr.req.region == REGION_CONTROL) != (request.addr >= longint'(ControlBase)))
        fail("region does not match the address");
      dma_requests.push_back(request);
      dma_outstanding[request.conn]++;
    end
    if (rst_n && dma_wr.data_valid && dma_wr.data_ready) begin
      longint beat_addr;
      if (dma_requests.size() == 0) fail("write data before its request");
      beat_addr = (dma_requests[0].addr & ~longint'(15)) + 16 * dma_requests[0].sent;
      for (int lane = 0; lane < 16; lane++) begin
        longint byte_addr = beat_addr + longint'(lane);
        bit inside_request = byte_addr >= dma_requests[0].addr &&
            byte_addr < dma_requests[0].addr + longint'(dma_requests[0].len);
        if (dma_wr.data.strb[lane] != inside_request)
          fail($sformatf("strobe %0d wrong at %h", lane, byte_addr));
        if (inside_request) begin
          if (!expected_value.exists(byte_addr))
            fail($sformatf("unexpected write at %h", byte_addr));
          if (byte_written.exists(byte_addr)) fail($sformatf("second write at %h", byte_addr));
          if (expected_value[byte_addr] != dma_wr.data.data[8*lane+:8])
            fail($sformatf(
                 "wrong byte at %h: %h expected %h",
                 byte_addr,
                 dma_wr.data.data[8*lane+:8],
                 expected_value[byte_addr]
                 ));
          byte_written[byte_addr] = 1'b1;
          dma_requests[0].bytes.push_back(byte_addr);
        end
      end
      dma_requests[0].sent++;
      if (dma_wr.data.last != (dma_requests[0].sent == dma_requests[0].beats))
        fail("last flag wrong");
      if (dma_requests[0].sent == dma_requests[0].beats) begin
        dma_finished.push_back(dma_requests.pop_front());
        dma_due.push_back(cycle + 2 + longint'(int'($urandom % 20)));
      end
    end
    if (dma_wr.done_valid) begin
      dma_request_t request = dma_finished.pop_front();
      void'(dma_due.pop_front());
      foreach (request.bytes[index]) byte_done[request.bytes[index]] = 1'b1;
      dma_outstanding[request.conn]--;
    end
  endtask

  // Context store model: reads see every write accepted before them
  pdu_rx_ctx_t context_memory   [ConnCount];
  pdu_rx_ctx_t context_responses[        $];
  longint      context_due      [        $];
  conn_cfg_t   config_memory    [ConnCount];
  conn_cfg_t   config_responses [        $];
  longint      config_due       [        $];

  task automatic context_model();
    if (pdu_rx.rsp_valid) begin
      void'(context_responses.pop_front());
      void'(context_due.pop_front());
    end
    if (pdu_rx.req_valid && pdu_rx.req_ready) begin
      if (pdu_rx.req_write) context_memory[pdu_rx.req_index] = pdu_rx.req_data;
      else begin
        longint due = cycle + 1 + longint'(int'($urandom % 4));
        if (context_due.size() != 0 && due < context_due[$]) due = context_due[$];
        context_responses.push_back(context_memory[pdu_rx.req_index]);
        context_due.push_back(due);
      end
    end
    if (conn_cfg.rsp_valid) begin
      void'(config_responses.pop_front());
      void'(config_due.pop_front());
    end
    if (conn_cfg.req_valid && conn_cfg.req_ready) begin
      config_responses.push_back(config_memory[conn_cfg.req_index]);
      config_due.push_back(cycle + 1 + longint'(int'($urandom % 3)));
    end
  endtask

  // Chunk driver
  typedef struct {
    int           conn;
    bit           timed;
    byte unsigned bytes[$];
  } chunk_t;

  chunk_t    chunks       [$];
  int        chunk_offset;
  longint    timed_first;
  longint    timed_last;
  int        timed_beats = 0;
  int        timed_switches = 0;
  logic      chunk_valid;
  rx_chunk_t chunk_beat;

  assign rx_chunk.valid = chunk_valid;
  assign rx_chunk.data  = chunk_beat;

  task automatic chunk_model();
    rx_chunk_t beat = '0;
    if (rx_chunk.valid && rx_chunk.ready && chunks[0].timed) begin
      if (timed_beats == 0) timed_first = cycle;
      timed_last = cycle;
      timed_beats++;
      if (chunk_offset == 0) timed_switches++;
    end
    if (rx_chunk.valid && rx_chunk.ready) begin
      chunk_offset += 8;
      if (chunk_offset >= chunks[0].bytes.size()) begin
        void'(chunks.pop_front());
        chunk_offset = 0;
      end
      last_progress = cycle;
    end
    if (chunk_valid && !rx_chunk.ready) return;
    chunk_valid <= 1'b0;
    if (chunks.size() == 0) return;
    if (chance(gap_percent)) return;
    beat.conn  = conn_t'(chunks[0].conn);
    beat.first = chunk_offset == 0;
    for (int lane = 0; lane < 8; lane++) begin
      if (chunk_offset + lane < chunks[0].bytes.size()) begin
        beat.data[8*lane+:8] = chunks[0].bytes[chunk_offset+lane];
        beat.keep[lane] = 1'b1;
      end
    end
    beat.last = chunk_offset + 8 >= chunks[0].bytes.size();
    chunk_beat  <= beat;
    chunk_valid <= 1'b1;
  endtask

  // Run every model once a cycle, then update what the unit sees
  always @(posedge clk) begin
    if (!rst_n) begin
      chunk_valid <= 1'b0;
      hdr_req_ready_d <= 1'b0;
      hdr_rsp_valid_d <= 1'b0;
      pdu_end_ready_d <= 1'b0;
      rx_error_ready_d <= 1'b0;
      fw_header_ready_d <= 1'b0;
      stopped_ready_d <= 1'b0;
      dma_req_ready_d <= 1'b0;
      dma_data_ready_d <= 1'b0;
      dma_done_valid_d <= 1'b0;
      context_req_ready_d <= 1'b0;
      context_rsp_valid_d <= 1'b0;
      config_req_ready_d <= 1'b0;
      config_rsp_valid_d <= 1'b0;
    end else begin
      if (hdr_req.valid && hdr_req.ready) take_request();
      if (hdr_rsp.valid && hdr_rsp.ready) begin
        void'(response_queue.pop_front());
        void'(response_due.pop_front());
      end
      if (pdu_end.valid && pdu_end.ready) take_end();
      if (rx_error.valid && rx_error.ready) take_error();
      if (fw_header.valid && fw_header.ready) take_firmware();
      if (stopped.valid && stopped.ready) take_stop();
      dma_model();
      context_model();
      chunk_model();

      hdr_req_ready_d <= !chance(stall_percent);
      hdr_rsp_valid_d <= response_queue.size() != 0 && cycle + 1 >= response_due[0] &&
          !(answers_held && int'(response_queue[0].conn) == held_conn);
      if (response_queue.size() != 0) hdr_rsp_data_d <= response_queue[0];
      pdu_end_ready_d <= !chance(stall_percent) && !ends_held;
      rx_error_ready_d <= !chance(stall_percent) && !errors_held;
      fw_header_ready_d <= !chance(stall_percent) && !firmware_held;
      stopped_ready_d <= !chance(stall_percent);
      dma_req_ready_d <= !chance(stall_percent);
      dma_data_ready_d <= !chance(stall_percent);
      dma_done_valid_d <= dma_finished.size() != 0 && cycle + 1 >= dma_due[0];
      context_req_ready_d <= !chance(stall_percent);
      context_rsp_valid_d <= context_responses.size() != 0 && cycle + 1 >= context_due[0];
      if (context_responses.size() != 0) context_rsp_data_d <= context_responses[0];
      config_req_ready_d <= !chance(stall_percent);
      config_rsp_valid_d <= config_responses.size() != 0 && cycle + 1 >= config_due[0];
      if (config_responses.size() != 0) config_rsp_data_d <= config_responses[0];
    end
  end

  // Cut the streams into interleaved chunks
  task automatic build_chunks();
    int position[NumConns];
    int header_chunks[NumConns];
    foreach (position[conn]) position[conn] = 0;
    forever begin
      int conn;
      int size;
      chunk_t chunk;
      int live = 0;
      foreach (position[index]) if (position[index] < streams[index].size()) live++;
      if (live == 0) break;
      do conn = $urandom % NumConns; while (position[conn] >= streams[conn].size());
      if (chance(45)) size = 1 + $urandom % 24;
      else if (chance(70)) size = 100 + $urandom % 1400;
      else size = 1 + $urandom % 9000;
      if (size > streams[conn].size() - position[conn])
        size = streams[conn].size() - position[conn];
      chunk.conn = conn;
      for (int index = 0; index < size; index++)
      chunk.bytes.push_back(streams[conn][position[conn]+index]);
      position[conn] += size;
      chunks.push_back(chunk);
    end
  endtask

  // Count BHSs that spanned three or more chunks, as a coverage check
  task automatic count_split_headers();
    int start[NumConns];
    int cut[NumConns][$];
    int position[NumConns];
    foreach (position[conn]) position[conn] = 0;
    foreach (chunks[index]) begin
      position[chunks[index].conn] += chunks[index].bytes.size();
      cut[chunks[index].conn].push_back(position[chunks[index].conn]);
    end
    for (int conn = 0; conn < NumConns; conn++) begin
      int offset = 0;
      foreach (conn_pdus[conn][index]) begin
        pdu_c pdu = conn_pdus[conn][index];
        int   pieces = 0;
        foreach (cut[conn][edge_index]) begin
          if (cut[conn][edge_index] > offset && cut[conn][edge_index] < offset + 48) pieces++;
        end
        if (pieces >= 2) three_chunk_headers++;
        offset += 48 + pdu.ahs.size() + (conn_hd[conn] ? 4 : 0);
        if (pdu.dsl != 0) offset += ((pdu.dsl + 3) / 4) * 4 + (conn_dd[conn] ? 4 : 0);
        if (pdu.header_bad) break;
      end
    end
  endtask

  // Commands
  task automatic send_command(bit from_erl, conn_op_e op, int conn);
    conn_cmd_t command;
    command.op   = op;
    command.conn = conn_t'(conn);
    @(negedge clk);
    if (from_erl) begin
      erl_cmd.data  = command;
      erl_cmd.valid = 1'b1;
      do @(posedge clk); while (!erl_cmd.ready);
      @(negedge clk);
      erl_cmd.valid = 1'b0;
    end else begin
      conn_cmd.data  = command;
      conn_cmd.valid = 1'b1;
      do @(posedge clk); while (!conn_cmd.ready);
      @(negedge clk);
      conn_cmd.valid = 1'b0;
    end
    if (op == CONN_STOP || op == CONN_DROP) begin
      stop_expected.push_back(conn);
      stop_pending[conn] = 1'b1;
    end
  endtask

  // Send a command that must be taken within a bound, whatever the pipeline waits for
  task automatic send_command_within(bit from_erl, conn_op_e op, int conn, int limit);
    longint started = cycle;
    bit taken = 1'b0;
    fork
      begin
        send_command(from_erl, op, conn);
        taken = 1'b1;
      end
    join_none
    while (!taken) begin
      @(negedge clk);
      if (cycle - started > longint'(limit))
        fail($sformatf("%s of connection %0d not taken in %0d cycles", op.name(), conn, limit));
    end
    $display("[%0d] %s of connection %0d taken in %0d cycles", cycle, op.name(), conn,
             cycle - started);
  endtask

  // Prepare one phase of traffic
  task automatic prepare_phase(int phase);
    for (int conn = 0; conn < NumConns; conn++) begin
      login_sent[conn] = 1'b0;
      area_held[conn] = 1'b0;
      conn_pdus[conn].delete();
      streams[conn].delete();
      request_ptr[conn] = 0;
      end_ptr[conn] = 0;
      error_ptr[conn] = 0;
      conn_dead[conn] = 1'b0;
      conn_closed[conn] = 1'b0;
      dma_outstanding[conn] = 0;
      conn_hd[conn] = chance(60);
      conn_dd[conn] = chance(60);
      conn_session[conn] = sess_t'($urandom);
      config_memory[conn] = '0;
      config_memory[conn].target_max_recv_dsl = '1;
      config_memory[conn].header_digest = conn_hd[conn];
      config_memory[conn].data_digest = conn_dd[conn];
      config_memory[conn].session = conn_session[conn];
    end
    open_all();
    for (int conn = 0; conn < NumConns; conn++) begin
      int count = pdus_per_conn / 2 + int'($urandom % pdus_per_conn);
      if (quiet_stops != 0 && conn == QuietConn) count = 0;
      for (int index = 0; index < count; index++) begin
        bit header_bad = conn_hd[conn] && index == count - 1 && chance(40);
        conn_pdus[conn].push_back(make_pdu(conn, header_bad));
        if (header_bad) begin
          // Bytes after a bad header must never be delivered
          repeat (200 + $urandom % 400) streams[conn].push_back(8'($urandom));
          conn_dead[conn] = 1'b1;
        end
      end
    end
    build_chunks();
    count_split_headers();
    $display("[%0d] phase %0d: %0d PDUs in %0d chunks", cycle, phase, pdu_count, chunks.size());
  endtask

  function automatic bit phase_done();
    if (chunks.size() != 0 || response_queue.size() != 0 || dma_requests.size() != 0 ||
        dma_finished.size() != 0 || stop_expected.size() != 0)
      return 1'b0;
    for (int conn = 0; conn < NumConns; conn++) begin
      for (int index = 0; index < conn_pdus[conn].size(); index++) begin
        pdu_c pdu = conn_pdus[conn][index];
        if (pdu.errors.size() != 0) return 1'b0;
        if (pdu.needs_request && !pdu.answered) return 1'b0;
        if (pdu.firmware_wanted && !pdu.firmware_seen) return 1'b0;
      end
      while (end_ptr[conn] < conn_pdus[conn].size() && !conn_pdus[conn][end_ptr[conn]].end_wanted)
      end_ptr[conn]++;
      if (end_ptr[conn] < conn_pdus[conn].size()) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Name what a phase still waits for
  function automatic string waiting_for();
    for (int conn = 0; conn < NumConns; conn++) begin
      for (int index = 0; index < conn_pdus[conn].size(); index++) begin
        pdu_c pdu = conn_pdus[conn][index];
        if (pdu.errors.size() != 0) return $sformatf("an error of PDU %0d", pdu.id);
        if (pdu.needs_request && !pdu.answered) return $sformatf("the header of PDU %0d", pdu.id);
        if (pdu.firmware_wanted && !pdu.firmware_seen)
          return $sformatf("the firmware header of PDU %0d", pdu.id);
      end
      if (end_ptr[conn] < conn_pdus[conn].size())
        return $sformatf("the end of PDU %0d", conn_pdus[conn][end_ptr[conn]].id);
    end
    return "nothing";
  endfunction

  task automatic wait_phase(int phase);
    last_progress = cycle;
    while (!phase_done()) begin
      @(negedge clk);
      if (cycle - last_progress > 20000) begin
        fail($sformatf("phase %0d made no progress, waiting for %s", phase, waiting_for()));
      end
      if (cycle > longint'(max_cycles)) fail("cycle watchdog expired");
    end
    repeat (50) @(negedge clk);
    if (expected_value.size() != 0)
      fail($sformatf("%0d expected bytes never placed", expected_value.size()));
    if (busy) fail("busy still high after the phase");
  endtask

  task automatic open_all();
    for (int conn = 0; conn < NumConns; conn++) begin
      send_command(conn % 2 == 0, CONN_OPEN, conn);
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    chunks.delete();
    chunk_offset = 0;
    response_queue.delete();
    response_due.delete();
    dma_requests.delete();
    dma_finished.delete();
    dma_due.delete();
    context_responses.delete();
    context_due.delete();
    config_responses.delete();
    config_due.delete();
    stop_expected.delete();
    expected_value.delete();
    expected_owner.delete();
    byte_written.delete();
    byte_done.delete();
    for (int conn = 0; conn < NumConns; conn++) conn_pdus[conn].delete();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Clear the traffic model of every connection, keeping their settings
  task automatic clear_traffic();
    for (int conn = 0; conn < NumConns; conn++) begin
      login_sent[conn] = 1'b0;
      area_held[conn] = 1'b0;
      conn_pdus[conn].delete();
      streams[conn].delete();
      request_ptr[conn] = 0;
      end_ptr[conn] = 0;
      error_ptr[conn] = 0;
      conn_dead[conn] = 1'b0;
    end
  endtask

  // Wait until the unit has gone idle after a command
  task automatic wait_idle(string what);
    int waited = 0;
    repeat (4) @(posedge clk);
    while (busy) begin
      @(posedge clk);
      if (++waited > 5000) fail($sformatf("%s never finished", what));
    end
  endtask

  // Change the digests and session of a connection between two PDUs
  task automatic update_connection(int conn, bit header_digest, bit data_digest, sess_t session);
    pdu_rx_ctx_t old_context;
    pdu_rx_ctx_t new_context;
    wait_idle("traffic before the update");
    old_context = context_memory[conn];
    conn_hd[conn] = header_digest;
    conn_dd[conn] = data_digest;
    conn_session[conn] = session;
    config_memory[conn].header_digest = header_digest;
    config_memory[conn].data_digest = data_digest;
    config_memory[conn].session = session;
    send_command(1'b0, CONN_UPDATE, conn);
    wait_idle("CONN_UPDATE");
    new_context = context_memory[conn];
    if (new_context.header_digest != header_digest || new_context.data_digest != data_digest ||
        new_context.session != session)
      fail($sformatf(
           "CONN_UPDATE of %0d stored digests %0d/%0d session %0d",
           conn,
           new_context.header_digest,
           new_context.data_digest,
           new_context.session
           ));
    new_context.header_digest = old_context.header_digest;
    new_context.data_digest = old_context.data_digest;
    new_context.session = old_context.session;
    if (new_context != old_context)
      fail($sformatf("CONN_UPDATE of %0d changed the stream state", conn));
    checked_updates++;
    $display("[%0d] connection %0d updated: header digest %0d, data digest %0d, session %0d",
             cycle, conn, header_digest, data_digest, session);
  endtask

  // Login on a fresh connection, then digests switched on and off between PDUs
  task automatic login_phase();
    int   conn = 3;
    pdu_c pdu;
    int   commits = checked_login_commits;
    int   releases = checked_login_releases;
    clear_traffic();
    conn_hd[conn] = 1'b0;
    conn_dd[conn] = 1'b0;
    conn_session[conn] = sess_t'(7);
    config_memory[conn] = '0;
    config_memory[conn].target_max_recv_dsl = '1;
    config_memory[conn].session = conn_session[conn];
    send_command(1'b0, CONN_OPEN, conn);
    wait_idle("CONN_OPEN");

    // Login Request placed in the login slot, as task names it. The logins of this phase get
    // the 8192-byte limit that task gives every login, because the checks below count commits.
    pdu = make_pdu(conn, 1'b0, int'(OP_LOGIN_REQ), 300, 0);
    pdu.full_limit = 1'b1;
    conn_pdus[conn].push_back(pdu);
    build_chunks();
    wait_phase(5);
    if (pdu.response.data_addr != ControlBase + addr_t'(longint'(conn) * ControlArea + LoginData))
      fail("login not answered with its login slot");
    if (checked_login_commits != commits + 1) fail("login PDU end not committed");
    $display("[%0d] login request placed in the login slot", cycle);

    // Digests on: a Text Request, a login with a data digest error, then a good login
    update_connection(conn, 1'b1, 1'b1, sess_t'(9));
    clear_traffic();
    conn_pdus[conn].push_back(make_pdu(conn, 1'b0, int'(OP_TEXT_REQ), 120, 0));
    pdu = make_pdu(conn, 1'b0, int'(OP_LOGIN_REQ), 200, 1);
    pdu.full_limit = 1'b1;
    conn_pdus[conn].push_back(pdu);
    build_chunks();
    wait_phase(6);

    // The next login uses the same slot, so it follows once the first has ended
    clear_traffic();
    pdu = make_pdu(conn, 1'b0, int'(OP_LOGIN_REQ), 64, 0);
    pdu.full_limit = 1'b1;
    conn_pdus[conn].push_back(pdu);
    build_chunks();
    wait_phase(6);
    if (checked_login_releases != releases + 1) fail("login with a data digest error committed");
    if (checked_login_commits != commits + 2) fail("login after a digest error not committed");

    // Digests off again, then a NOP-Out and a login
    update_connection(conn, 1'b0, 1'b0, sess_t'(9));
    clear_traffic();
    conn_pdus[conn].push_back(make_pdu(conn, 1'b0, int'(OP_NOP_OUT), 40, 0));
    pdu = make_pdu(conn, 1'b0, int'(OP_LOGIN_REQ), 90, 0);
    pdu.full_limit = 1'b1;
    conn_pdus[conn].push_back(pdu);
    build_chunks();
    wait_phase(7);
    if (checked_login_commits != commits + 3) fail("login after the second update not committed");
    $display("[%0d] login and CONN_UPDATE cases done", cycle);
  endtask

  // An immediate ping of the given verdict, its data digest failed when data_bad is set
  function automatic pdu_c area_ping(int conn, int length, hdr_verdict_e verdict, bit data_bad);
    pdu_c pdu;
    bit   ping;
    // Draw until the NOP-Out is an immediate ping, and take the bytes of other draws off the stream
    do begin
      int mark = streams[conn].size();
      pdu = make_pdu(conn, 1'b0, int'(OP_NOP_OUT), length, int'(data_bad));
      ping = pdu.bhs[0][6] && pdu.word(16) != 32'hFFFF_FFFF;
      if (!ping) while (streams[conn].size() > mark) void'(streams[conn].pop_back());
    end while (!ping);
    pdu.full_limit = 1'b1;
    pdu.verdict_given = 1'b1;
    pdu.wanted_verdict = verdict;
    return pdu;
  endfunction

  task automatic send_ping(int conn, int length, hdr_verdict_e verdict, bit data_bad,
                           output pdu_c pdu);
    clear_traffic();
    pdu = area_ping(conn, length, verdict, data_bad);
    conn_pdus[conn].push_back(pdu);
    build_chunks();
    wait_phase(8);
  endtask

  // Pings in the ping area: placed and ended as pings, with a data digest error, and one that
  // task refuses because the area is busy, whose data is skipped
  task automatic ping_phase();
    int   conn = 2;
    int   commits = checked_ping_commits;
    int   releases = checked_ping_releases;
    int   rejects = checked_rejects;
    pdu_c pdu;
    fresh_connections();
    update_connection(conn, 1'b1, 1'b1, sess_t'(5));
    area_held[conn] = 1'b0;
    send_ping(conn, 4000, HDR_PING, 1'b0, pdu);
    if (pdu.response.data_addr !=
        ControlBase + addr_t'(longint'(conn) * ControlArea + longint'(PingAreaOffset)))
      fail("ping not answered with its ping area");
    send_ping(conn, 0, HDR_PING, 1'b0, pdu);
    send_ping(conn, 300, HDR_PING, 1'b1, pdu);
    send_ping(conn, 500, HDR_TOO_MANY_IMMEDIATE, 1'b0, pdu);
    send_ping(conn, PingAreaBytes, HDR_PING, 1'b0, pdu);
    if (checked_ping_commits != commits + 3) fail("ping ends not committed");
    if (checked_ping_releases != releases + 1) fail("ping with a data digest error committed");
    if (checked_rejects < rejects + 2) fail("refused ping or data digest error not reported");
    $display("[%0d] pings placed in the ping area, one refused", cycle);
  endtask

  // Refused pings on connection 2 and a format error on connection 4 wait in the error queue
  // while rx_error is not taken. Only those two connections may show an error backlog, and it
  // must stay until their errors are taken.
  task automatic error_backlog_phase();
    fresh_connections();
    clear_traffic();
    conn_pdus[2].push_back(area_ping(2, 200, HDR_TOO_MANY_IMMEDIATE, 1'b0));
    conn_pdus[2].push_back(area_ping(2, 64, HDR_TOO_MANY_IMMEDIATE, 1'b0));
    conn_pdus[4].push_back(make_pdu(4, 1'b0, 32'h3C, 0, 0));
    errors_held = 1'b1;
    build_chunks();
    for (int waited = 0; queued_errors[2] != 2 || queued_errors[4] != 1; waited++) begin
      @(negedge clk);
      if (waited > 20000) fail("refused pings and format error never queued");
    end
    repeat (300) begin
      @(negedge clk);
      for (int conn = 0; conn < ConnCount; conn++) begin
        if (error_backlog[conn] != (conn == 2 || conn == 4))
          fail($sformatf("error_backlog %h while errors of connections 2 and 4 wait",
                         error_backlog));
      end
    end
    $display("[%0d] error backlog held for connections 2 and 4 with three errors queued", cycle);
    errors_held = 1'b0;
    wait_phase(9);
    repeat (4) @(negedge clk);
    if (error_backlog != '0) fail("error backlog left after every error was taken");
    $display("[%0d] error backlog cleared after the errors were taken", cycle);
  endtask

  // Stream data-only chunks that change connection at every chunk and count the input cycles
  // that carried no beat. The BHS of each connection is answered before the timed chunks start.
  // Clear every connection, pick new settings and open them all
  task automatic fresh_connections();
    for (int conn = 0; conn < NumConns; conn++) begin
      login_sent[conn] = 1'b0;
      area_held[conn] = 1'b0;
      conn_pdus[conn].delete();
      streams[conn].delete();
      request_ptr[conn] = 0;
      end_ptr[conn] = 0;
      error_ptr[conn] = 0;
      conn_dead[conn] = 1'b0;
      conn_closed[conn] = 1'b0;
      dma_outstanding[conn] = 0;
      conn_hd[conn] = chance(50);
      conn_dd[conn] = chance(50);
      conn_session[conn] = sess_t'($urandom);
      config_memory[conn] = '0;
      config_memory[conn].target_max_recv_dsl = '1;
      config_memory[conn].header_digest = conn_hd[conn];
      config_memory[conn].data_digest = conn_dd[conn];
      config_memory[conn].session = conn_session[conn];
    end
    open_all();
  endtask

  task automatic switch_phase();
    int position[NumConns];
    int header_bytes[NumConns];
    int turn = 0;
    int lost;
    fresh_connections();
    for (int conn = 0; conn < NumConns; conn++) begin
      conn_pdus[conn].push_back(make_pdu(conn, 1'b0, int'(OP_DATA_OUT), 6000, 0));
      header_bytes[conn] = 48 + (conn_hd[conn] ? 4 : 0);
    end

    // Headers first, each answered before the timed part
    for (int conn = 0; conn < NumConns; conn++) begin
      chunk_t chunk;
      chunk.conn  = conn;
      chunk.timed = 1'b0;
      for (int index = 0; index < header_bytes[conn]; index++)
      chunk.bytes.push_back(streams[conn][index]);
      position[conn] = header_bytes[conn];
      chunks.push_back(chunk);
    end
    last_progress = cycle;
    while (chunks.size() != 0 || response_queue.size() != 0 || busy) begin
      @(negedge clk);
      if (cycle - last_progress > 20000) fail("headers of the switch phase not answered");
    end

    // Timed chunks of 3 to 32 beats, never two in a row on one connection
    while (position[turn] < 4000) begin
      chunk_t chunk;
      int size = 8 * (3 + $urandom % 30) - $urandom % 8;
      chunk.conn  = turn;
      chunk.timed = 1'b1;
      for (int index = 0; index < size; index++)
      chunk.bytes.push_back(streams[turn][position[turn]+index]);
      position[turn] += size;
      chunks.push_back(chunk);
      turn = (turn + 1 + $urandom % (NumConns - 1)) % NumConns;
    end

    // The rest of each stream, untimed
    for (int conn = 0; conn < NumConns; conn++) begin
      chunk_t chunk;
      chunk.conn  = conn;
      chunk.timed = 1'b0;
      for (int index = position[conn]; index < streams[conn].size(); index++)
      chunk.bytes.push_back(streams[conn][index]);
      chunks.push_back(chunk);
    end
    timed_beats = 0;
    timed_switches = 0;
    wait_phase(5);
    lost = int'(timed_last - timed_first + 1) - timed_beats;
    $display("[%0d] context switches: %0d chunks, %0d beats in %0d cycles, %0d cycles lost",
             cycle, timed_switches, timed_beats, timed_last - timed_first + 1, lost);
    if (timed_switches < 100) fail("too few context switches timed");
    if (lost != 0) fail($sformatf("%0d input cycles lost over %0d context switches", lost,
                                  timed_switches));
  endtask

  // Hold the answer to a SCSI Command on connection 0 while the other connections stream
  // Data-Out bytes, which must all be taken before the answer is given. A second command on
  // connection 0 follows, so its header must wait for the first one's answer.
  task automatic overlap_phase();
    int position[NumConns];
    int header_bytes[NumConns];
    int command_bytes;
    int turn = 1;
    int expected_beats = 0;
    int lost;
    longint started;
    fresh_connections();
    conn_pdus[0].push_back(make_pdu(0, 1'b0, int'(OP_SCSI_CMD), 0, 0));
    command_bytes = streams[0].size();
    conn_pdus[0].push_back(make_pdu(0, 1'b0, int'(OP_SCSI_CMD), 0, 0));
    for (int conn = 1; conn < NumConns; conn++) begin
      conn_pdus[conn].push_back(make_pdu(conn, 1'b0, int'(OP_DATA_OUT), 6000, 0));
      header_bytes[conn] = 48 + (conn_hd[conn] ? 4 : 0);
    end

    // Answer the Data-Out headers first
    for (int conn = 1; conn < NumConns; conn++) begin
      chunk_t chunk;
      chunk.conn  = conn;
      chunk.timed = 1'b0;
      for (int index = 0; index < header_bytes[conn]; index++)
      chunk.bytes.push_back(streams[conn][index]);
      position[conn] = header_bytes[conn];
      chunks.push_back(chunk);
    end
    last_progress = cycle;
    while (chunks.size() != 0 || response_queue.size() != 0 || busy) begin
      @(negedge clk);
      if (cycle - last_progress > 20000) fail("Data-Out headers of the overlap phase not answered");
    end

    // Send the command alone in its chunk, then timed data chunks of the others
    answers_held = 1'b1;
    held_conn = 0;
    begin
      chunk_t chunk;
      chunk.conn  = 0;
      chunk.timed = 1'b0;
      for (int index = 0; index < command_bytes; index++) chunk.bytes.push_back(streams[0][index]);
      chunks.push_back(chunk);
    end
    while (position[turn] < 4000) begin
      chunk_t chunk;
      int size = 8 * (3 + $urandom % 30) - $urandom % 8;
      chunk.conn  = turn;
      chunk.timed = 1'b1;
      for (int index = 0; index < size; index++)
      chunk.bytes.push_back(streams[turn][position[turn]+index]);
      position[turn] += size;
      expected_beats += (size + 7) / 8;
      chunks.push_back(chunk);
      turn = 1 + (turn + $urandom % (NumConns - 2)) % (NumConns - 1);
    end

    // Send the rest of each stream, then the second command
    for (int conn = 1; conn < NumConns; conn++) begin
      chunk_t chunk;
      chunk.conn  = conn;
      chunk.timed = 1'b0;
      for (int index = position[conn]; index < streams[conn].size(); index++)
      chunk.bytes.push_back(streams[conn][index]);
      chunks.push_back(chunk);
    end
    begin
      chunk_t chunk;
      chunk.conn  = 0;
      chunk.timed = 1'b0;
      for (int index = command_bytes; index < streams[0].size(); index++)
      chunk.bytes.push_back(streams[0][index]);
      chunks.push_back(chunk);
    end
    timed_beats = 0;
    timed_switches = 0;

    // Wait for every timed beat while the answer is held
    started = cycle;
    while (timed_beats < expected_beats) begin
      @(negedge clk);
      if (cycle - started > 20000)
        fail($sformatf("%0d of %0d data beats taken while connection 0 waits for its answer",
                       timed_beats, expected_beats));
    end
    if (request_ptr[0] != 1) fail("connection 0 has not asked for exactly one header");
    if (end_ptr[0] != 0) fail("connection 0 ended a PDU before its answer");
    lost = int'(timed_last - timed_first + 1) - timed_beats;
    $display("[%0d] connection 0 waits: %0d data beats in %0d chunks of other connections in %0d cycles, %0d cycles lost",
             cycle, timed_beats, timed_switches, timed_last - timed_first + 1, lost);
    if (lost != 0) fail($sformatf("%0d input cycles lost while connection 0 waits", lost));
    repeat (100) @(negedge clk);
    if (request_ptr[0] != 1) fail("second command asked for before the first was answered");

    // Give the answer and let everything finish
    answers_held = 1'b0;
    wait_phase(6);
    if (request_ptr[0] != 2) fail("second command on connection 0 never asked for");
    $display("[%0d] overlap phase done: %0d requests, %0d ends", cycle, checked_requests,
             checked_ends);
  endtask

  // Stop the pipeline for good, by holding the answer to a parked header or every PDU end, and
  // give firmware's commands behind a stop that waits for it. Every command must be taken, and
  // an update and an open must be applied, before the pipeline moves again.
  task automatic stalled_commands_phase(bit hold_ends);
    int   update_conn = 2;
    int   stop_conn = 3;
    int   open_conn = 4;
    pdu_c pdu;
    fresh_connections();

    // Stall the pipeline
    if (hold_ends) begin
      ends_held = 1'b1;
      for (int index = 0; index < 40; index++) begin
        chunk_t chunk;
        int first = streams[0].size();
        pdu = make_pdu(0, 1'b0, int'(OP_SCSI_CMD), 0, 0);
        conn_pdus[0].push_back(pdu);
        chunk.conn  = 0;
        chunk.timed = 1'b0;
        for (int position = first; position < streams[0].size(); position++)
        chunk.bytes.push_back(streams[0][position]);
        chunks.push_back(chunk);
      end
      last_progress = cycle;
      while (cycle - last_progress < 500) @(negedge clk);
      if (chunks.size() == 0) fail("the held PDU ends did not stop the input");
      $display("[%0d] PDU ends held, %0d chunks wait at the input", cycle, chunks.size());
    end else begin
      chunk_t chunk;
      answers_held = 1'b1;
      held_conn = 0;
      pdu = make_pdu(0, 1'b0, int'(OP_SCSI_CMD), 0, 0);
      conn_pdus[0].push_back(pdu);
      chunk.conn  = 0;
      chunk.timed = 1'b0;
      chunk.bytes = streams[0];
      chunks.push_back(chunk);
      while (request_ptr[0] != 1) @(negedge clk);
      repeat (50) @(negedge clk);
      $display("[%0d] answer to the header of connection 0 held", cycle);
    end

    // A stop of erl that waits for the pipeline, then firmware's commands
    send_command_within(1'b1, CONN_STOP, hold_ends ? 1 : 0, 1000);
    repeat (20) @(negedge clk);
    conn_hd[update_conn] = !conn_hd[update_conn];
    conn_session[update_conn] = conn_session[update_conn] + 1'b1;
    config_memory[update_conn].header_digest = conn_hd[update_conn];
    config_memory[update_conn].session = conn_session[update_conn];
    send_command_within(1'b0, CONN_UPDATE, update_conn, 1000);
    send_command_within(1'b0, CONN_STOP, stop_conn, 1000);
    send_command_within(1'b0, CONN_FIN, 1, 1000);
    send_command_within(1'b0, CONN_OPEN, open_conn, 1000);
    send_command_within(1'b1, CONN_OPEN, open_conn, 1000);
    send_command_within(1'b0, CONN_UPDATE, update_conn, 1000);
    repeat (200) @(negedge clk);
    if (context_memory[update_conn].header_digest != conn_hd[update_conn] ||
        context_memory[update_conn].session != conn_session[update_conn])
      fail("CONN_UPDATE not applied while the pipeline waits");
    if (hold_ends && stop_expected.size() != 2) fail("a stop passed the held PDU ends");
    $display("[%0d] every command taken and applied while the pipeline waits", cycle);

    // Let the pipeline go and check the rest
    answers_held = 1'b0;
    ends_held = 1'b0;
    wait_phase(7);
    $display("[%0d] stalled commands done: %0d ends, %0d stops", cycle, checked_ends,
             checked_stops);
  endtask

  // Keep the exception queue full while an immediate request without data waits for it, with a
  // command header of another connection behind it. A stop of a third connection without traffic
  // must still be reported, because its down event waits for the report and firmware waits for
  // that event without popping the exception queue.
  task automatic firmware_held_phase();
    int     firmware_conn = 0;
    int     command_conn = 1;
    int     stop_conn = 3;
    int     limit = 2000;
    longint started;
    pdu_c   pdu;
    chunk_t chunk;
    fresh_connections();
    clear_traffic();
    firmware_held = 1'b1;

    // Draw until the Task Management request is immediate
    do begin
      int mark = streams[firmware_conn].size();
      pdu = make_pdu(firmware_conn, 1'b0, int'(OP_TMF_REQ), 0, 0);
      if (!pdu.bhs[0][6])
        while (streams[firmware_conn].size() > mark) void'(streams[firmware_conn].pop_back());
    end while (!pdu.bhs[0][6]);
    pdu.verdict_given = 1'b1;
    pdu.wanted_verdict = HDR_HEADER_TO_FIRMWARE;
    pdu.firmware_wanted = 1'b1;
    conn_pdus[firmware_conn].push_back(pdu);
    conn_pdus[command_conn].push_back(make_pdu(command_conn, 1'b0, int'(OP_SCSI_CMD), 0, 0));

    // Send the request first, then the command
    chunk.timed = 1'b0;
    chunk.conn = firmware_conn;
    chunk.bytes = streams[firmware_conn];
    chunks.push_back(chunk);
    chunk.conn = command_conn;
    chunk.bytes = streams[command_conn];
    chunks.push_back(chunk);
    started = cycle;
    while (!fw_header.valid || chunks.size() != 0) begin
      @(negedge clk);
      if (cycle - started > longint'(limit)) fail("request never offered to firmware");
    end
    repeat (100) @(negedge clk);
    if (!fw_header.valid) fail("request left while the exception queue is full");
    $display("[%0d] request of connection %0d waits for the exception queue", cycle,
             firmware_conn);

    // Stop a connection that has no traffic and wait for its report
    send_command_within(1'b1, CONN_STOP, stop_conn, 1000);
    started = cycle;
    while (stop_pending[stop_conn]) begin
      @(negedge clk);
      if (cycle - started > longint'(limit))
        fail($sformatf("stop of connection %0d not reported in %0d cycles while the exception queue is full",
                       stop_conn, limit));
    end
    $display("[%0d] stop of connection %0d reported in %0d cycles", cycle, stop_conn,
             cycle - started);

    // Pop the queue and check the rest
    firmware_held = 1'b0;
    wait_phase(9);
    $display("[%0d] firmware held phase done: %0d requests, %0d stops, %0d headers to firmware",
             cycle, checked_requests, checked_stops, checked_firmware);
  endtask

  // Build an immediate request without data that task hands to firmware
  function automatic pdu_c firmware_request(int conn, int opcode);
    pdu_c pdu;
    do begin
      int mark = streams[conn].size();
      pdu = make_pdu(conn, 1'b0, opcode, 0, 0);
      if (!pdu.bhs[0][6]) while (streams[conn].size() > mark) void'(streams[conn].pop_back());
    end while (!pdu.bhs[0][6]);
    pdu.verdict_given = 1'b1;
    pdu.wanted_verdict = HDR_HEADER_TO_FIRMWARE;
    pdu.firmware_wanted = 1'b1;
    return pdu;
  endfunction

  // Tell whether every PDU of a connection has been answered and ended
  function automatic bit connection_done(int conn);
    foreach (conn_pdus[conn][index]) begin
      pdu_c pdu = conn_pdus[conn][index];
      if (pdu.errors.size() != 0 || (pdu.needs_request && !pdu.answered)) return 1'b0;
    end
    while (end_ptr[conn] < conn_pdus[conn].size() && !conn_pdus[conn][end_ptr[conn]].end_wanted)
    end_ptr[conn]++;
    return end_ptr[conn] >= conn_pdus[conn].size();
  endfunction

  // Park requests of two connections while the exception queue stays full, with a Task
  // Management and a Text request on the first. Commands behind them on the first connection,
  // Data-Out of a third and commands of a fourth must flow past them. With a refused request, a
  // Logout follows on the first connection while both its places are taken and must be answered
  // by a Reject at once. A stop of a parked connection must drop its requests and be reported, and
  // an open behind that stop and a later update must complete, all before firmware pops anything.
  task automatic firmware_parked_phase(bit refuse);
    int     parked_conns[2] = '{0, 2};
    int     data_conn = 1;
    int     command_conn = 3;
    int     flowing[3] = '{0, 1, 3};
    int     first[3];
    int     limit = 4000;
    int     rejects_before;
    bit     queued;
    longint started;
    pdu_c   dropped[$];
    pdu_c   refused;
    chunk_t chunk;
    fresh_connections();
    clear_traffic();
    firmware_held = 1'b1;

    // Queue one request on each parked connection, each ending its chunk
    chunk.timed = 1'b0;
    foreach (parked_conns[index]) begin
      int conn = parked_conns[index];
      pdu_c pdu = firmware_request(conn, index == 0 ? int'(OP_TMF_REQ) : int'(OP_TEXT_REQ));
      conn_pdus[conn].push_back(pdu);
      chunk.conn  = conn;
      chunk.bytes = streams[conn];
      chunks.push_back(chunk);
    end
    dropped.push_back(conn_pdus[parked_conns[0]][0]);
    first[0] = streams[parked_conns[0]].size();

    // Take the second place of the first connection, then refuse a third request
    dropped.push_back(firmware_request(parked_conns[0], int'(OP_TEXT_REQ)));
    conn_pdus[parked_conns[0]].push_back(dropped[1]);
    if (refuse) begin
      refused = firmware_request(parked_conns[0], int'(OP_LOGOUT_REQ));
      conn_pdus[parked_conns[0]].push_back(refused);
    end

    // Follow with commands and Data-Out in chunks that alternate between the connections
    for (int index = 0; index < 12; index++) begin
      conn_pdus[parked_conns[0]].push_back(make_pdu(
          parked_conns[0], 1'b0, int'(OP_SCSI_CMD), chance(50) ? int'($urandom % 1000) : 0));
      conn_pdus[data_conn].push_back(
          make_pdu(data_conn, 1'b0, int'(OP_DATA_OUT), 1 + int'($urandom % 1500)));
      conn_pdus[command_conn].push_back(
          make_pdu(command_conn, 1'b0, int'(OP_SCSI_CMD), chance(50) ? int'($urandom % 1000) : 0));
    end
    first[1] = 0;
    first[2] = 0;
    do begin
      queued = 1'b0;
      foreach (flowing[pick]) begin
        int conn = flowing[pick];
        if (first[pick] >= streams[conn].size()) continue;
        chunk.conn = conn;
        chunk.bytes.delete();
        for (int position = first[pick];
             position < first[pick] + 300 && position < streams[conn].size(); position++)
        chunk.bytes.push_back(streams[conn][position]);
        chunks.push_back(chunk);
        first[pick] += 300;
        queued = 1'b1;
      end
    end while (queued);
    rejects_before = checked_rejects;
    $display("[%0d] %0d chunks queued, requests parked on connections %0d and %0d", cycle,
             chunks.size(), parked_conns[0], parked_conns[1]);

    // Every PDU of the flowing connections, the parked ones included, must end while firmware
    // pops nothing
    started = cycle;
    while (!connection_done(parked_conns[0]) || !connection_done(parked_conns[1]) ||
           !connection_done(data_conn) || !connection_done(command_conn) || chunks.size() != 0)
    begin
      @(negedge clk);
      if (cycle - started > longint'(limit))
        fail($sformatf("traffic behind the parked requests not done in %0d cycles, waiting for %s",
                       limit, waiting_for()));
    end
    if (!fw_header.valid) fail("no parked request offered to firmware");
    foreach (dropped[index])
    if (dropped[index].firmware_seen || !dropped[index].answered || !dropped[index].firmware_wanted)
      fail($sformatf("request PDU %0d not parked", dropped[index].id));
    // The refused request's RXERR_IMMEDIATE was matched when it was taken
    if (refuse && (refused.firmware_wanted || !refused.format_error || refused.errors.size() != 0))
      fail("third request of a connection not refused by a Reject");
    $display("[%0d] %0d PDUs ended past the parked requests, %0d rejects", cycle,
             conn_pdus[parked_conns[0]].size() + conn_pdus[data_conn].size() +
                 conn_pdus[command_conn].size(), checked_rejects - rejects_before);

    // Stop a parked connection, which drops its requests, and reopen it behind the stop
    foreach (dropped[index]) dropped[index].firmware_wanted = 1'b0;
    send_command_within(1'b1, CONN_STOP, parked_conns[0], 1000);
    send_command_within(1'b0, CONN_OPEN, parked_conns[0], 1000);
    started = cycle;
    while (stop_pending[parked_conns[0]]) begin
      @(negedge clk);
      if (cycle - started > longint'(limit))
        fail($sformatf("stop of parked connection %0d not reported in %0d cycles",
                       parked_conns[0], limit));
    end
    $display("[%0d] stop of parked connection %0d reported in %0d cycles", cycle, parked_conns[0],
             cycle - started);
    conn_closed[parked_conns[0]] = 1'b0;

    // An update is taken only once the open is done
    conn_hd[command_conn] = !conn_hd[command_conn];
    conn_session[command_conn] = conn_session[command_conn] + 1'b1;
    config_memory[command_conn].header_digest = conn_hd[command_conn];
    config_memory[command_conn].session = conn_session[command_conn];
    send_command_within(1'b0, CONN_UPDATE, command_conn, 1000);
    repeat (200) @(negedge clk);
    if (context_memory[command_conn].header_digest != conn_hd[command_conn] ||
        context_memory[command_conn].session != conn_session[command_conn])
      fail("CONN_UPDATE not applied while requests are parked");
    if (context_memory[parked_conns[0]].phase != PARSE_BHS ||
        context_memory[parked_conns[0]].remaining != pdu_len_t'(BhsBytes))
      fail($sformatf("connection %0d not opened afresh behind its stop", parked_conns[0]));
    if (checked_firmware != 0) fail("a request reached firmware while the queue was full");
    $display("[%0d] open and update done while the exception queue is full", cycle);

    // Pop the queue: only the request of the connection that was not stopped may come
    firmware_held = 1'b0;
    wait_phase(10);
    if (checked_firmware != 1) fail($sformatf("%0d requests reached firmware, 1 expected",
                                              checked_firmware));
    $display("[%0d] firmware parked phase done: %0d requests, %0d ends, %0d stops", cycle,
             checked_requests, checked_ends, checked_stops);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("pdus=%d", pdus_per_conn)) pdus_per_conn = 20;
    if (!$value$plusargs("quiet_stops=%d", quiet_stops)) quiet_stops = 0;
    if (!$value$plusargs("gaps=%d", gap_percent)) gap_percent = 10;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 20;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 2_000_000;
    do_reset = $test$plusargs("reset");
    void'($urandom(seed));
    $display("tb_pdurx: seed %0d, %0d PDUs a connection, gaps %0d%%, stalls %0d%%", seed,
             pdus_per_conn, gap_percent, stall_percent);
    conn_cmd.valid = 1'b0;
    erl_cmd.valid = 1'b0;
    conn_cmd.data = '0;
    erl_cmd.data = '0;
    next_task = 0;
    checked_login_commits = 0;
    checked_login_releases = 0;
    checked_ping_commits = 0;
    checked_ping_releases = 0;
    checked_updates = 0;
    foreach (stop_pending[conn]) stop_pending[conn] = 1'b0;

    // Reset, then a chunk for a connection that was never opened
    apply_reset();
    if ($test$plusargs("switch")) begin
      switch_phase();
      $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("overlap")) begin
      overlap_phase();
      $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("firmware_parked") || $test$plusargs("firmware_refused")) begin
      firmware_parked_phase($test$plusargs("firmware_refused"));
      $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("firmware_held")) begin
      firmware_held_phase();
      $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("header_held") || $test$plusargs("ends_held")) begin
      stalled_commands_phase($test$plusargs("ends_held"));
      $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("error_backlog")) begin
      error_backlog_phase();
      $display("[%0d] error backlog set in %0d cycles, on two connections in %0d", cycle,
               backlog_cycles, backlog_pairs);
      if (backlog_pairs < 300) fail("error backlog not seen on both connections");
      if (gated_cycles == 0) fail("the clock was never stopped");
      $display("[%0d] clock stopped in %0d cycles", cycle, gated_cycles);
      $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("ping_area")) begin
      ping_phase();
      $display("[%0d] %0d pings committed, %0d released, %0d errors answered by a Reject", cycle,
               checked_ping_commits, checked_ping_releases, checked_rejects);
      $display("TEST PASSED");
      $finish;
    end
    begin
      chunk_t chunk;
      chunk.conn = 5;
      repeat (40) chunk.bytes.push_back(8'($urandom));
      chunks.push_back(chunk);
    end
    repeat (60) @(posedge clk);
    if (chunks.size() != 0) fail("chunk for a closed connection not taken");
    $display("[%0d] chunk for an unopened connection dropped", cycle);

    // Traffic, optionally cut by a reset
    if (do_reset) begin
      prepare_phase(0);
      repeat (2000 + $urandom % 4000) @(posedge clk);
      $display("[%0d] reset in mid-traffic", cycle);
      apply_reset();
    end
    prepare_phase(1);
    fork
      stop_quiet_connection();
      wait_phase(1);
    join
    $display("[%0d] phase 1 done: %0d requests, %0d ends, %0d errors, %0d bytes", cycle,
             checked_requests, checked_ends, checked_errors, checked_bytes);

    // Stop every connection, one under traffic of the others
    for (int conn = 0; conn < NumConns; conn++) send_command(conn % 3 != 0, CONN_STOP, conn);
    wait_phase(2);
    begin
      chunk_t chunk;
      chunk.conn = 1;
      repeat (64) chunk.bytes.push_back(8'($urandom));
      chunks.push_back(chunk);
    end
    repeat (100) @(posedge clk);
    wait_phase(3);
    $display("[%0d] stops done: %0d", cycle, checked_stops);

    // Reopen and run again
    prepare_phase(4);
    wait_phase(4);
    if (three_chunk_headers == 0) fail("no BHS was split over three chunks");
    login_phase();
    ping_phase();
    if (checked_updates != 3) fail("CONN_UPDATE cases not run");
    if (checked_ping_commits == 0) fail("no ping was placed in the ping area");
    if (checked_rejects == 0) fail("no error answered by a Reject was checked");
    if (checked_firmware == 0) fail("no header went straight to firmware");
    if (backlog_cycles == 0) fail("no error backlog was seen");
    if (gated_cycles == 0) fail("the clock was never stopped");
    $display("[%0d] clock stopped in %0d cycles", cycle, gated_cycles);
    $display("[%0d] error backlog set in %0d cycles, on two or more connections in %0d", cycle,
             backlog_cycles, backlog_pairs);
    $display("[%0d] %0d BHSs were split over three or more chunks", cycle, three_chunk_headers);
    $display("[%0d] checked %0d requests, %0d ends, %0d errors, %0d bytes, %0d stops", cycle,
             checked_requests, checked_ends, checked_errors, checked_bytes, checked_stops);
    $display("[%0d] %0d logins committed, %0d released, %0d updates", cycle, checked_login_commits,
             checked_login_releases, checked_updates);
    $display("[%0d] %0d errors answered by a Reject, %0d headers to firmware", cycle,
             checked_rejects, checked_firmware);
    $display("TEST PASSED");
    $finish;
  end

endmodule
