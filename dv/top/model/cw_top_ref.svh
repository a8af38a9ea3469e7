// Reference model of the target and scoreboard

// Negotiated values the model predicts from
class cw_top_ref_params;
  int unsigned datain_segment_len = 8192;
  int unsigned max_burst_length = 262144;
  int unsigned first_burst_length = 65536;
  int unsigned target_mrdsl = 8192;
  bit initial_r2t = 1;
  bit immediate_data = 0;
  int unsigned max_outstanding_r2t = 1;
  int unsigned error_recovery_level = 0;
  bit data_pdu_in_order = 1;
  bit data_sequence_in_order = 1;
  int unsigned quota = 8;
  int unsigned session;
endclass

// One command and the PDUs the target owes for it
class cw_top_ref_task;
  string conn;
  bit [31:0] itt;
  bit [31:0] cmd_sn;
  bit immediate;
  bit is_write;
  bit [63:0] lba;
  int unsigned blocks;
  int unsigned length;

  // off the fast path, so firmware answers it and the run checks the answer
  bit to_firmware;

  // residual of a READ whose EDTL differs from its CDB: U (2'b01) or O (2'b10) and the count
  bit [1:0] residual_flags;
  int unsigned residual;
  bytes_t write_data;
  bytes_t read_data;
  cw_top_ref_params params;

  // predicted r2t_sn
  int unsigned next_data_sn;
  int unsigned next_offset;
  int unsigned burst_bytes;
  int unsigned unsolicited;
  int unsigned next_r2t_offset;
  int unsigned r2t_offsets[$];
  int unsigned r2t_lengths[$];
  bit [31:0] r2t_tags[$];
  bit submitted;
  bit completed_backend;
  int unsigned recovery_r2ts;
  int unsigned resent_r2ts;

  // Data-Out ranges the initiator left out, each owed a recovery R2T at ERL 1 and 2
  int unsigned sent_next;
  int unsigned gap_offsets[$];
  int unsigned gap_lengths[$];
  int unsigned gap_r2ts;
  bit status_seen;
  int unsigned backend_index;
  longint unsigned submitted_cycle;

  // Unsolicited data that the keys forbid (RFC 7143, sections 13.11 and 13.14), owed a Reject
  // of the offending PDU or CHECK CONDITION
  bit forbidden;
  int unsigned forbidden_rejects;

  // A Data-Out of the task was rejected for its data digest, so at ERL 0 no R2T may follow
  bit digest_rejected;

  // moved to another connection by TASK REASSIGN
  int unsigned reassignments;
  int unsigned reassigned_r2ts;

  // Data-In acknowledged by a DataACK or by the ExpDataSN of a reassignment, and the end offset
  // of each DataSN sent
  int unsigned acked_data_sn;
  int unsigned data_end[int unsigned];

  // R-Data SNACK: the resend starts at the acknowledged DataSN once the Data-In sent before it
  // have ended with their status, and a SCSI Response with the SNACK Tag and that status's StatSN
  // follows it
  bit rdata_pending;
  bit rdata_resending;
  bit [31:0] rdata_tag;
  int unsigned rdata_data_sn;
  bit [31:0] status_stat_sn;
endclass

// Expected state of one connection
class cw_top_ref_conn;
  string name;
  cw_top_ref_params params;
  bit stat_sn_known;
  bit [31:0] next_stat_sn;
  int unsigned pdus;

  // status PDUs seen on the wire, opcode and ITT by StatSN, for checking resent ones
  bit [37:0] status_sent[bit [31:0]];
  int unsigned status_resent;

  // StatSN first carried by each Data-In and R2T at levels 1 and 2, by opcode, ITT and DataSN or
  // R2TSN
  bit [31:0] first_carried[bit [69:0]];
  int unsigned pdus_resent;

  // window last carried on this connection
  bit window_known;
  bit [31:0] exp_cmd_sn;
  bit [31:0] max_cmd_sn;

  // Data-Out sent here for a task of another connection, by ITT, each owed a Reject
  int unsigned misdirected[bit [31:0]];
endclass

class cw_top_scoreboard extends cw_tb_iscsi_observer;
  cw_top_backend backend;
  cw_top_layout layout;
  cw_top_place_check placement;
  cw_top_digest_check digests;

  cw_top_ref_conn conns[string];
  cw_top_ref_task tasks[bit [39:0]];
  cw_top_ref_task by_backend[$];
  cw_tb_iscsi_session sessions[$];

  // session-wide numbers
  bit window_known[int unsigned];
  bit [31:0] exp_cmd_sn[int unsigned];
  bit [31:0] max_cmd_sn[int unsigned];
  bit [31:0] last_backend_cmd_sn[int unsigned];
  bit backend_cmd_sn_valid[int unsigned];
  bit [31:0] last_request_cmd_sn[int unsigned];
  bit request_cmd_sn_valid[int unsigned];

  // allowed extras
  bit allow_reject;
  bit allow_nop_in = 1;

  // Task Management responses owed, by session and ITT
  bit [7:0] tmf_answers[bit [39:0]];

  int unsigned pdus_checked;
  int unsigned data_bytes_checked;
  int unsigned commands_matched;
  int unsigned nop_ins;
  int unsigned rejects;
  int unsigned requests_ordered;
  int unsigned misdirected_rejects;
  int unsigned gap_r2ts;

  local function void fail(string text);
    cw_tb_report::fail("scoreboard", text);
  endfunction

  function void add_conn(string name, cw_top_ref_params params);
    cw_top_ref_conn conn = new();
    conn.name   = name;
    conn.params = params;
    conns[name] = conn;
  endfunction

  function void forget_conn(string name);
    if (conns.exists(name)) conns.delete(name);
    foreach (tasks[key]) if (tasks[key].conn == name) tasks.delete(key);
  endfunction

  // ITTs are unique only within a session
  static function bit [39:0] task_key(int unsigned session, bit [31:0] itt);
    return {8'(session), itt};
  endfunction

  // A block reset forgets every session, so numbering starts again
  function void forget_sessions();
    window_known.delete();
    exp_cmd_sn.delete();
    max_cmd_sn.delete();
    last_backend_cmd_sn.delete();
    backend_cmd_sn_valid.delete();
    last_request_cmd_sn.delete();
    request_cmd_sn_valid.delete();
    by_backend.delete();
    sessions.delete();
  endfunction

  // Firmware cleared one session entry, so its index starts a new session with new numbers
  function void forget_session(int unsigned session);
    window_known.delete(session);
    exp_cmd_sn.delete(session);
    max_cmd_sn.delete(session);
    last_backend_cmd_sn.delete(session);
    backend_cmd_sn_valid.delete(session);
    last_request_cmd_sn.delete(session);
    request_cmd_sn_valid.delete(session);
  endfunction

  local function cw_tb_iscsi_session session_of(string name);
    foreach (sessions[i])
    foreach (sessions[i].conns[k]) if (sessions[i].conns[k].name == name) return sessions[i];
    return null;
  endfunction

  //--------------------------------------------------------------------------------------------
  // Initiator side

  virtual function void sent(string connection, cw_tb_iscsi_pdu pdu);
    cw_top_ref_conn conn;
    cw_top_ref_task entry;
    bit [7:0] cdb_op;
    if (!conns.exists(connection)) return;
    conn = conns[connection];
    if (pdu.opcode() == ISCSI_DATA_OUT) begin
      data_out_sent(conn, pdu);
      return;
    end
    if (pdu.opcode() == ISCSI_TMF_REQ) begin
      tmf_sent(conn, pdu);
      return;
    end
    if (pdu.opcode() == ISCSI_SNACK) begin
      snack_sent(conn, pdu);
      return;
    end
    if (pdu.opcode() != ISCSI_SCSI_CMD) return;
    entry = new();
    entry.conn = connection;
    entry.params = conn.params;
    entry.itt = pdu.itt();
    entry.cmd_sn = pdu.word(24);
    entry.immediate = pdu.immediate();
    entry.is_write = pdu.bhs[1][5];
    entry.length = pdu.word(20);
    cdb_op = pdu.bhs[32];
    case (cdb_op)
      ScsiRead6, ScsiWrite6: begin
        entry.lba = 64'({pdu.bhs[33][4:0], pdu.bhs[34], pdu.bhs[35]});
        entry.blocks = pdu.bhs[36] == 0 ? 256 : pdu.bhs[36];
      end
      ScsiRead10, ScsiWrite10: begin
        entry.lba = 64'(cw_tb_util::get32(pdu.bhs, 34));
        entry.blocks = cw_tb_util::get16(pdu.bhs, 39);
      end
      ScsiRead12, ScsiWrite12: begin
        entry.lba = 64'(cw_tb_util::get32(pdu.bhs, 34));
        entry.blocks = cw_tb_util::get32(pdu.bhs, 38);
      end
      ScsiRead16, ScsiWrite16: begin
        entry.lba = {cw_tb_util::get32(pdu.bhs, 34), cw_tb_util::get32(pdu.bhs, 38)};
        entry.blocks = cw_tb_util::get32(pdu.bhs, 42);
      end
      default: entry.to_firmware = 1;
    endcase

    // Fast path conditions of the interface document, section Login and other requests
    begin
      bit cdb_write = cdb_op inside {ScsiWrite6, ScsiWrite10, ScsiWrite12, ScsiWrite16};
      longint unsigned cdb_bytes = longint'(entry.blocks) << layout.lun_block_shift;
      if (pdu.bhs[1][6:5] != (cdb_write ? 2'b01 : 2'b10) || entry.blocks == 0 ||
          entry.blocks > 65535 || entry.lba >= 64'h1_0000_0000_0000 ||
          cdb_bytes > (longint'(1) << layout.task_buffer_shift) ||
          !entry.is_write && entry.length >= 32'h100_0000 ||
          entry.is_write && longint'(entry.length) != cdb_bytes)
        entry.to_firmware = 1;
    end

    // A READ moves the smaller of EDTL and the CDB's length and reports the difference
    // (RFC 7143, section 11.4.5.1)
    if (!entry.to_firmware && !entry.is_write &&
        entry.length != entry.blocks << layout.lun_block_shift) begin
      int unsigned cdb_length = entry.blocks << layout.lun_block_shift;
      entry.residual_flags = entry.length > cdb_length ? 2'b01 : 2'b10;
      entry.residual = entry.length > cdb_length ? entry.length - cdb_length :
          cdb_length - entry.length;
      if (entry.length > cdb_length) entry.length = cdb_length;
    end
    // Unsolicited part and the R2Ts that must cover the rest. Firmware gets a command with the
    // W bit once its data has been solicited, and any other command at once.
    if (entry.to_firmware && !entry.is_write)
      entry.next_r2t_offset = entry.length;
    else if (entry.is_write) begin
      cw_tb_iscsi_session session = session_of(connection);
      if (session != null && session.tasks.exists(entry.itt))
        entry.write_data = session.tasks[entry.itt].write_data;
      entry.unsolicited = pdu.data.size();
      entry.sent_next = pdu.data.size();

      // Immediate data that ImmediateData=No or FirstBurstLength forbids may not be placed
      if (pdu.data.size() > 0 && (!entry.params.immediate_data ||
                                  pdu.data.size() > entry.params.first_burst_length)) begin
        entry.forbidden = 1;
        entry.unsolicited = 0;
        entry.sent_next = 0;
      end
      if (!entry.params.initial_r2t) begin
        int unsigned limit = entry.length < entry.params.first_burst_length ? entry.length :
            entry.params.first_burst_length;
        if (limit > entry.unsolicited) entry.unsolicited = limit;
      end
      entry.next_r2t_offset = entry.unsolicited;
    end
    if (tasks.exists(task_key(conn.params.session, entry.itt)))
      fail($sformatf("ITT 0x%08x reused while open", entry.itt));
    tasks[task_key(conn.params.session, entry.itt)] = entry;
  endfunction

  // Data-Out belongs on the connection of its command (RFC 7143, section 5.1), so one sent on
  // another connection is owed a Reject and no byte of it may be placed
  local function void data_out_sent(cw_top_ref_conn conn, cw_tb_iscsi_pdu pdu);
    bit [39:0] key = task_key(conn.params.session, pdu.itt());
    bit [31:0] itt = pdu.itt();
    if (!tasks.exists(key)) return;
    if (tasks[key].conn == conn.name) begin
      cw_top_ref_task entry = tasks[key];

      // Unsolicited Data-Out under InitialR2T=Yes or past FirstBurstLength
      if (pdu.ttt() == ISCSI_RESERVED_TAG &&
          (entry.params.initial_r2t ||
           pdu.buffer_offset() + pdu.data.size() > entry.params.first_burst_length)) begin
        entry.forbidden = 1;
        return;
      end
      // Data-Out ahead of lower offsets leaves a gap only when PDUs and sequences keep their order
      if (entry.params.data_pdu_in_order && entry.params.data_sequence_in_order)
        gap_sent(entry, pdu);
      return;
    end
    if (!conn.misdirected.exists(itt)) conn.misdirected[itt] = 1;
    else conn.misdirected[itt] = conn.misdirected[itt] + 1;
  endfunction

  // A Data-Out above the end of the ones sent before leaves a gap, which the target asks for
  // again with a recovery R2T of exactly that range (RFC 7143, section 7.4)
  local function void gap_sent(cw_top_ref_task entry, cw_tb_iscsi_pdu pdu);
    int unsigned offset = pdu.buffer_offset();
    int unsigned finish = offset + pdu.data.size();
    if (offset > entry.sent_next) begin
      entry.gap_offsets.push_back(entry.sent_next);
      entry.gap_lengths.push_back(offset - entry.sent_next);
    end
    if (finish > entry.sent_next) entry.sent_next = finish;
  endfunction

  // TASK REASSIGN of a task at ERL 2 moves it to this connection, with this connection's
  // segment length (RFC 7143, section 7.2.2). A READ goes on from ExpDataSN, or from where it
  // stands when ExpDataSN is 0. Other functions are answered with function complete.
  local function void tmf_sent(cw_top_ref_conn conn, cw_tb_iscsi_pdu pdu);
    bit [39:0] key = task_key(conn.params.session, pdu.word(20));
    bit [7:0] answer = 8'd0;
    if (pdu.bhs[1][6:0] == 7'd8) begin
      if (conn.params.error_recovery_level < 2) answer = 8'd4;
      else if (!tasks.exists(key)) answer = 8'd1;
      else begin
        cw_top_ref_task entry = tasks[key];
        bit [31:0] resume = pdu.word(36);
        if (!entry.is_write && resume != 0 && resume != entry.next_data_sn)
          fail($sformatf("ITT 0x%08x reassigned with ExpDataSN %0d, the model stands at DataSN %0d",
                         entry.itt, resume, entry.next_data_sn));
        if (!entry.is_write && resume > entry.acked_data_sn) entry.acked_data_sn = resume;
        entry.conn = conn.name;
        entry.params = conn.params;
        entry.reassignments++;
        cw_tb_report::info("scoreboard", $sformatf(
                           "ITT 0x%08x reassigned to %s at DataSN %0d, offset %0d, R2TSN %0d",
                           entry.itt,
                           conn.name,
                           entry.next_data_sn,
                           entry.next_offset,
                           entry.r2t_offsets.size()
                           ), 1);
      end
    end
    tmf_answers[task_key(conn.params.session, pdu.itt())] = answer;
  endfunction

  // A DataACK moves the acknowledged DataSN on. An R-Data SNACK (RFC 7143, section 11.16.3) asks
  // for every Data-In from there again, numbered from that DataSN, with the segment length of the
  // connection, and for a SCSI Response with its SNACK Tag after them.
  local function void snack_sent(cw_top_ref_conn conn, cw_tb_iscsi_pdu pdu);
    bit [39:0] key = task_key(conn.params.session, pdu.itt());
    cw_top_ref_task entry;
    if (!tasks.exists(key)) return;
    entry = tasks[key];
    case (pdu.bhs[1][3:0])
      4'd2: if (pdu.word(40) > entry.acked_data_sn) entry.acked_data_sn = pdu.word(40);
      4'd3: begin
        if (entry.is_write) fail({"R-Data SNACK for a WRITE: ", pdu.summary()});
        entry.rdata_pending = 1;
        entry.rdata_resending = 0;
        entry.rdata_tag = pdu.word(20);
        entry.rdata_data_sn = entry.acked_data_sn;
        cw_tb_report::info("scoreboard", $sformatf(
                           "ITT 0x%08x: R-Data SNACK, resend from DataSN %0d after the status",
                           entry.itt, entry.rdata_data_sn), 1);
      end
      default: ;
    endcase
  endfunction

  local function void rdata_rewind(cw_top_ref_task entry);
    int unsigned start = entry.rdata_data_sn;
    if (start != 0 && !entry.data_end.exists(start - 1))
      fail($sformatf("ITT 0x%08x: no Data-In before DataSN %0d for the R-Data resend", entry.itt,
                     start));
    entry.rdata_resending = 1;
    entry.next_data_sn = start;
    entry.next_offset = start == 0 ? 0 : entry.data_end[start-1];
    entry.burst_bytes = entry.next_offset % entry.params.max_burst_length;
  endfunction

  // A task that ended with its connection, so nothing more is owed for it
  function void forget_task(int unsigned session, bit [31:0] itt);
    tasks.delete(task_key(session, itt));
  endfunction

  //--------------------------------------------------------------------------------------------
  // Target side

  // PDUs that take a StatSN of their own
  static function bit bears_status(cw_tb_iscsi_pdu pdu);
    case (pdu.opcode())
      ISCSI_SCSI_RSP, ISCSI_TEXT_RSP, ISCSI_LOGOUT_RSP, ISCSI_TMF_RSP, ISCSI_REJECT: return 1;
      ISCSI_NOP_IN: return pdu.itt() != ISCSI_RESERVED_TAG;
      ISCSI_DATA_IN: return pdu.bhs[1][0];
      default: return 0;
    endcase
  endfunction

  // A status first carried by a Data-In comes again in a SCSI Response of the same task after an
  // R-Data SNACK (RFC 7143, section 11.16.3)
  static function bit status_moved(bit [37:0] first, cw_tb_iscsi_pdu pdu);
    return first[37:32] == ISCSI_DATA_IN && pdu.opcode() == ISCSI_SCSI_RSP && first[31:0] == pdu.itt();
  endfunction

  // StatSN in wire order, before the initiator loses or holds a PDU. A new status takes the next
  // number and every other PDU carries it. A status sent again keeps its number, which must be one
  // sent before for the same opcode and ITT. A Data-In without status or an R2T sent again after a
  // SNACK may carry the StatSN of its first transmission instead, which RFC 7143 leaves open.
  local function void check_stat_sn(cw_top_ref_conn conn, cw_tb_iscsi_pdu pdu);
    bit [31:0] number = pdu.stat_sn();
    bit [37:0] identity = {pdu.opcode(), pdu.itt()};
    bit [69:0] sequence_key = {pdu.opcode(), pdu.itt(), pdu.data_sn()};
    bit numbered = conn.params.error_recovery_level > 0 && !bears_status(pdu) &&
        (pdu.opcode() == ISCSI_DATA_IN || pdu.opcode() == ISCSI_R2T);
    if (!conn.stat_sn_known) begin
      fail({"PDU before the login StatSN was seen: ", pdu.summary()});
      return;
    end

    // Check a resent status against the first one
    if (bears_status(pdu) && cw_tb_util::seq_lt(number, conn.next_stat_sn)) begin
      if (!conn.status_sent.exists(number))
        fail($sformatf("%s: StatSN %0d sent again but never sent before: %s", conn.name, number,
                       pdu.summary()));
      else if (conn.status_sent[number] != identity && !status_moved(conn.status_sent[number], pdu))
        fail($sformatf("%s: StatSN %0d sent again for opcode 0x%02x ITT 0x%08x: %s", conn.name,
                       number, conn.status_sent[number][37:32], conn.status_sent[number][31:0],
                       pdu.summary()));
      conn.status_resent++;
      return;
    end
    if (numbered && conn.first_carried.exists(sequence_key) &&
        number == conn.first_carried[sequence_key] && number != conn.next_stat_sn) begin
      conn.pdus_resent++;
      return;
    end
    if (numbered && !conn.first_carried.exists(sequence_key))
      conn.first_carried[sequence_key] = number;
    if (number != conn.next_stat_sn)
      fail($sformatf(
           "%s: StatSN %0d, model expects %0d in %s",
           conn.name,
           number,
           conn.next_stat_sn,
           pdu.summary()
           ));
    if (!bears_status(pdu)) return;

    // Keep the numbers that the status ring can still send again
    conn.status_sent[number] = identity;
    if (conn.status_sent.exists(number - 32'd512)) conn.status_sent.delete(number - 32'd512);
    conn.next_stat_sn = number + 32'd1;
  endfunction

  // ExpCmdSN and MaxCmdSN of every PDU, as the initiator takes it. Its StatSN was checked on
  // the wire.
  local function void check_numbers(cw_top_ref_conn conn, cw_tb_iscsi_pdu pdu, bit advances);
    int unsigned session = conn.params.session;
    bit [31:0] exp = pdu.exp_cmd_sn();
    bit [31:0] max = pdu.max_cmd_sn();
    cw_tb_iscsi_session initiator = session_of(conn.name);
    if (advances != bears_status(pdu))
      fail({"model disagrees on whether the PDU carries status: ", pdu.summary()});

    // Window: never wider than the quota, never past unsent commands. Its order on the wire is
    // checked as PDUs arrive, because a resent PDU carries a newer window than the PDUs that the
    // initiator held behind its gap.
    if (cw_tb_util::seq_lt(max, exp - 1))
      fail($sformatf("MaxCmdSN %0d below ExpCmdSN %0d - 1", max, exp));
    if (cw_tb_util::seq_lt(exp + conn.params.quota - 1, max))
      fail($sformatf("window %0d..%0d wider than the quota %0d", exp, max, conn.params.quota));
    if (initiator != null && cw_tb_util::seq_lt(initiator.cmd_sn, exp))
      fail($sformatf("ExpCmdSN %0d beyond the initiator's next CmdSN %0d", exp, initiator.cmd_sn));
    if (!window_known.exists(session) || !window_known[session] ||
        cw_tb_util::seq_lt(exp_cmd_sn[session], exp))
      exp_cmd_sn[session] = exp;
    if (!window_known.exists(session) || !window_known[session] ||
        cw_tb_util::seq_lt(max_cmd_sn[session], max))
      max_cmd_sn[session] = max;
    window_known[session] = 1;
  endfunction

  // Window in wire order: never backwards on one connection. Another connection of the session
  // may still carry an older window, and a PDU sent again carries the current one (RFC 7143,
  // section 4.2.2.1).
  virtual function void arrived(string connection, cw_tb_iscsi_pdu pdu);
    cw_top_ref_conn conn;
    bit [31:0] exp = pdu.exp_cmd_sn();
    bit [31:0] max = pdu.max_cmd_sn();
    if (!conns.exists(connection) || !pdu.header_digest_ok) return;
    conn = conns[connection];
    if (pdu.opcode() == ISCSI_LOGIN_RSP) begin
      conn.stat_sn_known = 1;
      conn.next_stat_sn  = pdu.stat_sn() + 1;
      return;
    end
    check_stat_sn(conn, pdu);
    if (conn.window_known) begin
      if (cw_tb_util::seq_lt(exp, conn.exp_cmd_sn))
        fail($sformatf(
             "%s: ExpCmdSN went back from %0d to %0d on the wire: %s",
             conn.name,
             conn.exp_cmd_sn,
             exp,
             pdu.summary()
             ));
      if (cw_tb_util::seq_lt(max, conn.max_cmd_sn))
        fail($sformatf(
             "%s: MaxCmdSN went back from %0d to %0d on the wire: %s",
             conn.name,
             conn.max_cmd_sn,
             max,
             pdu.summary()
             ));
    end
    conn.window_known = 1;
    conn.exp_cmd_sn = exp;
    conn.max_cmd_sn = max;
  endfunction

  local function bit poisoned(cw_top_ref_task entry);
    return digests != null && digests.is_poisoned(entry.itt);
  endfunction

  local function cw_top_ref_task find(cw_top_ref_conn conn, cw_tb_iscsi_pdu pdu);
    bit [39:0] key = task_key(conn.params.session, pdu.itt());
    if (!tasks.exists(key)) fail({"PDU for no open command: ", pdu.summary()});
    if (tasks[key].conn != conn.name)
      fail($sformatf("%s: PDU for a command of %s: %s", conn.name, tasks[key].conn, pdu.summary()));
    return tasks[key];
  endfunction

  local function void close_task(cw_top_ref_task entry);
    tasks.delete(task_key(entry.params.session, entry.itt));
  endfunction

  local function void data_in(cw_top_ref_conn conn, cw_tb_iscsi_pdu pdu);
    cw_top_ref_task entry = find(conn, pdu);
    int unsigned length = entry.length - entry.next_offset;
    bit last;
    bit status;
    bit burst_end;
    bytes_t expected;
    if (entry.is_write) fail({"Data-In for a WRITE: ", pdu.summary()});
    if (entry.to_firmware) begin
      if (pdu.bhs[1][0]) begin
        check_numbers(conn, pdu, 1);
        close_task(entry);
      end else check_stat_sn_only(conn, pdu);
      return;
    end
    if (length > entry.params.datain_segment_len) length = entry.params.datain_segment_len;
    if (length > entry.params.max_burst_length - entry.burst_bytes)
      length = entry.params.max_burst_length - entry.burst_bytes;
    last = entry.next_offset + length == entry.length;
    status = last && !entry.rdata_resending;
    burst_end = last || entry.burst_bytes + length == entry.params.max_burst_length;
    if (pdu.ahs.size() != 0) fail({"Data-In with an AHS: ", pdu.summary()});
    if (pdu.data_sn() != entry.next_data_sn)
      fail($sformatf(
           "DataSN %0d, model expects %0d: %s", pdu.data_sn(), entry.next_data_sn, pdu.summary()));
    if (pdu.buffer_offset() != entry.next_offset)
      fail($sformatf(
           "Buffer Offset %0d, model expects %0d: %s",
           pdu.buffer_offset(),
           entry.next_offset,
           pdu.summary()
           ));
    if (pdu.data.size() != length)
      fail($sformatf(
           "Data-In of %0d bytes, model expects %0d: %s", pdu.data.size(), length, pdu.summary()));
    if (pdu.final_bit() != burst_end)
      fail($sformatf("F bit %0d, model expects %0d: %s", pdu.final_bit(), burst_end, pdu.summary()
           ));
    if (pdu.bhs[1][0] != status)
      fail($sformatf(
           "S bit %0d, model expects %0d (status folded into the last Data-In, not after R-Data): %s",
           pdu.bhs[1][0],
           status,
           pdu.summary()
           ));
    if (pdu.bhs[1][2:1] != (status ? entry.residual_flags : 2'b00))
      fail($sformatf("O and U bits %0d%0d, model expects %0d%0d: %s", pdu.bhs[1][2], pdu.bhs[1][1],
                     status && entry.residual_flags[1], status && entry.residual_flags[0],
                     pdu.summary()));
    if (status && pdu.bhs[3] != ScsiGood)
      fail($sformatf("status 0x%02x in the last Data-In", pdu.bhs[3]));
    if (status && pdu.residual() != entry.residual)
      fail($sformatf("Residual Count %0d, model expects %0d: %s", pdu.residual(), entry.residual,
                     pdu.summary()));
    if (!pdu.bhs[1][6] && pdu.ttt() != ISCSI_RESERVED_TAG)
      fail({"Data-In without A bit carries a transfer tag: ", pdu.summary()});
    if (pdu.bhs[1][6] && entry.params.error_recovery_level == 0)
      fail({"A bit at ERL 0: ", pdu.summary()});
    if (pdu.bhs[1][0]) check_numbers(conn, pdu, 1);
    else check_stat_sn_only(conn, pdu);

    // Data from the flash model, as it was when the backend took the command
    if (!entry.submitted)
      fail($sformatf("READ ITT 0x%08x has Data-In before the backend saw it", entry.itt));
    for (int unsigned i = 0; i < length; i++)
    if (pdu.data[i] != entry.read_data[entry.next_offset+i])
      fail($sformatf(
           "ITT 0x%08x byte %0d is 0x%02x, model expects 0x%02x",
           entry.itt,
           entry.next_offset + i,
           pdu.data[i],
           entry.read_data[entry.next_offset+i]
           ));
    data_bytes_checked += length;
    entry.data_end[entry.next_data_sn] = entry.next_offset + length;
    entry.next_data_sn++;
    entry.next_offset += length;
    entry.burst_bytes = burst_end ? 0 : entry.burst_bytes + length;
    if (status) begin
      if (!entry.submitted)
        fail($sformatf("READ ITT 0x%08x answered before the backend saw it", entry.itt));
      if (!entry.completed_backend)
        fail($sformatf("READ ITT 0x%08x status before its backend completion", entry.itt));
      entry.status_seen = 1;
      entry.status_stat_sn = pdu.stat_sn();
      if (entry.rdata_pending) rdata_rewind(entry);
      else close_task(entry);
    end
  endfunction

  // Data-In without status and R2T carry StatSN without advancing it
  local function void check_stat_sn_only(cw_top_ref_conn conn, cw_tb_iscsi_pdu pdu);
    check_numbers(conn, pdu, 0);
  endfunction

  local function void r2t(cw_top_ref_conn conn, cw_tb_iscsi_pdu pdu);
    cw_top_ref_task entry = find(conn, pdu);
    int unsigned length = entry.length - entry.next_r2t_offset;
    int unsigned r2t_sn = entry.r2t_offsets.size();
    if (!entry.is_write) fail({"R2T for a READ: ", pdu.summary()});
    if (entry.digest_rejected && entry.params.error_recovery_level == 0)
      fail($sformatf("R2TSN %0d for WRITE ITT 0x%08x after the Reject of its Data-Out digest error at ERL 0: %s",
                     pdu.data_sn(), entry.itt, pdu.summary()));

    // An R2T sent again after an R2T SNACK asks for what it asked for the first time
    if (entry.reassignments == 0 && pdu.data_sn() < r2t_sn) begin
      int unsigned number = pdu.data_sn();
      if (pdu.buffer_offset() != entry.r2t_offsets[number] ||
          pdu.residual() != entry.r2t_lengths[number])
        fail($sformatf("R2TSN %0d sent again for %0d bytes at offset %0d, first sent for %0d at %0d",
                       number, pdu.residual(), pdu.buffer_offset(), entry.r2t_lengths[number],
                       entry.r2t_offsets[number]));
      if (pdu.ttt() == ISCSI_RESERVED_TAG) fail("R2T with the reserved transfer tag");
      check_stat_sn_only(conn, pdu);
      entry.resent_r2ts++;
      return;
    end

    // After a reassignment the target asks for what it has not placed, with R2TSN going on
    if (entry.reassignments > 0) begin
      ttt_t tag = ttt_t'(pdu.ttt());
      if (pdu.data_sn() != r2t_sn)
        fail($sformatf("R2TSN %0d after reassignment, model expects %0d", pdu.data_sn(), r2t_sn));
      if (pdu.residual() == 0 || pdu.buffer_offset() + pdu.residual() > entry.length ||
          pdu.residual() > entry.params.max_burst_length)
        fail({"R2T after reassignment outside the transfer: ", pdu.summary()});
      if (pdu.ttt() == ISCSI_RESERVED_TAG) fail("R2T with the reserved transfer tag");
      if (placement != null && placement.complete(
              tag.task_index, pdu.buffer_offset(), pdu.residual()
          ))
        fail($sformatf("R2T after reassignment asks again for placed bytes %0d to %0d",
                       pdu.buffer_offset(), pdu.buffer_offset() + pdu.residual()));
      check_stat_sn_only(conn, pdu);
      entry.r2t_offsets.push_back(pdu.buffer_offset());
      entry.r2t_lengths.push_back(pdu.residual());
      entry.r2t_tags.push_back(pdu.ttt());
      entry.reassigned_r2ts++;
      if (pdu.buffer_offset() + pdu.residual() > entry.next_r2t_offset)
        entry.next_r2t_offset = pdu.buffer_offset() + pdu.residual();
      return;
    end

    // Recovery R2T for a range the initiator left out, at ERL 1 and 2
    if (entry.gap_offsets.size() > 0 && pdu.buffer_offset() == entry.gap_offsets[0]) begin
      if (entry.params.error_recovery_level == 0) fail({"recovery R2T at ERL 0: ", pdu.summary()});
      if (pdu.data_sn() != r2t_sn)
        fail($sformatf("recovery R2TSN %0d, model expects %0d", pdu.data_sn(), r2t_sn));
      if (pdu.residual() != entry.gap_lengths[0])
        fail($sformatf("recovery R2T for %0d bytes, model expects %0d for the gap: %s",
                       pdu.residual(), entry.gap_lengths[0], pdu.summary()));
      check_stat_sn_only(conn, pdu);
      entry.r2t_offsets.push_back(pdu.buffer_offset());
      entry.r2t_lengths.push_back(pdu.residual());
      entry.r2t_tags.push_back(pdu.ttt());
      void'(entry.gap_offsets.pop_front());
      void'(entry.gap_lengths.pop_front());
      entry.gap_r2ts++;
      gap_r2ts++;
      return;
    end

    // Recovery R2T for data whose digest failed, at ERL 1 and 2
    if (poisoned(entry) && pdu.buffer_offset() < entry.next_r2t_offset) begin
      if (entry.params.error_recovery_level == 0) fail({"recovery R2T at ERL 0: ", pdu.summary()});
      if (pdu.data_sn() != r2t_sn)
        fail($sformatf("recovery R2TSN %0d, model expects %0d", pdu.data_sn(), r2t_sn));
      if (pdu.buffer_offset() + pdu.residual() > entry.length || pdu.residual() == 0)
        fail({"recovery R2T outside the transfer: ", pdu.summary()});
      check_stat_sn_only(conn, pdu);
      entry.r2t_offsets.push_back(pdu.buffer_offset());
      entry.r2t_lengths.push_back(pdu.residual());
      entry.recovery_r2ts++;
      return;
    end
    if (length > entry.params.max_burst_length) length = entry.params.max_burst_length;
    if (entry.next_r2t_offset >= entry.length)
      fail({
           "R2T for data already covered by immediate, unsolicited or earlier R2Ts: ", pdu.summary()
           });
    if (pdu.data_sn() != r2t_sn)
      fail($sformatf("R2TSN %0d, model expects %0d", pdu.data_sn(), r2t_sn));
    if (pdu.buffer_offset() != entry.next_r2t_offset)
      fail($sformatf(
           "R2T offset %0d, model expects %0d: %s",
           pdu.buffer_offset(),
           entry.next_r2t_offset,
           pdu.summary()
           ));
    if (pdu.residual() != length)
      fail($sformatf(
           "R2T desired length %0d, model expects %0d: %s", pdu.residual(), length, pdu.summary()));
    if (pdu.ttt() == ISCSI_RESERVED_TAG) fail("R2T with the reserved transfer tag");
    if (pdu.data.size() != 0) fail("R2T with a data segment");
    check_stat_sn_only(conn, pdu);

    // An R2T beyond MaxOutstandingR2T waits until an earlier burst has been placed
    if (r2t_sn >= entry.params.max_outstanding_r2t) begin
      int unsigned older = r2t_sn - entry.params.max_outstanding_r2t;
      ttt_t tag = ttt_t'(pdu.ttt());
      if (placement != null && !placement.complete(
              tag.task_index, entry.r2t_offsets[older], entry.r2t_lengths[older]
          ))
        fail($sformatf(
             "R2TSN %0d sent while R2TSN %0d's burst was not placed (MaxOutstandingR2T %0d)",
             r2t_sn,
             older,
             entry.params.max_outstanding_r2t
             ));
    end
    entry.r2t_offsets.push_back(entry.next_r2t_offset);
    entry.r2t_lengths.push_back(length);
    entry.r2t_tags.push_back(pdu.ttt());
    entry.next_r2t_offset += length;
  endfunction

  local function void response(cw_top_ref_conn conn, cw_tb_iscsi_pdu pdu);
    cw_top_ref_task entry = find(conn, pdu);

    // The resend after an R-Data SNACK ends with a SCSI Response that carries the SNACK Tag and
    // the StatSN of the status sent before it, with ExpDataSN after the last resent Data-In
    if (entry.rdata_resending) begin
      if (entry.next_offset != entry.length)
        fail($sformatf("SCSI Response after R-Data with %0d of %0d bytes resent: %s",
                       entry.next_offset, entry.length, pdu.summary()));
      if (pdu.bhs[1] != {5'b10000, entry.residual_flags, 1'b0} || pdu.bhs[2] != 0 ||
          pdu.bhs[3] != ScsiGood)
        fail({"SCSI Response after R-Data not GOOD or with other O and U bits: ", pdu.summary()});
      if (pdu.word(20) != entry.rdata_tag)
        fail($sformatf("SNACK Tag 0x%08x, model expects 0x%08x: %s", pdu.word(20),
                       entry.rdata_tag, pdu.summary()));
      if (pdu.stat_sn() != entry.status_stat_sn)
        fail($sformatf("StatSN %0d after R-Data, model expects the status's %0d: %s",
                       pdu.stat_sn(), entry.status_stat_sn, pdu.summary()));
      if (pdu.data_sn() != entry.next_data_sn)
        fail($sformatf("ExpDataSN %0d after R-Data, model expects %0d", pdu.data_sn(),
                       entry.next_data_sn));
      if (pdu.residual() != entry.residual || pdu.data.size() != 0)
        fail($sformatf("SCSI Response after R-Data with Residual Count %0d, model expects %0d, or with data: %s",
                       pdu.residual(), entry.residual, pdu.summary()));
      close_task(entry);
      return;
    end

    // A READ reassigned after its last Data-In gets its status alone, with ExpDataSN where the
    // Data-In stopped
    if (!entry.is_write && entry.reassignments > 0 && entry.next_offset == entry.length) begin
      if (pdu.bhs[1] != {5'b10000, entry.residual_flags, 1'b0} || pdu.bhs[2] != 0 ||
          pdu.bhs[3] != ScsiGood)
        fail({"SCSI Response of a reassigned READ not GOOD or with other O and U bits: ",
              pdu.summary()});
      if (pdu.residual() != entry.residual)
        fail($sformatf("Residual Count %0d of a reassigned READ, model expects %0d", pdu.residual(),
                       entry.residual));
      if (pdu.data_sn() != entry.next_data_sn)
        fail($sformatf("ExpDataSN %0d of a reassigned READ, model expects %0d", pdu.data_sn(),
                       entry.next_data_sn));
      check_numbers(conn, pdu, 1);
      entry.status_seen = 1;
      entry.status_stat_sn = pdu.stat_sn();
      if (entry.rdata_pending) rdata_rewind(entry);
      else close_task(entry);
      return;
    end
    if (entry.to_firmware) begin
      check_numbers(conn, pdu, 1);
      close_task(entry);
      return;
    end
    if (entry.forbidden && pdu.bhs[2] == 0 && pdu.bhs[3] == ScsiCheckCondition) begin
      check_numbers(conn, pdu, 1);
      close_task(entry);
      return;
    end
    if (entry.forbidden && entry.forbidden_rejects == 0)
      fail($sformatf("WRITE ITT 0x%08x with unsolicited data that the keys forbid ended with status 0x%02x and no Reject",
                     entry.itt, pdu.bhs[3]));
    if (!entry.is_write)
      fail($sformatf("%s: SCSI Response with response 0x%02x status 0x%02x for READ CmdSN %0d: %s",
                     conn.name, pdu.bhs[2], pdu.bhs[3], entry.cmd_sn, pdu.summary()));
    if (poisoned(entry) && entry.params.error_recovery_level == 0) begin
      if (pdu.bhs[2] != 0 || pdu.bhs[3] != ScsiCheckCondition)
        fail($sformatf(
             "WRITE ITT 0x%08x with a digest error at ERL 0 ended with response %0d status 0x%02x",
             entry.itt,
             pdu.bhs[2],
             pdu.bhs[3]
             ));
      check_crc_sense(entry, pdu);
      if (entry.submitted)
        fail($sformatf("WRITE ITT 0x%08x reached the backend past a digest error", entry.itt));
      check_numbers(conn, pdu, 1);
      close_task(entry);
      return;
    end
    if (pdu.bhs[1] != 8'h80) fail($sformatf("SCSI Response flags 0x%02x", pdu.bhs[1]));
    if (pdu.bhs[2] != 0 || pdu.bhs[3] != ScsiGood)
      fail($sformatf("SCSI Response %0d status 0x%02x for a WRITE", pdu.bhs[2], pdu.bhs[3]));
    if (pdu.data_sn() != entry.r2t_offsets.size())
      fail($sformatf("ExpDataSN %0d, model expects %0d", pdu.data_sn(), entry.r2t_offsets.size()));
    if (pdu.residual() != 0 || pdu.data.size() != 0)
      fail({"SCSI Response with residual or data: ", pdu.summary()});
    if (entry.gap_offsets.size() != 0)
      fail($sformatf("WRITE ITT 0x%08x answered while %0d bytes at offset %0d were never asked for again",
                     entry.itt, entry.gap_lengths[0], entry.gap_offsets[0]));
    if (entry.next_r2t_offset < entry.length)
      fail($sformatf(
           "WRITE ITT 0x%08x answered with %0d bytes not solicited",
           entry.itt,
           entry.length - entry.next_r2t_offset
           ));
    if (!entry.completed_backend)
      fail($sformatf("WRITE ITT 0x%08x answered before its backend completion", entry.itt));
    check_numbers(conn, pdu, 1);
    entry.status_seen = 1;
    close_task(entry);
  endfunction

  // Fixed-format sense data of the iSCSI protocol service CRC error: ABORTED COMMAND, ASC 0x47,
  // ASCQ 0x05 (RFC 7143, section 11.4.7.2), after a two-byte SenseLength
  local function void check_crc_sense(cw_top_ref_task entry, cw_tb_iscsi_pdu pdu);
    int unsigned length = pdu.data.size() >= 2 ? cw_tb_util::get16(pdu.data, 0) : 0;
    if (length < 14 || pdu.data.size() < 2 + length || !(pdu.data[2][6:0] inside {7'h70, 7'h71}))
      fail($sformatf("WRITE ITT 0x%08x with a digest error at ERL 0: sense data of %0d bytes is not fixed format: %s",
                     entry.itt, length, pdu.summary()));
    else if (pdu.data[4][3:0] != 4'hb || pdu.data[14] != 8'h47 || pdu.data[15] != 8'h05)
      fail($sformatf("WRITE ITT 0x%08x with a digest error at ERL 0: sense key 0x%0x ASC/ASCQ 0x%02x/0x%02x, model expects 0xb 0x47/0x05",
                     entry.itt, pdu.data[4][3:0], pdu.data[14], pdu.data[15]));
  endfunction

  virtual function void received(string connection, cw_tb_iscsi_pdu pdu);
    cw_top_ref_conn conn;
    if (!conns.exists(connection)) return;
    conn = conns[connection];
    conn.pdus++;
    pdus_checked++;
    case (pdu.opcode())
      ISCSI_LOGIN_RSP: ;
      ISCSI_DATA_IN: data_in(conn, pdu);
      ISCSI_R2T: r2t(conn, pdu);
      ISCSI_SCSI_RSP: response(conn, pdu);
      ISCSI_NOP_IN: begin
        nop_ins++;
        if (!allow_nop_in) fail({"NOP-In not expected: ", pdu.summary()});
        check_numbers(conn, pdu, pdu.itt() != ISCSI_RESERVED_TAG);
      end
      ISCSI_TEXT_RSP, ISCSI_LOGOUT_RSP: check_numbers(conn, pdu, 1);
      ISCSI_TMF_RSP: begin
        bit [39:0] key = task_key(conn.params.session, pdu.itt());
        if (tmf_answers.exists(key)) begin
          if (pdu.bhs[2] != tmf_answers[key])
            fail($sformatf("%s: Task Management response %0d, model expects %0d: %s", conn.name,
                           pdu.bhs[2], tmf_answers[key], pdu.summary()));
          tmf_answers.delete(key);
        end else fail({"Task Management response for no request: ", pdu.summary()});
        check_numbers(conn, pdu, 1);
      end
      ISCSI_REJECT: begin
        bit [31:0] rejected_itt = pdu.data.size() >= 48 ? cw_tb_util::get32(pdu.data, 16) : 0;
        rejects++;

        // A Reject of reason 0x04 for a PDU that carried forbidden unsolicited data. A rejected
        // command is discarded, so nothing more is owed for it.
        if (pdu.bhs[2] == REJECT_PROTOCOL && pdu.data.size() >= 48 &&
            (pdu.data[0][5:0] == ISCSI_SCSI_CMD || pdu.data[0][5:0] == ISCSI_DATA_OUT) &&
            tasks.exists(task_key(conn.params.session, rejected_itt)) &&
            tasks[task_key(conn.params.session, rejected_itt)].forbidden) begin
          cw_top_ref_task entry = tasks[task_key(conn.params.session, rejected_itt)];
          entry.forbidden_rejects++;
          if (pdu.data[0][5:0] == ISCSI_SCSI_CMD) close_task(entry);
          check_numbers(conn, pdu, 1);
          return;
        end
        if (pdu.data.size() >= 48 && pdu.data[0][5:0] == ISCSI_DATA_OUT &&
            conn.misdirected.exists(rejected_itt) && conn.misdirected[rejected_itt] > 0) begin
          if (pdu.bhs[2] != REJECT_PROTOCOL)
            fail($sformatf("%s: Reject reason 0x%02x for a Data-Out off its connection, expected 0x%02x",
                           conn.name, pdu.bhs[2], REJECT_PROTOCOL));
          conn.misdirected[rejected_itt]--;
          misdirected_rejects++;
          check_numbers(conn, pdu, 1);
          return;
        end
        if (!allow_reject && !(pdu.bhs[2] == REJECT_DATA_DIGEST && digests != null &&
                               pdu.data.size() >= 48 &&
                               digests.is_poisoned(
                cw_tb_util::get32(pdu.data, 16)
            )))
          fail($sformatf(
               "%s: Reject with reason 0x%02x not expected, rejected header %s",
               conn.name,
               pdu.bhs[2],
               cw_tb_util::hex(
                   pdu.data, 0, 48
               )
               ));
        if (pdu.bhs[2] == REJECT_DATA_DIGEST && pdu.data.size() >= 48 &&
            pdu.data[0][5:0] == ISCSI_DATA_OUT &&
            tasks.exists(task_key(conn.params.session, rejected_itt)))
          tasks[task_key(conn.params.session, rejected_itt)].digest_rejected = 1;
        check_numbers(conn, pdu, 1);
      end
      default: fail({"PDU the model does not predict: ", pdu.summary()});
    endcase
  endfunction

  //--------------------------------------------------------------------------------------------
  // Backend side

  // The oldest open command of the named session with the entry's range and direction; one of
  // another session only when the session has none, so the session check below reports it
  local function cw_top_ref_task match(cw_top_backend_command command);
    backend_sqe_t   entry = command.entry;
    cw_top_ref_task found;
    bit found_in_session;
    foreach (tasks[key]) begin
      cw_top_ref_task candidate = tasks[key];
      bit in_session = 8'(candidate.params.session) == entry.session;
      if (candidate.submitted || candidate.to_firmware || candidate.lba != entry.lba ||
          candidate.blocks != entry.blocks ||
          candidate.is_write != (entry.opcode == BE_OP_WRITE))
        continue;
      if (found_in_session && !in_session) continue;
      if (found == null || in_session && !found_in_session ||
          cw_tb_util::seq_lt(candidate.cmd_sn, found.cmd_sn)) begin
        found = candidate;
        found_in_session = in_session;
      end
    end
    return found;
  endfunction

  function void submitted(cw_top_backend_command command);
    cw_top_ref_task entry;
    int unsigned session;
    if (command.stale) return;
    entry = match(command);
    if (entry == null)
      fail($sformatf(
           "backend command %s LBA %0d blocks %0d matches no command sent",
           command.entry.opcode.name(),
           command.entry.lba,
           command.entry.blocks
           ));
    session = entry.params.session;
    if (command.entry.session != 8'(session))
      fail($sformatf(
           "backend command for ITT 0x%08x names session %0d, expected %0d",
           entry.itt,
           command.entry.session,
           session
           ));

    // Commands reach the backend in CmdSN order per session. An immediate command carries the next
    // CmdSN without taking it and is delivered at once (RFC 7143, section 3.2.2.1), so it is outside
    // the order.
    if (!entry.immediate && backend_cmd_sn_valid.exists(
            session
        ) && backend_cmd_sn_valid[session] && !cw_tb_util::seq_lt(
            last_backend_cmd_sn[session], entry.cmd_sn
        ))
      fail($sformatf(
           "session %0d: CmdSN %0d reached the backend after CmdSN %0d",
           session,
           entry.cmd_sn,
           last_backend_cmd_sn[session]
           ));
    if (!entry.immediate) begin
      backend_cmd_sn_valid[session] = 1;
      last_backend_cmd_sn[session]  = entry.cmd_sn;
    end

    // No data past a digest error: ERL 0 never submits, ERL 1 and 2 only after a recovery R2T
    if (poisoned(entry) && entry.params.error_recovery_level == 0)
      fail($sformatf("WRITE ITT 0x%08x reached the backend past a data digest error", entry.itt));
    if (poisoned(entry) && entry.recovery_r2ts == 0)
      fail($sformatf(
           "WRITE ITT 0x%08x submitted with data from a PDU whose digest failed", entry.itt));

    // A WRITE is submitted with every byte placed
    if (entry.is_write) begin
      if (entry.write_data.size() != command.write_data.size())
        fail($sformatf(
             "WRITE ITT 0x%08x: %0d bytes at the backend, %0d sent",
             entry.itt,
             command.write_data.size(),
             entry.write_data.size()
             ));
      foreach (entry.write_data[i])
      if (command.write_data[i] != entry.write_data[i])
        fail($sformatf(
             "WRITE ITT 0x%08x byte %0d in the task buffer is 0x%02x, sent 0x%02x",
             entry.itt,
             i,
             command.write_data[i],
             entry.write_data[i]
             ));
      data_bytes_checked += entry.write_data.size();
    end else
      entry.read_data = backend.read_flash(command.entry.namespace_id, entry.lba, entry.length);
    entry.submitted = 1;
    entry.backend_index = command.entry.tag.task_index;
    entry.submitted_cycle = cw_tb_time::cycle;
    commands_matched++;
    by_backend.push_back(entry);
  endfunction

  function void completed(cw_top_backend_command command);
    if (command.stale) return;
    foreach (by_backend[i])
    if (by_backend[i].backend_index == command.entry.tag.task_index &&
          !by_backend[i].completed_backend) begin
      by_backend[i].completed_backend = 1;
      by_backend.delete(i);
      return;
    end
  endfunction

  //--------------------------------------------------------------------------------------------
  // Firmware side

  // Requests reach firmware in CmdSN order per session; immediate ones and logins skip the order
  function void fw_request(exception_record_t record, cw_tb_iscsi_pdu pdu);
    int unsigned session = record.session;
    bit [31:0] cmd_sn = pdu.word(24);
    if (record.kind == EXC_LOGIN || record.kind == EXC_UNMATCHED || pdu.immediate()) return;
    if (request_cmd_sn_valid.exists(session) && request_cmd_sn_valid[session] &&
        !cw_tb_util::seq_lt(last_request_cmd_sn[session], cmd_sn))
      fail($sformatf(
           "session %0d: %s with CmdSN %0d reached firmware after CmdSN %0d",
           session,
           record.kind.name(),
           cmd_sn,
           last_request_cmd_sn[session]
           ));
    request_cmd_sn_valid[session] = 1;
    last_request_cmd_sn[session] = cmd_sn;
    requests_ordered++;
  endfunction

  // Nothing the model predicted may be left over
  function void final_check();
    foreach (tasks[key])
    fail($sformatf(
         "ITT 0x%08x on %s never finished (offset %0d, R2Ts %0d)",
         tasks[key].itt,
         tasks[key].conn,
         tasks[key].next_offset,
         tasks[key].r2t_offsets.size()
         ));
    foreach (conns[name])
    foreach (conns[name].misdirected[itt])
    if (conns[name].misdirected[itt] != 0)
      fail($sformatf("%s: Data-Out of ITT 0x%08x sent off its connection was not rejected", name,
                     itt));
  endfunction
endclass

// Forwards backend events to the scoreboard
class cw_top_backend_to_board extends cw_top_backend_listener;
  cw_top_scoreboard  board;
  cw_top_place_check placement;

  function new(cw_top_scoreboard scoreboard, cw_top_place_check place_checker);
    board = scoreboard;
    placement = place_checker;
  endfunction

  virtual function void submitted(cw_top_backend_command command);
    if (placement != null) placement.submitted(command);
    board.submitted(command);
  endfunction

  virtual function void completed(cw_top_backend_command command);
    board.completed(command);
  endfunction
endclass

// Forwards firmware requests to the scoreboard
class cw_top_fw_to_board extends cw_top_fw_listener;
  cw_top_scoreboard board;

  function new(cw_top_scoreboard scoreboard);
    board = scoreboard;
  endfunction

  virtual function void request(exception_record_t record, cw_tb_iscsi_pdu pdu);
    board.fw_request(record, pdu);
  endfunction

  // Firmware frees the entry of a request or of a command off the fast path, whose buffer the
  // backend never takes, so its placed bytes are forgotten here
  virtual function void completing(int unsigned task_index);
    if (board.placement != null) board.placement.forget(task_index);
  endfunction
endclass
