// Firmware model

// Target side of the login negotiation
class cw_top_fw_policy;
  bit digests = 1;
  int unsigned max_recv_data_segment_length = 8192;
  int unsigned max_burst_length = 262144;
  int unsigned first_burst_length = 65536;
  bit initial_r2t = 0;
  bit immediate_data = 1;
  int unsigned max_outstanding_r2t = 4;
  int unsigned error_recovery_level = 2;
  int unsigned max_connections = 4;
  int unsigned quota = 0;
  int unsigned mtu = 1500;
  int unsigned wscale = 7;
  bit data_pdu_in_order = 1;
  bit data_sequence_in_order = 1;

  function cw_top_fw_policy copy();
    cw_top_fw_policy other = new();
    other.digests = digests;
    other.max_recv_data_segment_length = max_recv_data_segment_length;
    other.max_burst_length = max_burst_length;
    other.first_burst_length = first_burst_length;
    other.initial_r2t = initial_r2t;
    other.immediate_data = immediate_data;
    other.max_outstanding_r2t = max_outstanding_r2t;
    other.error_recovery_level = error_recovery_level;
    other.max_connections = max_connections;
    other.quota = quota;
    other.mtu = mtu;
    other.wscale = wscale;
    other.data_pdu_in_order = data_pdu_in_order;
    other.data_sequence_in_order = data_sequence_in_order;
    return other;
  endfunction
endclass

// What firmware knows of one session: the leading login's values and the connections by slot
class cw_top_fw_session;
  int unsigned index;
  bit started;
  bit [47:0] isid;
  bit [15:0] tsih;
  bit [31:0] initial_cmd_sn;
  int unsigned max_burst_length;
  int unsigned first_burst_length;
  bit initial_r2t;
  bit immediate_data;
  int unsigned max_outstanding_r2t;
  int unsigned error_recovery_level;
  bit data_pdu_in_order;
  bit data_sequence_in_order;
  int unsigned retain_seconds;
  int unsigned quota;
  int unsigned slots_taken;
  bit [ConnPerSess-1:0] conn_valid;
  int unsigned conn_index[ConnPerSess];
endclass

// Told of every request record firmware takes, for scoreboards
class cw_top_fw_listener;
  virtual function void request(exception_record_t record, cw_tb_iscsi_pdu pdu);
  endfunction

  virtual function void completing(int unsigned task_index);
  endfunction
endclass

typedef class cw_top_fw_conn;

// Called once a login is complete, before firmware writes its configuration
class cw_top_fw_login_hook;
  virtual task before_update(cw_top_fw_conn conn);
  endtask
endclass

// What firmware knows of one connection
class cw_top_fw_conn;
  int unsigned index;
  int unsigned session;
  int unsigned slot;
  bit handed_over;
  bit logged_in;
  bit ready;
  bit syn_answered;
  bit down;
  bit replaced;

  // connection reinstatement: the connection replaced and the first login's ExpStatSN
  bit reinstates;
  int unsigned old_index;
  bit login_seen;
  bit [31:0] login_exp_stat_sn;

  // addressing and handshake
  cw_tb_segment syn;
  bit [31:0] iss;
  bit [31:0] irs;
  bit [31:0] ts_sent;
  int unsigned peer_mss;
  int unsigned own_mss;

  // configuration as written, and the StatSN of the next Login Response
  conn_cfg_t cfg;
  bit [31:0] stat_sn;

  // login results
  bit [47:0] isid;
  bit [15:0] tsih;
  bit [15:0] cid;
  bit [31:0] login_cmd_sn;
  bit header_digest;
  bit data_digest;
  int unsigned initiator_mrdsl = 8192;
  int unsigned datain_segment_len;
  int unsigned max_burst_length;
  int unsigned first_burst_length;
  bit initial_r2t;
  bit immediate_data;
  int unsigned max_outstanding_r2t;
  int unsigned error_recovery_level;
  bit data_pdu_in_order = 1;
  bit data_sequence_in_order = 1;
  int unsigned default_time2wait = 2;
  int unsigned default_time2retain = 20;

  conn_event_e events[$];
endclass

class cw_top_fw;
  // Task Management function and responses (RFC 7143, sections 11.5.1 and 11.6.1)
  localparam bit [6:0] TmfTaskReassign = 7'd8;
  localparam bit [7:0] TmfComplete = 8'd0;
  localparam bit [7:0] TmfNoTask = 8'd1;
  localparam bit [7:0] TmfStillAllegiant = 8'd3;
  localparam bit [7:0] TmfReassignUnsupported = 8'd4;

  cw_top_apb apb;
  cw_tb_dram dram;
  cw_top_layout layout;
  cw_top_fw_policy policy;
  cw_tb_rng rng;

  bit [15:0] epoch = 16'h0001;
  bit [47:0] local_mac = 48'h02_00_00_00_00_02;
  int unsigned poll_interval = 500;
  int unsigned ts_tick_shift = 10;
  int unsigned quota_default = 8;

  // TCP timers in microseconds, short against the reset defaults so a run can see them fire
  int unsigned delack_us = 20;
  int unsigned rto_min_us = 300;
  int unsigned rto_initial_us = 1000;
  int unsigned rto_max_us = 20000;
  int unsigned persist_min_us = 300;
  int unsigned persist_max_us = 20000;

  // leave the backend-drained bit clear at init, until set_backend_drained
  bit hold_backend_drained;

  // leave the exception queue unread, so requests stay outstanding
  bit hold_exceptions;

  // leave the event queue unread, so events back up in the block
  bit hold_events;

  // keep connections whose handshake is done in deferred and deferred_acks instead of handing
  // them over, so a test can hand them over later with hand_over
  bit defer_handover;
  cw_top_fw_conn deferred[$];
  cw_tb_segment deferred_acks[$];

  // cycles a connection, table or context command may stay busy, 0 for the polling limit alone,
  // and the longest wait seen
  longint unsigned command_bound;
  longint unsigned command_longest;

  cw_top_fw_login_hook login_hook;

  // keepalive on every connection handed over
  bit keepalive;

  // Data-In segment lengths for the next logins, one each, in place of the one derived from
  // MaxRecvDataSegmentLength and MaxBurstLength
  int unsigned datain_segment_lengths[$];

  // registers written at init beyond the defaults, address and value
  bit [15:0] extra_addresses[$];
  bit [31:0] extra_values[$];

  cw_top_fw_conn conns[int unsigned];
  cw_top_fw_session sessions[int unsigned];
  cw_top_fw_policy session_policy[int unsigned];
  cw_top_fw_listener listeners[$];
  cw_tb_segment ring_segments[$];
  int unsigned session_of_port[int unsigned];
  int unsigned index_of_port[int unsigned];
  bit listen_port[int unsigned];
  bit listen_any = 1;

  // connection indices to hand out again before new ones, once their down event was served
  int unsigned reuse_indices[$];
  bit stopping;
  bit running;

  // counters and logs
  int unsigned frames_seen;
  int unsigned frames_ignored;
  int unsigned exceptions;
  int unsigned requests_completed;
  int unsigned early_ring_frames;
  int unsigned logins;
  int unsigned pdus_submitted;
  int unsigned erl_commands;
  int unsigned reassigned;
  int unsigned reinstated;
  int unsigned unexpected;
  string unexpected_log[$];
  exception_record_t records[$];
  conn_event_t events[$];
  local bit [15:0] fw_rx_head;
  local int unsigned scratch_next;
  local int unsigned next_conn;

  function new(cw_top_apb apb_master, cw_tb_dram dram_model, cw_top_layout dram_layout,
               cw_top_fw_policy target_policy, longint unsigned seed);
    apb = apb_master;
    dram = dram_model;
    layout = dram_layout;
    policy = target_policy;
    rng = new(seed);
  endfunction

  // Target settings of one session, the common policy unless a test gave the session its own
  function cw_top_fw_policy policy_of(int unsigned session);
    return session_policy.exists(session) ? session_policy[session] : policy;
  endfunction

  local function cw_top_fw_session session_entry(int unsigned index);
    if (!sessions.exists(index)) begin
      cw_top_fw_session entry = new();
      entry.index = index;
      sessions[index] = entry;
    end
    return sessions[index];
  endfunction

  local function void info(string text, int unsigned level = 1);
    cw_tb_report::info("fw", text, level);
  endfunction

  local function void fail(string text);
    cw_tb_report::fail("fw", text);
  endfunction

  local function void note_unexpected(string text);
    unexpected++;
    unexpected_log.push_back(text);
    info({"unexpected: ", text});
  endfunction

  //--------------------------------------------------------------------------------------------
  // Bring-up

  // Tasks in 31:16, sessions in 15:8, connections in 7:0
`ifdef CW_SIZE_REDUCED
  localparam bit [31:0] ExpectedSizes = {16'd32, 8'd4, 8'd8};
`else
  localparam bit [31:0] ExpectedSizes = {16'd256, 8'd32, 8'd64};
`endif

  // Wait for the init sweep, then program regions, limits, LUNs, rings and the epoch
  task init(longint unsigned timeout = 20000);
    bit [31:0] value;
    int unsigned polls = 0;
    longint unsigned started = cw_tb_time::cycle;
    running = 0;
    fw_rx_head = 0;
    scratch_next = 0;
    next_conn = 0;
    conns.delete();
    index_of_port.delete();
    sessions.delete();
    ring_segments.delete();
    records.delete();
    events.delete();
    do begin
      apb.read(RegStatus, value);
      polls++;
      if (cw_tb_time::cycle - started > timeout)
        fail($sformatf("init done not set in the status register within %0d cycles", timeout));
    end while (!value[StatusInitDoneBit]);
    apb.read(RegId, value);
    if (value != BlockId) fail($sformatf("block ID 0x%08x, expected 0x%08x", value, BlockId));

    // Check the sizes the block was built with
    apb.read(cw_fw_pkg::RegSizes, value);
    if (value != ExpectedSizes)
      fail($sformatf("sizes 0x%08x, expected 0x%08x", value, ExpectedSizes));
    info($sformatf("init done after %0d status reads", polls));

    // Regions
    apb.write64(RegTaskBufBaseLo, layout.task_buffer_base);
    apb.write(RegTaskBufShift, layout.task_buffer_shift);
    apb.write64(RegSenseBaseLo, layout.sense_base);
    apb.write64(RegReasmBaseLo, layout.reassembly_base);
    apb.write(RegReasmShift, layout.reassembly_shift);
    apb.write64(RegTxRingBaseLo, layout.tx_ring_base);
    apb.write64(RegStatusRingBaseLo, layout.status_ring_base);
    apb.write64(RegControlBaseLo, layout.control_base);

    // Backend and firmware rings
    apb.write64(RegBeSqBaseLo, layout.backend_sq_base);
    apb.write(RegBeSqShift, layout.backend_sq_shift);
    apb.write64(RegBeSqDoorbellLo, layout.backend_sq_doorbell);
    apb.write64(RegBeCqBaseLo, layout.backend_cq_base);
    apb.write(RegBeCqShift, layout.backend_cq_shift);
    apb.write64(RegFwRxBaseLo, layout.fw_rx_ring_base);
    apb.write(RegFwRxShift, layout.fw_rx_ring_shift);
    apb.write(RegFwRxHead, 32'h0);

    // Limits, LUN table and interrupts
    apb.write(RegTsTickShift, ts_tick_shift);
    apb.write(RegDelack, delack_us);
    apb.write(RegRtoMin, rto_min_us);
    apb.write(RegRtoInitial, rto_initial_us);
    apb.write(RegRtoMax, rto_max_us);
    apb.write(RegPersistMin, persist_min_us);
    apb.write(RegPersistMax, persist_max_us);
    apb.write(RegDefaultQuota, quota_default);
    apb.write(RegLunTable, cw_top_regs::lun_word(layout.lun_block_shift, layout.lun_namespace));
    foreach (extra_addresses[i]) apb.write(extra_addresses[i], extra_values[i]);
    apb.write(RegIrqMask, 32'h0000_007f);

    // Epoch, then the backend may run. A test that models a backend still busy with commands
    // from before a reset sets the drained bit itself later.
    apb.write(RegEpoch, {16'h0, epoch});
    apb.write(RegCtrl, (32'd1 << CtrlBackendEnableBit) |
                       (32'(!hold_backend_drained) << CtrlBackendDrainedBit));
    stopping = 0;
    running  = 1;
    info($sformatf("configured, epoch %0d", epoch));
  endtask

  task set_backend_drained();
    apb.write(RegCtrl, (32'd1 << CtrlBackendEnableBit) | (32'd1 << CtrlBackendDrainedBit));
    info("backend drained");
  endtask

  // Set the stop bit and wait for the idle bit
  task quiesce(int unsigned timeout = 200000);
    bit [31:0] value;
    stopping = 1;
    apb.write(RegCtrl,
              (32'd1 << CtrlStopBit) | (32'd1 << CtrlBackendEnableBit) |
              (32'd1 << CtrlBackendDrainedBit));
    for (int unsigned polls = 0;; polls++) begin
      apb.read(RegStatus, value);
      if (value[StatusIdleBit]) break;
      if (polls > timeout) fail("idle bit not set after the stop bit");
    end
    info("quiesced");
  endtask

  //--------------------------------------------------------------------------------------------
  // Indirect context access

  // Poll a command's busy bit, within command_bound cycles when one is set
  task wait_command(bit [15:0] address, int unsigned bit_index, output bit [31:0] status,
                    input string what);
    longint unsigned started = cw_tb_time::cycle;
    if (command_bound == 0) apb.wait_clear(address, bit_index, status);
    else
      do begin
        apb.read(address, status);
        if (status[bit_index] && cw_tb_time::cycle - started > command_bound)
          fail($sformatf("%s still busy after %0d cycles (status 0x%08x, bound %0d)", what,
                         cw_tb_time::cycle - started, status, command_bound));
      end while (status[bit_index]);
    if (cw_tb_time::cycle - started > command_longest)
      command_longest = cw_tb_time::cycle - started;
  endtask

  task ctx_write(ctx_table_e table_id, int unsigned index, bit [1023:0] data, int unsigned bits);
    bit [31:0] status;
    for (int unsigned word = 0; word < (bits + 31) / 32; word++)
      apb.write(16'(RegCtxData + 4 * word), data[32*word+:32]);
    apb.write(RegCtxSelect, cw_top_regs::ctx_select(table_id, index));
    apb.write(RegCtxCmd, cw_top_regs::ctx_command(1));
    wait_command(RegCtxStatus, cw_top_regs::CtxBusyBit, status, "context write");
    if (status[cw_top_regs::CtxErrorBit])
      fail($sformatf("context write of %s entry %0d reported an error", table_id.name(), index));
  endtask

  task ctx_read(ctx_table_e table_id, int unsigned index, output bit [1023:0] data,
                input int unsigned bits);
    bit [31:0] status;
    bit [31:0] value;
    data = '0;
    apb.write(RegCtxSelect, cw_top_regs::ctx_select(table_id, index));
    apb.write(RegCtxCmd, cw_top_regs::ctx_command(0));
    wait_command(RegCtxStatus, cw_top_regs::CtxBusyBit, status, "context read");
    if (status[cw_top_regs::CtxErrorBit])
      fail($sformatf("context read of %s entry %0d reported an error", table_id.name(), index));
    for (int unsigned word = 0; word < (bits + 31) / 32; word++) begin
      apb.read(16'(RegCtxData + 4 * word), value);
      data[32*word+:32] = value;
    end
  endtask

  // Print the state of one connection from its context entries
  task dump_conn(int unsigned index);
    bit [1023:0] raw;
    bit [31:0] value;
    tcp_rx_ctx_t rx;
    tcp_tx_ctx_t tx;
    pdu_rx_ctx_t pdu_rx;
    pdu_tx_ctx_t pdu_tx;
    ctx_read(TABLE_TCP_RX, index, raw, TcpRxCtxWidth);
    rx = tcp_rx_ctx_t'(raw[TcpRxCtxWidth-1:0]);
    ctx_read(TABLE_TCP_TX, index, raw, TcpTxCtxWidth);
    tx = tcp_tx_ctx_t'(raw[TcpTxCtxWidth-1:0]);
    ctx_read(TABLE_PDU_RX, index, raw, PduRxCtxWidth);
    pdu_rx = pdu_rx_ctx_t'(raw[PduRxCtxWidth-1:0]);
    ctx_read(TABLE_PDU_TX, index, raw, PduTxCtxWidth);
    pdu_tx = pdu_tx_ctx_t'(raw[PduTxCtxWidth-1:0]);
    $display(
        "fw: connection %0d tcp_rx: state %s rcv_nxt %0d deliver_ptr %0d rcv_adv %0d last_ack %0d frames %0d",
        index, rx.state.name(), rx.rcv_nxt, rx.deliver_ptr, rx.rcv_adv, rx.last_ack_seq,
        rx.frames_accepted);
    $display(
        "fw: connection %0d tcp_tx: state %s snd_una %0d snd_nxt %0d snd_max %0d snd_wnd %0d cwnd %0d last_ack_sent %0d stream_end %0d nxt_slot %0d una_slot %0d rto_armed %0d",
        index, tx.state.name(), tx.snd_una, tx.snd_nxt, tx.snd_max, tx.snd_wnd, tx.cwnd,
        tx.last_ack_sent, tx.stream_end, tx.nxt_slot, tx.una_slot, tx.rto_armed);
    $display("fw: connection %0d pdu_rx: phase %s remaining %0d digests %0d/%0d session %0d",
             index, pdu_rx.phase.name(), pdu_rx.remaining, pdu_rx.header_digest,
             pdu_rx.data_digest, pdu_rx.session);
    $display(
        "fw: connection %0d pdu_tx: stat_sn %0d exp_stat_sn %0d ring_tail %0d ring_acked %0d stream_end %0d",
        index, pdu_tx.stat_sn, pdu_tx.exp_stat_sn, pdu_tx.ring_tail, pdu_tx.ring_acked,
        pdu_tx.stream_end);
    apb.read(RegFwPduStatus, value);
    $display("fw: RegFwPduStatus 0x%08x, %0d PDUs submitted", value, pdus_submitted);
    apb.read(RegRawTxStatus, value);
    $display("fw: RegRawTxStatus 0x%08x", value);
    apb.read(RegConnCmdStatus, value);
    $display("fw: RegConnCmdStatus 0x%08x", value);
  endtask

  //--------------------------------------------------------------------------------------------
  // Transmit paths

  local function bit [39:0] scratch(int unsigned bytes);
    bit [39:0] address;
    if (scratch_next + bytes > 24'h10_0000) scratch_next = 0;
    address = layout.fw_scratch_base + 40'(scratch_next);
    scratch_next += (bytes + 63) & ~32'd63;
    return address;
  endfunction

  task send_raw(const ref bytes_t frame);
    bit [39:0] address = scratch(frame.size());
    dram.write_bytes(address, frame);
    apb.write64(RegRawTxAddrLo, address);
    apb.write(RegRawTxLen, frame.size());
    apb.write_retry(RegRawTxCtrl, 32'h1);
  endtask

  // BHS at the address and the data segment right behind it
  task send_pdu(int unsigned conn, cw_tb_iscsi_pdu pdu, bit fill_stat_sn, bit advance_stat_sn,
                bit fill_cmd_sn);
    bytes_t image = pdu.bhs;
    bit [39:0] address;
    int unsigned length = pdu.data.size();
    image[5] = length[23:16];
    image[6] = length[15:8];
    image[7] = length[7:0];
    foreach (pdu.data[i]) image.push_back(pdu.data[i]);
    address = scratch(image.size());
    dram.write_bytes(address, image);
    apb.write64(RegFwPduAddrLo, address);
    apb.write(RegFwPduLen, length);
    apb.write_retry(RegFwPduCtrl, cw_top_regs::fw_pdu_control(
                    conn, fill_stat_sn, advance_stat_sn, fill_cmd_sn));
    pdus_submitted++;
  endtask

  task conn_command(conn_op_e op, int unsigned conn);
    bit [31:0] status;
    apb.write(RegConnCmd, cw_top_regs::conn_command(op, conn));
    wait_command(RegConnCmdStatus, cw_top_regs::ConnCmdPendingBit, status,
                 $sformatf("%s of connection %0d", op.name(), conn));
  endtask

  task table_command(conn_table_op_e op, int unsigned conn, output conn_table_status_e result);
    bit [31:0] status;
    apb.write(RegConnTableCmd, cw_top_regs::table_command(op, conn));
    wait_command(RegConnTableStatus, cw_top_regs::TableBusyBit, status,
                 $sformatf("table %s of connection %0d", op.name(), conn));
    if (!status[cw_top_regs::TableDoneBit] || cw_top_regs::table_conn(status) != conn)
      fail($sformatf("connection table %s of %0d ended with status 0x%08x", op.name(), conn, status
           ));
    result = cw_top_regs::table_status(status);
  endtask

  // Complete a request or a command off the fast path
  task complete_task(int unsigned task_index, bit [7:0] status, bit [7:0] sense_length = 0,
                     bit [31:0] residual = 0);
    apb.write(RegFwCmpTask, {24'h0, 8'(task_index)});
    apb.write(RegFwCmpStatus, cw_top_regs::completion_status(status, sense_length));
    apb.write(RegFwCmpResidual, residual);

    // Tell the listeners before the entry can be freed and taken again
    foreach (listeners[i]) listeners[i].completing(task_index);
    apb.write_retry(RegFwCmpGo, 32'h1);
    requests_completed++;
  endtask

  //--------------------------------------------------------------------------------------------
  // Handshake

  local function cw_top_fw_conn find_conn(cw_tb_segment segment);
    foreach (conns[i])
    if (conns[i].syn.src_port == segment.src_port && conns[i].syn.dst_port == segment.dst_port &&
          conns[i].syn.src_ip == segment.src_ip && conns[i].syn.ipv6 == segment.ipv6)
      return conns[i];
    return null;
  endfunction

  local function cw_tb_segment reply_to(cw_tb_segment from, bit [7:0] flags);
    cw_tb_segment segment = new();
    segment.dst_mac = from.src_mac;
    segment.src_mac = local_mac;
    segment.has_vlan = from.has_vlan;
    segment.vlan_tci = from.vlan_tci;
    segment.ipv6 = from.ipv6;
    segment.src_ip = from.dst_ip;
    segment.dst_ip = from.src_ip;
    segment.src_port = from.dst_port;
    segment.dst_port = from.src_port;
    segment.flags = flags;
    return segment;
  endfunction

  task answer_syn(cw_top_fw_conn conn);
    cw_tb_segment segment = reply_to(conn.syn, TCP_SYN | TCP_ACK);
    bytes_t frame;
    bit [31:0] now_us;
    apb.read(RegTimeNow, now_us);
    segment.seq = conn.iss;
    segment.ack = conn.irs + 1;
    segment.window = 16'((1 << layout.reassembly_shift) > 65535 ? 65535 : 1 << layout.reassembly_shift);
    segment.has_mss = 1;
    segment.mss = 16'(conn.own_mss);
    segment.sack_permitted = conn.syn.sack_permitted;
    segment.has_wscale = conn.syn.has_wscale;
    segment.wscale = 8'(policy_of(conn.session).wscale);
    segment.has_timestamp = conn.syn.has_timestamp;
    conn.ts_sent = now_us >> ts_tick_shift;
    segment.ts_val = conn.ts_sent;
    segment.ts_ecr = conn.syn.ts_val;
    frame = segment.build();
    send_raw(frame);
    conn.syn_answered = 1;
    info($sformatf("SYN-ACK for port %0d on connection %0d", conn.syn.src_port, conn.index));
  endtask

  task handle_frame(const ref bytes_t frame);
    cw_tb_segment  segment = new();
    cw_top_fw_conn conn;
    frames_seen++;
    if (segment.parse(frame) != PARSE_OK) begin
      frames_ignored++;
      info($sformatf("ring frame of %0d bytes is not TCP", frame.size()), 2);
      return;
    end
    ring_segments.push_back(segment);
    conn = find_conn(segment);

    // New connection
    if (segment.has(TCP_SYN) && !segment.has(TCP_ACK)) begin
      if (conn != null && !conn.handed_over) begin
        answer_syn(conn);
        return;
      end
      if (conn != null) begin
        note_unexpected({"SYN for a connection already handed over: ", segment.summary()});
        return;
      end
      if (segment.dst_port != IscsiPort || !(listen_any || listen_port.exists(
              segment.src_port
          ))) begin
        frames_ignored++;
        info({"SYN not for a listening port ignored: ", segment.summary()});
        return;
      end
      conn = new();
      if (reuse_indices.size() > 0) conn.index = reuse_indices.pop_front();
      else conn.index = next_conn++;
      conn.session = session_of_port.exists(segment.src_port) ? session_of_port[segment.src_port] :
          conn.index % SessCount;
      conn.syn = segment;
      index_of_port[segment.src_port] = conn.index;
      conn.irs = segment.seq;
      conn.iss = rng.next32();
      conn.peer_mss = segment.has_mss ? segment.mss : 536;
      conn.own_mss = policy_of(conn.session).mtu - (segment.ipv6 ? 60 : 40);
      conns[conn.index] = conn;
      answer_syn(conn);
      return;
    end

    // Third ACK of the handshake
    if (conn != null && !conn.handed_over && segment.has(
            TCP_ACK
        ) && segment.ack == conn.iss + 1) begin
      if (defer_handover) begin
        foreach (deferred[i]) if (deferred[i] == conn) return;
        deferred.push_back(conn);
        deferred_acks.push_back(segment);
        info($sformatf("handover of connection %0d deferred", conn.index));
        return;
      end
      hand_over(conn, segment);
      return;
    end
    frames_ignored++;
    info({"ring frame ignored: ", segment.summary()}, 2);
  endtask

  // Write the configuration, insert the connection and open it. Login follows on the offloaded
  // connection, so digests are off and the session entry is not valid yet.
  task hand_over(cw_top_fw_conn conn, cw_tb_segment ack);
    conn_cfg_t cfg = '0;
    conn_table_status_e result;
    cw_tb_segment syn = conn.syn;
    cw_top_fw_session session = session_entry(conn.session);
    cw_top_fw_policy target = policy_of(conn.session);
    if (session.slots_taken >= ConnPerSess)
      fail($sformatf("session %0d has no connection slot left for connection %0d", conn.session,
                     conn.index));
    conn.slot = session.slots_taken++;
    conn.stat_sn = rng.next32();
    cfg.iss = conn.iss;
    cfg.irs = conn.irs;
    cfg.peer_window = ack.window;
    cfg.peer_ts_recent = ack.has_timestamp ? ack.ts_val : syn.ts_val;
    cfg.stat_sn = conn.stat_sn;
    cfg.cid = 0;
    cfg.initiator_max_recv_dsl = 24'd8192;
    cfg.target_max_recv_dsl = 24'(target.max_recv_data_segment_length);
    cfg.datain_segment_len = 21'd8192;
    cfg.header_digest = 0;
    cfg.data_digest = 0;
    cfg.tx_ring_shift = 8'(layout.tx_ring_shift);
    cfg.mss = 16'(conn.peer_mss < conn.own_mss ? conn.peer_mss : conn.own_mss);
    cfg.snd_wscale = syn.has_wscale ? 4'(syn.wscale > 14 ? 14 : syn.wscale) : 4'd0;
    cfg.rcv_wscale = syn.has_wscale ? 4'(target.wscale) : 4'd0;
    cfg.ts_enabled = syn.has_timestamp;
    cfg.sack_enabled = syn.sack_permitted;
    cfg.keepalive_enabled = keepalive;
    cfg.ipv6 = syn.ipv6;
    cfg.vlan_present = syn.has_vlan;
    cfg.vlan_tci = syn.vlan_tci;
    cfg.hop_limit = 8'd64;
    cfg.local_mac = local_mac;
    cfg.remote_mac = syn.src_mac;
    cfg.local_ip = syn.dst_ip;
    cfg.remote_ip = syn.src_ip;
    cfg.local_port = syn.dst_port;
    cfg.remote_port = syn.src_port;
    cfg.session = sess_t'(conn.session);
    cfg.conn_slot = 2'(conn.slot);
    cfg.valid = 1;
    ctx_write(TABLE_CONN_CFG, conn.index, 1024'(cfg), ConnCfgWidth);
    conn.cfg = cfg;

    // Table insert and open
    table_command(CTAB_INSERT, conn.index, result);
    if (result != CTAB_OK)
      fail($sformatf("connection table insert of %0d answered %s", conn.index, result.name()));
    conn_command(CONN_OPEN, conn.index);
    conn.handed_over = 1;
    info($sformatf(
         "connection %0d (port %0d) handed over, session %0d slot %0d, iss %0d, irs %0d, first StatSN %0d",
         conn.index,
         syn.src_port,
         conn.session,
         conn.slot,
         conn.iss,
         conn.irs,
         conn.stat_sn
         ));
  endtask

  // A frame the block wrote into the next ring slot, with its record
  task handle_unmatched(exception_record_t record);
    bit [31:0] tail;
    int unsigned slot = fw_rx_head & ((1 << layout.fw_rx_ring_shift) - 1);
    bit [39:0] address = layout.fw_rx_ring_base + (40'(slot) << cw_top_regs::FwRxSlotShift);
    bit [39:0] ring_mask = (40'd1 << (layout.fw_rx_ring_shift + cw_top_regs::FwRxSlotShift)) - 1;
    int unsigned length = record.data_len;
    int unsigned stored;
    bytes_t frame;
    bytes_t head;
    apb.read(RegFwRxTail, tail);
    if (16'(tail) == fw_rx_head)
      fail($sformatf("unmatched-frame record while the ring tail %0d equals the head", tail[15:0]));
    // A frame taken before the ring base was written lands at the reset base, so only the slot
    // offset is checked
    if ((record.data_addr & ring_mask) != (address & ring_mask))
      fail($sformatf(
           "unmatched-frame record names 0x%010x, slot %0d is at 0x%010x",
           record.data_addr,
           slot,
           address
           ));
    if (record.data_addr != address) begin
      early_ring_frames++;
      info($sformatf("ring frame at 0x%010x, written before the ring base", record.data_addr));
      address = record.data_addr;
    end
    if (length < 14 || length > MaxFrameBytes)
      fail($sformatf("unmatched-frame record with a length of %0d", length));
    stored = length > cw_top_regs::FwRxSlotBytes ? cw_top_regs::FwRxSlotBytes : length;
    frame  = dram.read_bytes(address, stored);
    head   = cw_top_bytes::from_bits(1024'(record.bhs), BhsBytes);
    for (int unsigned i = 0; i < BhsBytes && i < stored; i++)
      if (head[i] != frame[i])
        fail($sformatf(
             "byte %0d of the unmatched-frame record is 0x%02x, slot %0d holds 0x%02x",
             i,
             head[i],
             slot,
             frame[i]
             ));
    fw_rx_head++;
    apb.write(RegFwRxHead, {16'h0, fw_rx_head});
    if (stored < length) begin
      frames_seen++;
      frames_ignored++;
      info($sformatf("ring frame of %0d bytes cut at %0d", length, stored), 2);
      return;
    end
    handle_frame(frame);
  endtask

  //--------------------------------------------------------------------------------------------
  // Login

  local function int unsigned choose_segment_length(int unsigned mrdsl, int unsigned mbl);
    int unsigned limit = mrdsl < mbl ? mrdsl : mbl;
    for (int unsigned length = limit; length >= 512; length--)
    if (mbl % length == 0 && length % 4 == 0) return length;
    return 512;
  endfunction

  local function int unsigned number(string value);
    return value.atoi();
  endfunction

  // Header and data of a request, from its login slot or the end of its task buffer
  task read_request(exception_record_t record, output cw_tb_iscsi_pdu request, output bytes_t data);
    bit [39:0] area = layout.control_base + (40'(record.conn) << cw_top_regs::ControlConnShift);
    bit [39:0] buffer = layout.task_buffer(int'(record.task_index));
    bit [39:0] header_address;
    bit [39:0] data_address;
    bit [23:0] flags = 24'(record.reserved);
    bytes_t header = cw_top_bytes::from_bits(1024'(record.bhs), BhsBytes);
    request = new();
    if (flags[cw_top_regs::RecordWriteErrorBit])
      fail($sformatf("%s record with the write-error flag", record.kind.name()));

    // An immediate request without data brings its header in the record and holds no entry
    if (record.kind != EXC_LOGIN && flags[cw_top_regs::RecordNoEntryBit]) begin
      request.bhs = header;
      if (flags[cw_top_regs::RecordHeaderInDramBit] || record.task_index != 0 ||
          record.data_len != 0 || request.data_length() != 0 || !request.bhs[0][6])
        fail($sformatf(
             "%s record without an entry has flags 0x%06x, task %0d, data length %0d, header %s",
             record.kind.name(),
             flags,
             record.task_index,
             record.data_len,
             request.bhs[0][6] ? "immediate" : "not immediate"
             ));
      data.delete();
      foreach (listeners[i]) listeners[i].request(record, request);
      return;
    end
    if (flags[cw_top_regs::RecordNoEntryBit] != (record.kind == EXC_LOGIN))
      fail($sformatf("%s record with the no-entry flag %0d", record.kind.name(),
                     flags[cw_top_regs::RecordNoEntryBit]));
    if (!flags[cw_top_regs::RecordHeaderInDramBit])
      fail($sformatf("%s record without the header-in-DRAM flag", record.kind.name()));
    if (flags[cw_top_regs::RecordHeaderErrorBit])
      fail($sformatf("%s record with the header read error flag", record.kind.name()));

    // The header in the record must be the one in the request's header record
    if (record.kind == EXC_LOGIN) begin
      header_address = area;
      data_address = area + 40'(cw_top_regs::LoginDataOffset);
    end else begin
      header_address = buffer + (40'd1 << layout.task_buffer_shift) -
          40'(cw_top_regs::HeaderRecordBytes);
      data_address = buffer;
    end
    if (dram.read_bytes(header_address, BhsBytes) != header)
      fail($sformatf(
           "%s record of connection %0d task %0d carries a header that its header record at 0x%010x does not hold",
           record.kind.name(),
           record.conn,
           record.task_index,
           header_address
           ));
    request.bhs = header;
    if (request.data_length() != record.data_len)
      fail($sformatf(
           "%s record data length %0d, DataSegmentLength %0d",
           record.kind.name(),
           record.data_len,
           request.data_length()
           ));
    if (record.data_len != 0 && record.data_addr != data_address)
      fail($sformatf(
           "%s record data at 0x%010x, expected 0x%010x",
           record.kind.name(),
           record.data_addr,
           data_address
           ));
    data = dram.read_bytes(record.data_addr, record.data_len);
    foreach (listeners[i]) listeners[i].request(record, request);
  endtask

  task handle_login(exception_record_t record);
    cw_top_fw_conn conn;
    cw_tb_iscsi_pdu request;
    cw_tb_iscsi_pdu response = new(OP_LOGIN_RSP);
    bytes_t text;
    string keys[string];
    string order[$];
    string answer[$];
    bit [1:0] stage;
    bit [1:0] next_stage;
    bit transit;
    bit final_response;
    bit [15:0] request_tsih;
    cw_top_fw_policy target;
    cw_top_fw_session session;

    if (!conns.exists(record.conn)) fail($sformatf("login on unknown connection %0d", record.conn));
    conn = conns[record.conn];
    target = policy_of(conn.session);
    session = session_entry(conn.session);
    read_request(record, request, text);
    if (request.opcode() != OP_LOGIN_REQ)
      fail($sformatf("EXC_LOGIN record holds opcode 0x%02x", request.opcode()));
    cw_tb_iscsi_pdu::decode_keys(text, keys, order);
    transit = request.bhs[1][7];
    stage = request.bhs[1][3:2];
    next_stage = request.bhs[1][1:0];
    final_response = transit && next_stage == 3;
    conn.isid = {
      request.bhs[8],
      request.bhs[9],
      request.bhs[10],
      request.bhs[11],
      request.bhs[12],
      request.bhs[13]
    };
    conn.cid = {request.bhs[20], request.bhs[21]};
    conn.login_cmd_sn = request.word(24);
    if (!conn.login_seen) conn.login_exp_stat_sn = request.word(28);
    conn.login_seen = 1;
    request_tsih = {request.bhs[14], request.bhs[15]};

    // A nonzero TSIH adds the connection to the session it names (RFC 7143, section 6.3)
    if (request_tsih != 0) begin
      if (!session.started || request_tsih != session.tsih || conn.isid != session.isid)
        fail($sformatf(
             "connection %0d joins TSIH %0d ISID 0x%012x, session %0d has TSIH %0d ISID 0x%012x",
             conn.index,
             request_tsih,
             conn.isid,
             conn.session,
             session.tsih,
             session.isid
             ));
      conn.tsih = request_tsih;
    end else if (session.started)
      fail($sformatf("leading login on connection %0d for session %0d, which is in use", conn.index,
                     conn.session));

    // The CID of a connection of the session reinstates it (RFC 7143, section 6.3.4), so the old
    // connection must be down before the new one logs in
    if (request_tsih != 0)
      foreach (conns[i]) begin
        cw_top_fw_conn old = conns[i];
        if (i == conn.index || old.session != conn.session || !old.logged_in || old.replaced ||
            old.cid != conn.cid)
          continue;
        if (!old.down) drop_connection(old.index, 1);
        old.replaced = 1;
        conn.reinstates = 1;
        conn.old_index = old.index;
        conn.stat_sn = request.word(28);
        reinstated++;
        info($sformatf("connection %0d reinstates connection %0d (CID %0d)", conn.index, old.index,
                       conn.cid));
      end
    logins++;
    info($sformatf(
         "login request on connection %0d, stage %0d to %0d, %0d key bytes",
         conn.index,
         stage,
         next_stage,
         text.size()
         ));

    // Answer each key offered
    foreach (order[i]) begin
      string key = order[i];
      string value = keys[key];
      case (key)
        "AuthMethod": answer.push_back("AuthMethod=None");
        "HeaderDigest", "DataDigest": begin
          // Take the initiator's first choice when firmware wants digests
          bit choose = value.substr(0, 5) == "CRC32C" && (target.digests || value == "CRC32C");
          answer.push_back({key, "=", choose ? "CRC32C" : "None"});
          if (key == "HeaderDigest") conn.header_digest = choose;
          else conn.data_digest = choose;
        end
        "MaxRecvDataSegmentLength": conn.initiator_mrdsl = number(value);
        "MaxConnections": begin
          int unsigned result = number(
              value
          ) < target.max_connections ? number(
              value
          ) : target.max_connections;
          answer.push_back($sformatf("%s=%0d", key, result));
        end
        "InitialR2T": begin
          conn.initial_r2t = value == "Yes" || target.initial_r2t;
          answer.push_back({key, "=", conn.initial_r2t ? "Yes" : "No"});
        end
        "ImmediateData": begin
          conn.immediate_data = value == "Yes" && target.immediate_data;
          answer.push_back({key, "=", conn.immediate_data ? "Yes" : "No"});
        end
        "MaxBurstLength": begin
          conn.max_burst_length = number(value) < target.max_burst_length ? number(value) :
              target.max_burst_length;
          answer.push_back($sformatf("%s=%0d", key, conn.max_burst_length));
        end
        "FirstBurstLength": begin
          conn.first_burst_length = number(value) < target.first_burst_length ? number(value) :
              target.first_burst_length;
          answer.push_back("FirstBurstLength");
        end
        "DefaultTime2Wait": begin
          conn.default_time2wait = number(value);
          answer.push_back({key, "=", value});
        end
        "DefaultTime2Retain": begin
          conn.default_time2retain = number(value);
          answer.push_back({key, "=", value});
        end
        "MaxOutstandingR2T": begin
          conn.max_outstanding_r2t = number(value) < target.max_outstanding_r2t ? number(value) :
              target.max_outstanding_r2t;
          answer.push_back($sformatf("%s=%0d", key, conn.max_outstanding_r2t));
        end
        "DataPDUInOrder": begin
          conn.data_pdu_in_order = value == "Yes" || target.data_pdu_in_order;
          answer.push_back({key, "=", conn.data_pdu_in_order ? "Yes" : "No"});
        end
        "DataSequenceInOrder": begin
          conn.data_sequence_in_order = value == "Yes" || target.data_sequence_in_order;
          answer.push_back({key, "=", conn.data_sequence_in_order ? "Yes" : "No"});
        end
        "ErrorRecoveryLevel": begin
          conn.error_recovery_level = number(value) < target.error_recovery_level ? number(value) :
              target.error_recovery_level;
          answer.push_back($sformatf("%s=%0d", key, conn.error_recovery_level));
        end
        default: ;
      endcase
    end
    if (stage == 0) answer.push_back("TargetPortalGroupTag=1");
    if (stage == 1)
      answer.push_back($sformatf("MaxRecvDataSegmentLength=%0d", target.max_recv_data_segment_length
                       ));
    // FirstBurstLength never exceeds MaxBurstLength (RFC 7143, section 13.14)
    if (conn.first_burst_length > conn.max_burst_length)
      conn.first_burst_length = conn.max_burst_length;
    foreach (answer[i])
      if (answer[i] == "FirstBurstLength")
        answer[i] = $sformatf("FirstBurstLength=%0d", conn.first_burst_length);

    // Response header, numbered by firmware during login
    if (final_response && conn.tsih == 0) conn.tsih = 16'(conn.session + 1);
    response.bhs[1] = {transit, 1'b0, 2'b00, stage, transit ? next_stage : 2'b00};
    for (int i = 0; i < 6; i++) response.bhs[8+i] = request.bhs[8+i];
    response.bhs[14] = final_response ? conn.tsih[15:8] : request_tsih[15:8];
    response.bhs[15] = final_response ? conn.tsih[7:0] : request_tsih[7:0];
    response.set_word(16, request.itt());
    response.set_word(24, conn.stat_sn);
    // Open no window before the final response, because MaxCmdSN never moves back and the block
    // decides the window only when the session starts
    response.set_word(28, conn.login_cmd_sn);
    response.set_word(32, conn.login_cmd_sn - 1);
    response.data = cw_tb_iscsi_pdu::encode_keys(answer);

    // The negotiated values take effect before the final response leaves, which advertises the
    // window the block has opened for the session
    if (final_response) begin
      bit [31:0] exp_cmd_sn;
      bit [31:0] max_cmd_sn;
      if (login_hook != null) login_hook.before_update(conn);
      write_negotiated(conn, conn.stat_sn + 1);
      conn_command(CONN_UPDATE, conn.index);
      read_window(conn.session, conn.tsih, exp_cmd_sn, max_cmd_sn);
      response.set_word(28, exp_cmd_sn);
      response.set_word(32, max_cmd_sn);
    end
    send_pdu(conn.index, response, 0, 0, 0);
    conn.stat_sn++;

    // Free the waiting tasks whose status the new login acknowledges
    if (final_response && conn.reinstates && session.error_recovery_level == 2)
      erl_command(3'(RECOVER_STATUS_ACK), conn.old_index, 0, 0, conn.login_exp_stat_sn);
    if (final_response) begin
      conn.logged_in = 1;
      conn.ready = 1;
      info($sformatf(
           "connection %0d logged in: digests %0d/%0d, ERL %0d, S %0d, CmdSN %0d, next StatSN %0d",
           conn.index,
           conn.header_digest,
           conn.data_digest,
           conn.error_recovery_level,
           conn.datain_segment_len,
           conn.login_cmd_sn,
           conn.stat_sn
           ));
    end
  endtask

  // Read the session's sequence state until the session runs under the TSIH just written
  task read_window(int unsigned session, bit [15:0] tsih, output bit [31:0] exp_cmd_sn,
                   output bit [31:0] max_cmd_sn);
    bit [1023:0] raw;
    sess_seq_t seq;
    for (int unsigned attempt = 0; attempt < 100; attempt++) begin
      ctx_read(TABLE_SESS_SEQ, session, raw, SessSeqWidth);
      seq = sess_seq_t'(raw[SessSeqWidth-1:0]);
      if (seq.valid && seq.tsih == tsih) begin
        exp_cmd_sn = seq.exp_cmd_sn;
        max_cmd_sn = seq.max_cmd_sn;
        return;
      end
    end
    fail($sformatf("session %0d does not run under TSIH %0d after its configuration", session, tsih));
  endtask

  // Session entry and the negotiated connection fields, read back first as a check of the
  // context window
  task write_negotiated(cw_top_fw_conn conn, bit [31:0] next_stat_sn);
    bit [1023:0] raw;
    conn_cfg_t cfg;
    sess_cfg_t sess = '0;
    cw_top_fw_policy target = policy_of(conn.session);
    cw_top_fw_session session = session_entry(conn.session);

    // The leading login sets the session-wide values, a later connection takes them over
    if (!session.started) begin
      session.started = 1;
      session.isid = conn.isid;
      session.tsih = conn.tsih;
      session.initial_cmd_sn = conn.login_cmd_sn;
      session.max_burst_length = conn.max_burst_length;
      session.first_burst_length = conn.first_burst_length;
      session.initial_r2t = conn.initial_r2t;
      session.immediate_data = conn.immediate_data;
      session.max_outstanding_r2t = conn.max_outstanding_r2t;
      session.error_recovery_level = conn.error_recovery_level;
      session.data_pdu_in_order = conn.data_pdu_in_order;
      session.data_sequence_in_order = conn.data_sequence_in_order;
      session.retain_seconds = conn.error_recovery_level == 2 ?
          conn.default_time2wait + conn.default_time2retain : 0;
      session.quota = target.quota;
    end else begin
      conn.max_burst_length = session.max_burst_length;
      conn.first_burst_length = session.first_burst_length;
      conn.initial_r2t = session.initial_r2t;
      conn.immediate_data = session.immediate_data;
      conn.max_outstanding_r2t = session.max_outstanding_r2t;
      conn.error_recovery_level = session.error_recovery_level;
      conn.data_pdu_in_order = session.data_pdu_in_order;
      conn.data_sequence_in_order = session.data_sequence_in_order;
    end
    session.conn_valid[conn.slot] = 1;
    session.conn_index[conn.slot] = conn.index;
    conn.datain_segment_len = choose_segment_length(conn.initiator_mrdsl, conn.max_burst_length);
    if (datain_segment_lengths.size() > 0)
      conn.datain_segment_len = datain_segment_lengths.pop_front();
    ctx_read(TABLE_CONN_CFG, conn.index, raw, ConnCfgWidth);
    cfg = conn_cfg_t'(raw[ConnCfgWidth-1:0]);
    if (cfg != conn.cfg)
      fail(
          $sformatf(
          "connection %0d configuration read back as %0h, written as %0h", conn.index, cfg, conn.cfg
          ));
    cfg.cid = conn.cid;
    cfg.initiator_max_recv_dsl = 24'(conn.initiator_mrdsl);
    cfg.target_max_recv_dsl = 24'(target.max_recv_data_segment_length);
    cfg.datain_segment_len = 21'(conn.datain_segment_len);
    cfg.header_digest = conn.header_digest;
    cfg.data_digest = conn.data_digest;
    cfg.stat_sn = next_stat_sn;
    ctx_write(TABLE_CONN_CFG, conn.index, 1024'(cfg), ConnCfgWidth);
    conn.cfg = cfg;
    sess.isid = session.isid;
    sess.tsih = session.tsih;
    sess.erl = 2'(session.error_recovery_level);
    sess.initial_r2t = session.initial_r2t;
    sess.immediate_data = session.immediate_data;
    sess.data_pdu_in_order = session.data_pdu_in_order;
    sess.data_sequence_in_order = session.data_sequence_in_order;
    sess.first_burst_len = 24'(session.first_burst_length);
    sess.max_burst_len = 24'(session.max_burst_length);
    sess.max_outstanding_r2t = 16'(session.max_outstanding_r2t);
    sess.quota = 9'(session.quota);
    sess.conn_valid = session.conn_valid;
    for (int slot = 0; slot < ConnPerSess; slot++)
    sess.conn_index[slot] = conn_t'(session.conn_index[slot]);
    sess.initial_cmd_sn = session.initial_cmd_sn;
    sess.valid = 1;
    sess.retain_seconds = 16'(session.retain_seconds);
    ctx_write(TABLE_SESS_CFG, conn.session, 1024'(sess), SessCfgWidth);
    ctx_read(TABLE_SESS_CFG, conn.session, raw, SessCfgWidth);
    if (sess_cfg_t'(raw[SessCfgWidth-1:0]) != sess)
      fail($sformatf("session %0d configuration read back other than written", conn.session));
  endtask

  //--------------------------------------------------------------------------------------------
  // Other requests

  task handle_text(exception_record_t record);
    cw_tb_iscsi_pdu request;
    cw_tb_iscsi_pdu response = new(OP_TEXT_RSP);
    bytes_t text;
    string answer[$];
    read_request(record, request, text);
    answer.push_back("TargetName=iqn.2000-01.com.example:target");
    answer.push_back("TargetAddress=192.0.2.1:3260,1");
    response.set_final(1);
    response.set_word(16, request.itt());
    response.set_word(20, ISCSI_RESERVED_TAG);
    response.data = cw_tb_iscsi_pdu::encode_keys(answer);
    send_pdu(record.conn, response, 1, 1, 1);
    complete_request(record);
  endtask

  // Complete the entry of a request, unless it came without one
  task complete_request(exception_record_t record);
    bit [23:0] flags = 24'(record.reserved);
    if (!flags[cw_top_regs::RecordNoEntryBit]) complete_task(record.task_index, ScsiGood);
  endtask

  task handle_logout(exception_record_t record);
    cw_tb_iscsi_pdu request;
    cw_tb_iscsi_pdu response = new(OP_LOGOUT_RSP);
    bytes_t text;
    read_request(record, request, text);
    response.set_final(1);
    response.set_word(16, request.itt());
    send_pdu(record.conn, response, 1, 1, 1);
    complete_request(record);
  endtask

  task handle_tmf(exception_record_t record);
    cw_tb_iscsi_pdu request;
    cw_tb_iscsi_pdu response = new(OP_TMF_RSP);
    bytes_t text;
    bit [7:0] answer = TmfComplete;
    int task_index = -1;
    task_cmd_t entry;
    read_request(record, request, text);
    if (request.bhs[1][6:0] == TmfTaskReassign) check_reassign(record, request, answer, task_index,
                                                               entry);
    response.set_final(1);
    response.bhs[2] = answer;
    response.set_word(16, request.itt());

    // The response leaves before anything the reassigned task sends
    if (task_index >= 0) begin
      bit [31:0] sent_before;
      apb.read(cw_fw_pkg::RegFwPduSent, sent_before);
      send_pdu(record.conn, response, 1, 1, 1);
      wait_pdu_sent(sent_before[15:0] + 16'd1);
      erl_command(3'(RECOVER_REASSIGN), entry.conn, record.conn, task_index, request.word(36));
      reassigned++;
    end else send_pdu(record.conn, response, 1, 1, 1);
    complete_request(record);
  endtask

  // Wait until RegFwPduSent has reached a count, in serial arithmetic
  task wait_pdu_sent(bit [15:0] count, int unsigned timeout = 200000);
    bit [31:0] value;
    for (int unsigned polls = 0;; polls++) begin
      apb.read(cw_fw_pkg::RegFwPduSent, value);
      if (16'(value[15:0] - count) < 16'h8000) return;
      if (polls > timeout)
        fail($sformatf("RegFwPduSent at %0d, waited for %0d", value[15:0], count));
    end
  endtask

  //--------------------------------------------------------------------------------------------
  // Connection recovery

  // A command of kind 2 or 7 takes its argument from RegErlArg
  task erl_command(bit [2:0] kind, int unsigned conn, int unsigned new_conn = 0,
                   int unsigned task_index = 0, bit [31:0] argument = 0);
    bit [31:0] value = (32'(task_index) << cw_fw_pkg::ErlCmdTaskShift) |
        (32'(new_conn) << cw_fw_pkg::ErlCmdNewConnShift) |
        (32'(conn) << cw_fw_pkg::ErlCmdConnShift) | 32'(kind);
    if (kind == 3'(RECOVER_REASSIGN) || kind == 3'(RECOVER_STATUS_ACK)) begin
      apb.write(cw_fw_pkg::RegErlArg, argument);
    end
    apb.write_retry(cw_fw_pkg::RegErlCmd, value);
    erl_commands++;
    info($sformatf("RegErlCmd kind %0d, connection %0d, new connection %0d, task %0d, argument %0d",
                   kind, conn, new_conn, task_index, argument));
  endtask

  // Drop a connection and wait until its down event has been handled. Inside the firmware loop
  // the events are served here, because nothing else serves them meanwhile.
  task drop_connection(int unsigned conn, bit serve_events = 0,
                       longint unsigned timeout = 400000);
    erl_command(3'(RECOVER_CONN_DOWN), conn);
    for (longint unsigned waited = 0; !(conns.exists(conn) && conns[conn].down); waited++) begin
      if (waited > timeout)
        fail($sformatf("connection %0d not reported down within %0d cycles of its drop", conn,
                       timeout));
      if (serve_events && waited % poll_interval == 0) service_events();
      @(posedge apb.vif.clk);
    end
  endtask

  // Find the task entry of a session's ITT through the context window
  task find_task(int unsigned session, bit [31:0] itt, output int task_index,
                 output task_cmd_t entry);
    bit [1023:0] raw;
    task_index = -1;
    for (int unsigned index = 0; index < TaskCount; index++) begin
      task_cmd_t candidate;
      ctx_read(TABLE_TASK_CMD, index, raw, TaskCmdWidth);
      candidate = task_cmd_t'(raw[TaskCmdWidth-1:0]);
      if (candidate.state != TASK_FREE && candidate.kind != KIND_TOKEN &&
          int'(candidate.session) == session && candidate.itt == itt) begin
        task_index = index;
        entry = candidate;
        return;
      end
    end
  endtask

  // TASK REASSIGN moves a task of a connection that is down to the connection of the request
  // (RFC 7143, section 7.2.2). The task index is left at -1 when the request is refused.
  task check_reassign(exception_record_t record, cw_tb_iscsi_pdu request, output bit [7:0] answer,
                      output int task_index, output task_cmd_t entry);
    bit [31:0] itt = request.word(20);
    cw_top_fw_session session = session_entry(record.session);
    int found;
    task_index = -1;
    if (session.error_recovery_level < 2) begin
      answer = TmfReassignUnsupported;
      info($sformatf("TASK REASSIGN of ITT 0x%08x at ERL %0d refused", itt,
                     session.error_recovery_level));
      return;
    end
    find_task(record.session, itt, found, entry);
    if (found < 0) begin
      answer = TmfNoTask;
      info($sformatf("TASK REASSIGN of ITT 0x%08x: no such task", itt));
      return;
    end
    if (!entry.waiting) begin
      bit up = !conns.exists(entry.conn) || !conns[entry.conn].down;
      answer = up ? TmfStillAllegiant : TmfNoTask;
      info($sformatf("TASK REASSIGN of ITT 0x%08x: task %0d not waiting, connection %0d %s", itt,
                     found, entry.conn, up ? "up" : "down"));
      return;
    end
    task_index = found;
    answer = TmfComplete;
    info($sformatf("task %0d (ITT 0x%08x, %s) to be reassigned from connection %0d to %0d, ExpDataSN %0d",
                   task_index, itt, entry.state.name(), entry.conn, record.conn, request.word(36)));
  endtask

  // Commands off the fast path end with CHECK CONDITION
  task handle_scsi(exception_record_t record);
    complete_task(record.task_index, ScsiCheckCondition);
  endtask

  // Exception records waiting in the block's queue
  task queued_exceptions(output int unsigned count);
    bit [31:0] status;
    apb.read(RegExqStatus, status);
    count = cw_top_regs::queue_count(status);
  endtask

  // Take the fields of a record from their places in the interface's word layout
  function exception_record_t decode_record(bit [511:0] raw);
    exception_record_t record = '0;
    record.kind = exception_kind_e'(raw[7:0]);
    record.conn = raw[15:8];
    record.session = raw[23:16];
    record.task_index = raw[31:24];
    record.reserved = raw[55:32];
    record.data_addr = raw[95:56];
    record.data_len = raw[127:96];
    record.bhs = raw[511:128];
    return record;
  endfunction

  task service_exceptions();
    bit [31:0] status;
    bit [511:0] raw;
    bit [31:0] value;
    exception_record_t record;
    if (hold_exceptions) return;
    forever begin
      apb.read(RegExqStatus, status);
      if (cw_top_regs::queue_count(status) == 0) return;
      for (int word = 0; word < 16; word++) begin
        apb.read(16'(RegExqData + 4 * word), value);
        raw[32*word+:32] = value;
      end
      apb.write(RegExqPop, 32'h1);
      record = decode_record(raw);
      records.push_back(record);
      exceptions++;
      info($sformatf("exception %s on connection %0d", record.kind.name(), record.conn), 2);
      case (record.kind)
        EXC_UNMATCHED: handle_unmatched(record);
        EXC_LOGIN: handle_login(record);
        EXC_TEXT: handle_text(record);
        EXC_LOGOUT: handle_logout(record);
        EXC_TMF: handle_tmf(record);
        EXC_SCSI_CMD: handle_scsi(record);
        default:
        note_unexpected(
            $sformatf(
            "exception %s (0x%02x) on connection %0d", record.kind.name(), record.kind, record.conn
            ));
      endcase
    end
  endtask

  // A peer FIN is answered with our own. A connection that went down is closed and leaves the
  // lookup table.
  task service_events();
    bit [31:0] status;
    conn_event_t event_value;
    conn_table_status_e result;
    if (hold_events) return;
    forever begin
      apb.read(RegEvqStatus, status);
      if (cw_top_regs::queue_count(status) == 0) return;
      event_value = cw_top_regs::event_head(status);
      apb.write(RegEvqPop, 32'h1);
      events.push_back(event_value);
      info($sformatf("event %s on connection %0d", event_value.kind.name(), event_value.conn));
      if (conns.exists(event_value.conn))
        conns[event_value.conn].events.push_back(event_value.kind);
      case (event_value.kind)
        EVT_PEER_FIN: conn_command(CONN_FIN, event_value.conn);
        EVT_PEER_RST, EVT_RETX_LIMIT, EVT_KEEPALIVE, EVT_HEADER_DIGEST, EVT_DROPPED: begin
          if (conns.exists(event_value.conn)) conns[event_value.conn].down = 1;
          conn_command(CONN_CLOSE, event_value.conn);
          table_command(CTAB_DELETE, event_value.conn, result);
          if (result != CTAB_OK)
            fail($sformatf(
                 "table delete of connection %0d after %s answered %s",
                 event_value.conn,
                 event_value.kind.name(),
                 result.name()
                 ));
        end
        default: ;
      endcase
    end
  endtask

  //--------------------------------------------------------------------------------------------
  // Main loop

  task service();
    bit [31:0] irq_status;
    service_exceptions();
    service_events();
    apb.read(RegIrqStatus, irq_status);
    if (irq_status != 0) apb.write(RegIrqStatus, irq_status);
  endtask

  // Wake on the interrupt or every poll interval
  task run();
    forever begin
      for (int unsigned waited = 0; waited < poll_interval && !apb.vif.irq; waited++)
      @(posedge apb.vif.clk);
      if (!running || !apb.vif.rst_n) begin
        @(posedge apb.vif.clk);
        continue;
      end
      service();
    end
  endtask

  task wait_ready(int unsigned conn_index, longint unsigned timeout = 4000000);
    for (
        longint unsigned waited = 0;
        !(conns.exists(conn_index) && conns[conn_index].ready);
        waited++
    ) begin
      if (waited > timeout)
        fail($sformatf(
             "connection %0d not logged in and configured within %0d cycles", conn_index, timeout));
      @(posedge apb.vif.clk);
    end
  endtask

  // The connection index firmware gave the initiator port, once handed over
  task wait_port_handed_over(int unsigned port, output int unsigned conn_index,
                             input longint unsigned timeout = 400000);
    for (longint unsigned waited = 0; ; waited++) begin
      if (index_of_port.exists(port) && conns[index_of_port[port]].handed_over) break;
      if (waited > timeout)
        fail($sformatf(
             "connection from port %0d not handed over within %0d cycles (%0d ring frames seen)",
             port,
             timeout,
             frames_seen
             ));
      @(posedge apb.vif.clk);
    end
    conn_index = index_of_port[port];
  endtask

  task wait_handed_over(int unsigned conn_index, longint unsigned timeout = 400000);
    for (
        longint unsigned waited = 0;
        !(conns.exists(conn_index) && conns[conn_index].handed_over);
        waited++
    ) begin
      if (waited > timeout)
        fail($sformatf(
             "connection %0d not handed over within %0d cycles (%0d ring frames seen)",
             conn_index,
             timeout,
             frames_seen
             ));
      @(posedge apb.vif.clk);
    end
  endtask
endclass
