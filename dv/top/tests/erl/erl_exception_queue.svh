// Connection recovery at level 2 against a full exception queue

// Hold the final login that reinstates one connection until the run lets it go
class erl_queue_hook extends cw_top_fw_login_hook;
  cw_top_fw fw;
  int unsigned old_index;
  bit held;
  bit let_go;
  int unsigned queued;

  virtual task before_update(cw_top_fw_conn conn);
    if (held || !conn.reinstates || conn.old_index != old_index) return;
    held = 1;
    $display("erl_exception_queue: final login of connection %0d, which reinstates %0d, held at cycle %0d",
             conn.index, old_index, cw_tb_time::cycle);
    while (!let_go) @(posedge fw.apb.vif.clk);
    fw.queued_exceptions(queued);
    $display("erl_exception_queue: configuration of connection %0d written from cycle %0d with %0d records queued",
             conn.index, cw_tb_time::cycle, queued);
  endtask
endclass

// Reinstatement that runs beside the scenario
cw_top_link erl_queue_old;
cw_top_link erl_queue_relink;
cw_tb_iscsi_erl erl_queue_recovery;
bit erl_queue_reinstated;

task automatic erl_queue_reinstate(cw_top_env env);
  erl_reinstate(env, erl_queue_old, erl_queue_relink, erl_queue_recovery);
  erl_queue_reinstated = 1;
endtask

// Start a long READ and drop its connection partway
task automatic erl_queue_drop_read(cw_top_env env, cw_top_link link, cw_tb_iscsi_erl erl,
                                   bit [63:0] lba, output cw_tb_iscsi_task entry);
  entry = link.session.read(link.conn, 0, lba, 2048);
  erl_wait_partway(env, entry, 0, 8, 0);
  $display("erl_exception_queue: dropping connection %0d at DataSN %0d", link.index,
           entry.next_data_sn);
  erl_drop(env, link, erl);
endtask

// Two connections of a level 2 session drop with a long READ each. The first is reinstated and
// its TASK REASSIGN request is taken by firmware and kept. The final login that reinstates the
// second is held. Then every free connection index logs in, so the exception queue fills and
// further requests wait. While it stays full, firmware answers the kept request with RegErlCmd
// kind 2 and the READ goes on, and it writes the held configuration, CONN_UPDATE and RegErlCmd
// kind 7. Then it pops again, the second READ is reassigned and every login completes.
task automatic scenario_exception_queue_drop();
  cw_top_env env;
  cw_tb_iscsi_params params;
  erl_queue_hook hook;
  erl_watch watch;
  cw_top_link first;
  cw_top_link link_a;
  cw_top_link link_b;
  cw_top_link relink_a;
  cw_tb_iscsi_erl erl_a;
  cw_tb_iscsi_erl erl_b;
  cw_tb_iscsi_erl rerl_a;
  cw_tb_iscsi_task read_a;
  cw_tb_iscsi_task read_b;
  cw_tb_iscsi_task requests[$];
  cw_top_link hosts[$];
  cw_top_link others[$];
  cw_top_link leaders[$];
  exception_record_t request;
  int unsigned leader_count = 0;
  int unsigned popped_at_full;
  int unsigned depth = 4;
  int unsigned write_percent = 50;
  int unsigned other_count = ConnCount - 5;
  longint unsigned command_bound = 10000;
  longint unsigned answer_bound = 100000;
  longint unsigned stall_bound = 200000;
  longint unsigned login_bound = 2000000;
  longint unsigned started;

  void'($value$plusargs("write_percent=%d", write_percent));
  void'($value$plusargs("others=%d", other_count));
  erl_start("erl_exception_queue", env, params);
  env.tcp_cfg.allow_reset = 1;
  env.tcp_cfg.rto_min = 1000000;
  env.fw.command_bound = command_bound;
  env.fw.hold_exceptions = 1;
  $display("erl_exception_queue: bounds %0d cycles for a command, %0d for an answer or a recovery step",
           command_bound, answer_bound);
  fork
    exception_loop(env);
  join_none

  // Loaded session
  env.open_link(first, params);
  fork
    login_load(env, first, depth, write_percent, stall_bound);
  join_none
  while (login_load_finished < 2 * depth) @(posedge clk);

  // Level 2 session of two connections, each dropped during a READ
  erl_open(env, params, link_a, erl_a, watch);
  if (link_a.params.error_recovery_level != 2) $fatal(1, "%s: needs ERL 2", env.name);
  env.open_link(link_b, params, 0, 0, 16'h0064, 48'h80_1234_5678_00, link_a);
  erl_b = new(link_b.conn);
  erl_queue_drop_read(env, link_a, erl_a, 64'h4000, read_a);
  erl_queue_drop_read(env, link_b, erl_b, 64'h8000, read_b);

  // Reinstate the first, and keep its TASK REASSIGN request unanswered
  exception_keep_tmf = 1;
  erl_reinstate(env, link_a, relink_a, rerl_a);
  rerl_a.reassign_from(erl_a, requests);
  if (requests.size() != 1)
    $fatal(1, "%s: %0d tasks to reassign, expected 1", env.name, requests.size());
  for (longint unsigned waited = 0; exception_kept.size() == 0; waited++) begin
    if (waited > answer_bound) $fatal(1, "%s: TASK REASSIGN request not seen", env.name);
    @(posedge clk);
  end
  request = exception_kept.pop_front();
  $display("%s: TASK REASSIGN of ITT 0x%08x taken and kept at cycle %0d", env.name, read_a.itt,
           cw_tb_time::cycle);

  // Every other free index past its handshake, handover deferred
  hosts.push_back(first);
  exception_defer(env, params, other_count, hosts, 2, others, leaders, leader_count);

  // Reinstate the second as far as its final login
  hook = new();
  hook.fw = env.fw;
  hook.old_index = link_b.index;
  env.fw.login_hook = hook;
  erl_queue_old = link_b;
  env.fw.defer_handover = 0;
  fork
    erl_queue_reinstate(env);
  join_none
  for (int waited = 0; !hook.held; waited++) begin
    if (waited > 400000) $fatal(1, "%s: reinstating login of connection %0d not seen", env.name,
                                link_b.index);
    @(posedge clk);
  end
  exception_popping = 0;
  repeat (200) @(posedge clk);

  // The deferred connections log in, and the queue fills
  login_jobs.delete();
  login_job_leaders.delete();
  login_jobs_done = 0;
  exception_fill(env, others, leaders, leader_count);
  popped_at_full = exception_popped;

  // Reassignment of the first READ with the queue full
  started = cw_tb_time::cycle;
  env.fw.handle_tmf(request);
  if (env.fw.reassigned != 1)
    $fatal(1, "%s: firmware issued %0d reassign commands, expected 1", env.name,
           env.fw.reassigned);
  $display("%s: TASK REASSIGN answered and RegErlCmd kind 2 taken in %0d cycles", env.name,
           cw_tb_time::cycle - started);
  for (longint unsigned waited = 0; !requests[0].done; waited++) begin
    if (waited > answer_bound) $fatal(1, "%s: no Task Management Function Response within %0d cycles",
                                      env.name, answer_bound);
    @(posedge clk);
  end
  if (requests[0].response != 0)
    $fatal(1, "%s: TASK REASSIGN answered with response %0d", env.name, requests[0].response);
  erl_wait(env, rerl_a, read_a, 2000000, "READ after reassignment");
  erl_expect_read(env, read_a, "reassigned READ");
  exception_expect_full(env, "after the reassigned READ");
  $display("%s: reassigned READ of connection %0d done on connection %0d at cycle %0d", env.name,
           link_a.index, relink_a.index, cw_tb_time::cycle);

  // Held configuration, CONN_UPDATE and RegErlCmd kind 7 with the queue full
  started = cw_tb_time::cycle;
  hook.let_go = 1;
  for (longint unsigned waited = 0; !erl_queue_reinstated; waited++) begin
    if (waited > answer_bound)
      $fatal(1, "%s: held reinstating login of connection %0d not finished within %0d cycles",
             env.name, link_b.index, answer_bound);
    @(posedge clk);
  end
  if (exception_filled && hook.queued != exception_full)
    $fatal(1, "%s: %0d records queued at the held configuration, the queue must be full", env.name,
           hook.queued);
  exception_expect_full(env, "after the reinstatement");
  if (exception_popped != popped_at_full)
    $fatal(1, "%s: %0d records popped while the queue was to stay full", env.name,
           exception_popped - popped_at_full);
  $display("%s: connection %0d reinstated as %0d in %0d cycles, longest command wait %0d cycles",
           env.name, link_b.index, erl_queue_relink.index, cw_tb_time::cycle - started,
           env.fw.command_longest);

  // Pop again: the second READ is reassigned and every login completes
  started = cw_tb_time::cycle;
  exception_popping = 1;
  erl_reassign(env, erl_b, erl_queue_recovery, 1);
  erl_wait(env, erl_queue_recovery, read_b, 2000000, "second READ after reassignment");
  erl_expect_read(env, read_b, "second reassigned READ");
  while (login_jobs_done < others.size()) begin
    if (cw_tb_time::cycle - started > login_bound)
      $fatal(1, "%s: %0d of %0d logins complete after %0d cycles (bound %0d)", env.name,
             login_jobs_done, others.size(), cw_tb_time::cycle - started, login_bound);
    @(posedge clk);
  end
  $display("%s: %0d logins complete %0d cycles after popping resumed", env.name, others.size(),
           cw_tb_time::cycle - started);

  // One READ on every new connection and on both replacements
  login_jobs_done = 0;
  login_jobs.delete();
  foreach (others[i]) login_jobs.push_back(others[i]);
  login_jobs.push_back(relink_a);
  login_jobs.push_back(erl_queue_relink);
  for (int unsigned i = 0; i < others.size() + 2; i++) begin
    fork
      login_read_worker(env);
    join_none
  end
  while (login_jobs_done < others.size() + 2) @(posedge clk);
  login_load_stop = 1;
  first.session.wait_idle();
  $display("%s: %0d commands of the loaded session checked, longest wait for a completion %0d cycles",
           env.name, login_load_finished, login_load_longest);
  rerl_a.final_check();
  erl_finish(env, erl_queue_recovery);
endtask
