// Time2Retain of a task that is never reassigned

// At level 2 a READ whose connection drops waits for reassignment until Time2Retain has run out,
// then ends as at level 1 and frees its entry. The initiator offers DefaultTime2Wait 0 and
// DefaultTime2Retain 1, so the task waits one unit of 2^20 us. The time base runs at one cycle a
// microsecond while the task waits, which brings the unit down to about a million cycles.
task automatic scenario_retain();
  cw_top_env env;
  cw_tb_iscsi_params params;
  cw_top_link link;
  cw_top_link relink;
  cw_tb_iscsi_erl erl;
  cw_tb_iscsi_erl rerl;
  erl_watch watch;
  erl_backend_log log;
  cw_tb_iscsi_task entry;
  cw_tb_iscsi_task requests[$];
  cw_tb_iscsi_task ping;
  task_cmd_t record;
  bit [1023:0] raw;
  bytes_t none;
  bit [31:0] before_drop;
  bit [31:0] after_drop;
  bit [31:0] ended;
  bit [31:0] now_us;
  bit [31:0] open;
  bit [31:0] unit_us = 32'd1 << 20;
  bit found = 0;
  int task_index;
  int unsigned quota;

  erl_start("erl_retain", env, params);
  env.tcp_cfg.allow_reset = 1;
  params.default_time2wait = 0;
  params.default_time2retain = 1;
  erl_open(env, params, link, erl, watch);
  if (link.params.error_recovery_level != 2) $fatal(1, "%s: needs ERL 2", env.name);
  quota = link.params.quota;
  env.read_check(link, 64'h100, 8);

  // A READ that the backend holds across the drop
  log = new();
  env.backend.listeners.push_back(log);
  env.backend.min_latency = 200000;
  env.backend.max_latency = 200000;
  entry = link.session.read(link.conn, 0, 64'h2000, 16);
  for (int waited = 0; log.open.size() == 0; waited++) begin
    if (waited > 200000) $fatal(1, "%s: the READ never reached the backend", env.name);
    @(posedge clk);
  end

  // Drop the connection and find the waiting task
  env.apb.read(RegTimeNow, before_drop);
  erl_drop(env, link, erl);
  for (int waited = 0; !found; waited++) begin
    if (waited > 400000) $fatal(1, "%s: no EVT_DROPPED for connection %0d", env.name, link.index);
    foreach (env.fw.events[i])
    if (int'(env.fw.events[i].conn) == link.index && env.fw.events[i].kind == EVT_DROPPED)
      found = 1;
    @(posedge clk);
  end
  env.apb.read(RegTimeNow, after_drop);
  env.fw.find_task(link.params.session, entry.itt, task_index, record);
  if (task_index < 0 || !record.waiting)
    $fatal(
        1,
        "%s: ITT 0x%08x is not waiting for reassignment after the drop (task %0d)",
        env.name,
        entry.itt,
        task_index
    );
  $display("%s: task %0d of ITT 0x%08x waits after the drop at %0d us", env.name, task_index,
           entry.itt, after_drop);

  // Run the time base at one cycle a microsecond until the entry is free
  env.apb.write(RegCyclesPerUs, 32'd256);
  for (int waited = 0;; waited++) begin
    if (waited > 400)
      $fatal(1, "%s: task %0d still held 3 units after the drop", env.name, task_index);
    repeat (10000) @(posedge clk);
    env.fw.ctx_read(TABLE_TASK_CMD, task_index, raw, TaskCmdWidth);
    record = task_cmd_t'(raw[TaskCmdWidth-1:0]);
    env.apb.read(RegTimeNow, now_us);
    if (record.state == TASK_FREE || record.itt != entry.itt) break;
    if (now_us - after_drop > 3 * unit_us)
      $fatal(
          1,
          "%s: task %0d still held %0d us after the drop",
          env.name,
          task_index,
          now_us - after_drop
      );
  end
  ended = now_us;
  env.apb.write(RegCyclesPerUs, 32'd100000);
  if (ended - before_drop < unit_us)
    $fatal(
        1,
        "%s: task %0d ended %0d us after the drop, before Time2Retain (%0d us)",
        env.name,
        task_index,
        ended - before_drop,
        unit_us
    );
  if (log.open.size() != 0)
    $fatal(1, "%s: task %0d freed while the backend still holds its READ", env.name, task_index);
  $display("%s: task %0d freed %0d us after the drop, Time2Retain %0d us", env.name, task_index,
           ended - before_drop, unit_us);

  // The task has ended, so the model owes nothing more for it and a reassignment finds no task
  env.board.forget_task(link.params.session, entry.itt);
  erl_reinstate(env, link, relink, rerl);
  rerl.reassign_from(erl, requests);
  if (requests.size() != 1)
    $fatal(1, "%s: %0d tasks to reassign, expected 1", env.name, requests.size());
  erl_wait(env, rerl, requests[0], 400000, "TASK REASSIGN");
  if (requests[0].response != 1)
    $fatal(
        1,
        "%s: TASK REASSIGN of the ended READ answered with response %0d, expected 1",
        env.name,
        requests[0].response
    );
  link.session.tasks.delete(entry.itt);

  // The entry is back in the pool, so the window spans the whole quota
  ping = link.session.ping(relink.conn, none, 1);
  erl_wait_ping(env, ping, 200000, "ping after reinstatement");
  open = link.session.window_open() ? link.session.max_cmd_sn - link.session.cmd_sn + 1 : 0;
  if (open != quota)
    $fatal(1, "%s: %0d window slots open after Time2Retain, quota %0d", env.name, open, quota);
  env.backend.min_latency = 100;
  env.backend.max_latency = 400;
  env.read_check(relink, 64'h2000, 16);
  $display("%s: reassignment answered with no task, window of %0d, READ on the new connection done",
           env.name, open);
  erl_finish(env, rerl);
endtask
