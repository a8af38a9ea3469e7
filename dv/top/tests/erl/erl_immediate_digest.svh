// Data digest errors of immediate WRITEs

// Follows one WRITE: spoils the data digest of the first Data-Out that answers a chosen R2TSN,
// tells the digest check so the model expects the error, and notes the R2Ts, Rejects and
// response of the task with their cycles
class immediate_digest_watch extends cw_tb_iscsi_observer;
  cw_tb_tcp_conn tcp;
  cw_top_digest_check digests;
  string conn_name;
  bit [31:0] itt;
  int unsigned spoil_r2t;

  // Command PDU as sent
  bit command_seen;
  bit command_immediate;
  bit [31:0] command_cmd_sn;
  int unsigned command_data;

  // R2Ts by R2TSN, first transmission only
  int unsigned r2t_offsets[$];
  int unsigned r2t_lengths[$];
  bit [31:0] r2t_tags[$];
  longint unsigned r2t_cycles[$];
  int unsigned r2ts_after_reject;

  // The spoiled Data-Out
  bit spoiled;
  int unsigned spoiled_offset;
  int unsigned spoiled_length;
  longint unsigned spoiled_cycle;

  cw_tb_iscsi_pdu rejects[$];
  longint unsigned reject_cycle;
  longint unsigned response_cycle;

  virtual function void sent(string connection, cw_tb_iscsi_pdu pdu);
    ttt_t tag;
    int unsigned last;
    if (connection != conn_name || pdu.itt() != itt) return;
    if (pdu.opcode() == ISCSI_SCSI_CMD && !command_seen) begin
      command_seen = 1;
      command_immediate = pdu.immediate();
      command_cmd_sn = pdu.word(24);
      command_data = pdu.data.size();
      return;
    end
    if (pdu.opcode() != ISCSI_DATA_OUT || spoiled || spoil_r2t >= r2t_tags.size() ||
        pdu.ttt() != r2t_tags[spoil_r2t] || pdu.buffer_offset() != r2t_offsets[spoil_r2t])
      return;

    // Flip the last digest byte, which is the tail of the send buffer
    last = tcp.snd_buf.size() - 1;
    tcp.snd_buf[last] = tcp.snd_buf[last] ^ 8'h01;
    tag = ttt_t'(pdu.ttt());
    digests.placement.relaxed[int'(tag.task_index)] = 1;
    digests.poisoned[itt] = 1;
    digests.injected++;
    spoiled = 1;
    spoiled_offset = pdu.buffer_offset();
    spoiled_length = pdu.data.size();
    spoiled_cycle = cw_tb_time::cycle;
    cw_tb_report::info("immediate_digest", {"data digest flipped in ", pdu.summary()});
  endfunction

  virtual function void received(string connection, cw_tb_iscsi_pdu pdu);
    if (connection != conn_name) return;
    if (pdu.opcode() == ISCSI_R2T && pdu.itt() == itt) begin
      if (rejects.size() > 0) r2ts_after_reject++;
      if (pdu.data_sn() == r2t_tags.size()) begin
        r2t_offsets.push_back(pdu.buffer_offset());
        r2t_lengths.push_back(pdu.residual());
        r2t_tags.push_back(pdu.ttt());
        r2t_cycles.push_back(cw_tb_time::cycle);
      end
    end
    if (pdu.opcode() == ISCSI_REJECT && pdu.data.size() >= ISCSI_BHS_BYTES &&
        cw_tb_util::get32(pdu.data, 16) == itt) begin
      if (rejects.size() == 0) reject_cycle = cw_tb_time::cycle;
      rejects.push_back(pdu);
    end
    if (pdu.opcode() == ISCSI_SCSI_RSP && pdu.itt() == itt) response_cycle = cw_tb_time::cycle;
  endfunction

  function int unsigned task_index();
    ttt_t tag = ttt_t'(r2t_tags[0]);
    return int'(tag.task_index);
  endfunction
endclass

// Notes every backend submission of one WRITE's range ahead of the model's checks, so a run
// that fails on the entry still reports when it came
class immediate_digest_backend extends cw_top_backend_listener;
  bit [63:0] lba;
  int unsigned blocks;
  int unsigned entries;
  longint unsigned first_cycle;

  virtual function void submitted(cw_top_backend_command command);
    if (command.stale || command.entry.lba != lba || int'(command.entry.blocks) != blocks) return;
    if (entries == 0) first_cycle = cw_tb_time::cycle;
    entries++;
    $display("immediate_digest: backend %s entry for LBA %0d, %0d blocks, task %0d at cycle %0d",
             command.entry.opcode.name(), command.entry.lba, command.entry.blocks,
             command.entry.tag.task_index, cw_tb_time::cycle);
  endfunction
endclass

// Check the fixed-format sense data of the iSCSI protocol service CRC error
function automatic void immediate_expect_crc_sense(cw_tb_iscsi_task entry,
                                                   ref string problems[$]);
  if (entry.sense.size() < 14 || !(entry.sense[0][6:0] inside {7'h70, 7'h71})) begin
    small_note(problems, $sformatf("%0d bytes of sense data with response code 0x%02x, expected fixed format",
                                   entry.sense.size(),
                                   entry.sense.size() > 0 ? entry.sense[0][6:0] : 7'h00));
    return;
  end
  if (entry.sense[2][3:0] != 4'hb || entry.sense[12] != 8'h47 || entry.sense[13] != 8'h05)
    small_note(problems, $sformatf("sense key 0x%0x ASC/ASCQ 0x%02x/0x%02x, expected 0xb 0x47/0x05",
                                   entry.sense[2][3:0], entry.sense[12], entry.sense[13]));
endfunction

// An 8 KiB WRITE, with the I bit and CmdSN equal to ExpCmdSN unless +immediate_cmd=0, whose
// Data-Out for R2TSN +spoil_r2t fails its data digest. Level 0 ends the task with the CRC error
// and no backend entry, level 1 asks for the lost range with a recovery R2T. Later commands on the
// connection, two immediate WRITEs at once among them, must then run as usual.
task automatic scenario_immediate_digest();
  cw_top_env env;
  cw_tb_iscsi_params params;
  cw_top_link link;
  cw_tb_iscsi_erl erl;
  erl_watch watch;
  immediate_digest_watch target;
  immediate_digest_backend backend;
  cw_tb_iscsi_task entry;
  cw_tb_iscsi_task later[$];
  bytes_t data;
  bytes_t old_flash;
  bytes_t later_data[$];
  string problems[$];
  int unsigned length = 8192;
  int unsigned segment = 1024;
  int unsigned spoil_r2t = 4;
  int unsigned immediate_cmd = 1;
  int unsigned solicited_end;
  int unsigned bound;
  int unsigned blocks;
  int unsigned step;
  bit [31:0] exp_cmd_sn;
  bit [63:0] lba = 64'h9000;
  bit [63:0] later_lba;

  void'($value$plusargs("length=%d", length));
  void'($value$plusargs("segment=%d", segment));
  void'($value$plusargs("spoil_r2t=%d", spoil_r2t));
  void'($value$plusargs("immediate_cmd=%d", immediate_cmd));
  erl_start("erl_immediate_digest", env, params);
  env.policy.max_recv_data_segment_length = segment;
  erl_open(env, params, link, erl, watch);
  if (!link.conn.data_digest || !link.params.initial_r2t || link.conn.target_mrdsl != segment ||
      link.params.max_burst_length > segment || link.params.error_recovery_level > 1)
    $fatal(1, "%s: needs data digests, InitialR2T, ERL 0 or 1 and bursts of one Data-Out",
           env.name);
  $display("%s: ERL %0d, I bit %0d, ImmediateData %0d, MBL %0d, MaxOutstandingR2T %0d, segment %0d, %0d-byte WRITE, Data-Out of R2TSN %0d spoiled",
           env.name, link.params.error_recovery_level, immediate_cmd, link.params.immediate_data,
           link.params.max_burst_length, link.params.max_outstanding_r2t, segment, length,
           spoil_r2t);

  // Send the WRITE with the watch in place before its Command PDU leaves
  old_flash = env.backend.read_flash(env.layout.lun_namespace, lba, length);
  data = cw_top_env::pattern_data(length, 97);
  target = new();
  target.tcp = link.tcp;
  target.digests = env.digests;
  target.conn_name = link.conn.name;
  target.itt = link.session.next_itt;
  target.spoil_r2t = spoil_r2t;
  link.session.observers.push_back(target);
  backend = new();
  backend.lba = lba;
  blocks = length / link.session.block_size;
  backend.blocks = blocks;
  env.backend.listeners.push_front(backend);
  exp_cmd_sn = link.session.exp_cmd_sn;
  link.session.immediate_commands = immediate_cmd != 0;
  entry = link.session.write(link.conn, 0, lba, data);
  link.session.immediate_commands = 0;
  if (entry.itt != target.itt)
    $fatal(1, "%s: WRITE took ITT 0x%08x, expected 0x%08x", env.name, entry.itt, target.itt);
  if (!target.command_seen || target.command_immediate != (immediate_cmd != 0) ||
      target.command_cmd_sn != exp_cmd_sn)
    $fatal(1, "%s: Command PDU sent with I bit %0d and CmdSN %0d, expected %0d and ExpCmdSN %0d",
           env.name, target.command_immediate, target.command_cmd_sn, immediate_cmd != 0,
           exp_cmd_sn);
  erl_wait(env, erl, entry, 2000000, "WRITE with a spoiled Data-Out");
  $display("%s: %0d bytes immediate, %0d R2Ts, Data-Out at %0d spoiled at cycle %0d, %0d Rejects, response 0x%02x status 0x%02x at cycle %0d",
           env.name, target.command_data, entry.r2t_count, target.spoiled_offset,
           target.spoiled_cycle, target.rejects.size(), entry.response, entry.status,
           target.response_cycle);

  // One Reject of reason 0x02 that carries the spoiled Data-Out
  if (!target.spoiled)
    small_note(problems, $sformatf("R2TSN %0d never came, so no Data-Out was spoiled", spoil_r2t));
  if (target.rejects.size() != 1)
    small_note(problems, $sformatf("%0d Rejects for the task, expected 1", target.rejects.size()));
  foreach (target.rejects[i]) begin
    cw_tb_iscsi_pdu reject = target.rejects[i];
    if (reject.bhs[2] != REJECT_DATA_DIGEST || reject.data[0][5:0] != ISCSI_DATA_OUT ||
        cw_tb_util::get32(reject.data, 40) != target.spoiled_offset)
      small_note(problems, $sformatf("Reject reason 0x%02x carries opcode 0x%02x at offset %0d, expected 0x%02x and the Data-Out at %0d",
                                     reject.bhs[2], reject.data[0][5:0],
                                     cw_tb_util::get32(reject.data, 40), REJECT_DATA_DIGEST,
                                     target.spoiled_offset));
  end

  if (link.params.error_recovery_level == 0) begin
    // No R2T after the error, CHECK CONDITION with the CRC sense, no backend entry
    bound = spoil_r2t + link.params.max_outstanding_r2t;
    if (target.r2ts_after_reject != 0)
      small_note(problems, $sformatf("%0d R2Ts after the Reject", target.r2ts_after_reject));
    if (link.params.max_outstanding_r2t == 1 && entry.r2t_count != spoil_r2t + 1)
      small_note(problems, $sformatf("%0d R2Ts, expected %0d (none after R2TSN %0d)",
                                     entry.r2t_count, spoil_r2t + 1, spoil_r2t));
    if (entry.r2t_count > bound)
      small_note(problems, $sformatf("%0d R2Ts, at most %0d can be sent before the bad burst ends",
                                     entry.r2t_count, bound));
    if (entry.response != 0 || entry.status != ScsiCheckCondition)
      small_note(problems, $sformatf("response %0d status 0x%02x, expected CHECK CONDITION",
                                     entry.response, entry.status));
    immediate_expect_crc_sense(entry, problems);
    if (backend.entries != 0)
      small_note(problems, $sformatf("%0d backend entries for the WRITE, the first at cycle %0d, %0d cycles after the spoiled Data-Out",
                                     backend.entries, backend.first_cycle,
                                     backend.first_cycle - target.spoiled_cycle));

    // Nothing placed beyond the ranges the initiator was asked for
    solicited_end = target.command_data;
    foreach (target.r2t_offsets[i])
    if (target.r2t_offsets[i] + target.r2t_lengths[i] > solicited_end)
      solicited_end = target.r2t_offsets[i] + target.r2t_lengths[i];
    if (target.r2t_tags.size() > 0 && solicited_end < length &&
        env.placement.placed_any(target.task_index(), solicited_end, length - solicited_end))
      small_note(problems, $sformatf("bytes placed at or past offset %0d, which no R2T asked for",
                                     solicited_end));
    if (env.backend.read_flash(env.layout.lun_namespace, lba, length) != old_flash)
      small_note(problems, "the failed WRITE changed the flash");
  end else begin
    // A recovery R2T for exactly the lost range, GOOD status and the data in flash once
    bit recovered = 0;
    for (int unsigned i = spoil_r2t + 1; i < target.r2t_offsets.size(); i++)
    if (target.r2t_offsets[i] == target.spoiled_offset &&
        target.r2t_lengths[i] == target.spoiled_length)
      recovered = 1;
    if (!recovered)
      small_note(problems, $sformatf("no recovery R2T for %0d bytes at offset %0d",
                                     target.spoiled_length, target.spoiled_offset));
    if (entry.response != 0 || entry.status != ScsiGood)
      small_note(problems, $sformatf("response %0d status 0x%02x, expected GOOD", entry.response,
                                     entry.status));
    if (backend.entries != 1)
      small_note(problems, $sformatf("%0d backend entries for the WRITE, expected 1",
                                     backend.entries));
    if (env.backend.read_flash(env.layout.lun_namespace, lba, length) != data)
      small_note(problems, "the recovered WRITE left other data in flash");
  end
  small_verdict(env, problems);
  $display("%s: the WRITE ended as the rule asks, %0d R2Ts, %0d backend entries", env.name,
           entry.r2t_count, backend.entries);

  // Let the entry of the task return, and have a READ carry ExpStatSN past its status, before two
  // immediate WRITEs borrow both lent entries of the connection
  repeat (40000) @(posedge clk);
  env.read_check(link, lba, blocks);
  for (int unsigned i = 0; i < 3; i++) begin
    step = 2 * blocks * (i + 1);
    later_lba = lba + 64'(step);
    data = cw_top_env::pattern_data(length, 98 + i);
    later_data.push_back(data);
    link.session.immediate_commands = i < 2;
    later.push_back(link.session.write(link.conn, 0, later_lba, data));
    link.session.immediate_commands = 0;
  end
  foreach (later[i]) begin
    erl_wait(env, erl, later[i], 2000000, "WRITE after the failed one");
    if (later[i].status != ScsiGood || later[i].rejected)
      small_note(problems, $sformatf("WRITE %0d after the failed one: status 0x%02x, rejected %0d",
                                     i, later[i].status, later[i].rejected));
    if (env.backend.read_flash(env.layout.lun_namespace, later[i].lba, length) != later_data[i])
      small_note(problems, $sformatf("WRITE %0d after the failed one left other data in flash", i));
  end
  small_verdict(env, problems);
  $display("%s: two immediate WRITEs at once and a WRITE in the window after it, GOOD with their data",
           env.name);
  env.read_check(link, lba, 7 * blocks);
  erl_finish(env, erl);
endtask
