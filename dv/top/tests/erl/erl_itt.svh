// ITTs numbered alike in every session while the windows share the task table

// Fails the run when a command that was sent inside its window is answered with TASK SET FULL
class itt_window_watch extends cw_tb_iscsi_observer;
  cw_tb_iscsi_session session;
  cw_top_env env;
  bit [31:0] cmd_sn_of[bit [31:0]];
  bit [31:0] max_cmd_sn_of[bit [31:0]];
  int unsigned sent_commands;
  int unsigned responses;

  virtual function void sent(string connection, cw_tb_iscsi_pdu pdu);
    if (pdu.opcode() != ISCSI_SCSI_CMD) return;
    cmd_sn_of[pdu.itt()] = pdu.word(24);
    max_cmd_sn_of[pdu.itt()] = session.max_cmd_sn;
    sent_commands++;
  endfunction

  virtual function void received(string connection, cw_tb_iscsi_pdu pdu);
    bit [31:0] itt = pdu.itt();
    int unsigned live = 0;
    if (pdu.opcode() != ISCSI_SCSI_RSP) return;
    responses++;
    if (pdu.bhs[3] != 8'h28) return;
    if (!cmd_sn_of.exists(itt)) cw_tb_report::fail(connection, {"TASK SET FULL for an ITT never sent: ",
                                                                pdu.summary()});
    foreach (env.links[i]) live += env.links[i].session.tasks.size();
    if (cw_tb_util::seq_le(cmd_sn_of[itt], max_cmd_sn_of[itt]))
      cw_tb_report::fail(connection, $sformatf(
                         "ITT 0x%08x, CmdSN %0d inside its window up to MaxCmdSN %0d, answered with TASK SET FULL (0x28) while the initiators hold %0d tasks",
                         itt, cmd_sn_of[itt], max_cmd_sn_of[itt], live));
    cw_tb_report::fail(connection, $sformatf(
                       "ITT 0x%08x, CmdSN %0d beyond MaxCmdSN %0d, answered with TASK SET FULL",
                       itt, cmd_sn_of[itt], max_cmd_sn_of[itt]));
  endfunction
endclass

// Sessions of quota 64 and one connection each, whose quotas add up past the task table, run 80
// READs and WRITEs of 512 bytes to 4 KiB at depth 64 against a slow backend. Every session numbers
// its ITTs from the same base (+numbering=same, 0x00010000 and up), from the session number times
// 65,536 (+numbering=session) or from 0 (+numbering=zero). Every command must be accepted and
// complete GOOD with the data of the reference model.
task automatic scenario_itt_share();
`ifdef CW_SIZE_REDUCED
  int unsigned sessions = 3;
`else
  int unsigned sessions = 10;
`endif
  cw_top_env env;
  cw_tb_iscsi_params params;
  window_progress progress;
  itt_window_watch watches[$];
  int unsigned sizes[$];
  int unsigned quota = 64;
  int unsigned commands = 80;
  int unsigned depth = 64;
  int unsigned stall = 300000;
  int unsigned latency_min = 2000;
  int unsigned latency_max = 6000;
  int unsigned checked = 0;
  string numbering = "same";

  void'($value$plusargs("sessions=%d", sessions));
  void'($value$plusargs("commands=%d", commands));
  void'($value$plusargs("depth=%d", depth));
  void'($value$plusargs("stall=%d", stall));
  void'($value$plusargs("latency_min=%d", latency_min));
  void'($value$plusargs("latency_max=%d", latency_max));
  void'($value$plusargs("numbering=%s", numbering));
  if (numbering != "same" && numbering != "session" && numbering != "zero")
    $fatal(1, "erl_itt_share: unknown numbering %s", numbering);
  erl_start($sformatf("erl_itt_share_%s", numbering), env, params);
  env.check_cmd_window = 1;
  env.tcp_cfg.rto_min = 1000000;
  env.policy.quota = quota;
  env.backend.min_latency = latency_min;
  env.backend.max_latency = latency_max;
  if (sessions * quota <= TaskCount)
    $fatal(1, "%s: the quotas add up to %0d, not past the %0d entries", env.name, sessions * quota,
           TaskCount);
  for (int unsigned s = 0; s < sessions; s++) sizes.push_back(1);
  env.open_sessions(sizes, 0, 0, 0, 4, params);

  // Number the ITTs and watch the answers
  foreach (env.groups[g]) begin
    cw_tb_iscsi_session session = env.groups[g].links[0].session;
    itt_window_watch watch = new();
    case (numbering)
      "same": session.next_itt = 32'h0001_0000;
      "session": session.next_itt = 32'(env.groups[g].index) << 16;
      default: session.next_itt = 0;
    endcase
    watch.session = session;
    watch.env = env;
    session.observers.push_back(watch);
    watches.push_back(watch);
    $display("%s: session %0d numbers its ITTs from 0x%08x", env.name, env.groups[g].index,
             session.next_itt);
  end
  $display("%s: %0d sessions of quota %0d (sum %0d) over %0d task entries, %0d commands each at depth %0d, backend %0d to %0d cycles",
           env.name, sessions, quota, sessions * quota, TaskCount, commands, depth, latency_min,
           latency_max);

  progress = new();
  progress.env = env;
  progress.label = env.name;
  progress.expected = sessions * commands;
  progress.stall = longint'(stall);
  fork
    progress.run();
  join_none

  env.all_traffic(commands, depth, 8, 50);
  progress.done = 1;
  foreach (env.groups[g])
    if (env.groups[g].finished != commands || env.groups[g].failed != 0)
      $fatal(1, "%s: session %0d finished %0d of %0d commands, %0d failed", env.name,
             env.groups[g].index, env.groups[g].finished, commands, env.groups[g].failed);
  foreach (watches[i]) checked += watches[i].responses;
  $display("%s: all %0d commands of %0d sessions accepted and completed, %0d SCSI Responses checked",
           env.name, sessions * commands, sessions, checked);
  erl_finish(env, null);
endtask
