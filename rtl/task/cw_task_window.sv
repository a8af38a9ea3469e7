// Session window and reorder ring

module cw_task_window
  import cw_pkg::*;
  import cw_task_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    // header head from intake
    input  logic                head_valid,
    output logic                head_accept,
    input  hdr_kind_e           head_kind,
    input  conn_t               head_conn,
    input  sess_t               head_session,
    input  logic                head_immediate,
    input  sn_t                 head_cmd_sn,
    input  logic         [31:0] head_itt,
    input  logic         [31:0] head_ttt,
    input  sn_t                 head_exp_stat_sn,
    input  cmd_info_t           head_info,
    input  task_params_t        head_params,
    // Only the session identity fields are needed here
    // verilator lint_off UNUSEDSIGNAL
    input  sess_cfg_t           head_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [ 8:0] head_quota,
    // session starts from configuration writes
    input  logic                setup_valid,
    output logic                setup_pop,
    input  sess_start_t         setup_data,
    // events from the task engine
    input  logic                event_valid,
    output logic                event_pop,
    input  sess_event_t         event_data,
    input  logic                release_pushed,
    // free list
    input  task_t               free_task,
    input  logic [$clog2(TaskCount+1)-1:0] free_count,
    output logic                free_pop,
    // connections with entries waiting only on their ExpStatSN
    input  logic [ConnCount-1:0] retain_listed,
    // requests to the task engine
    input  logic                engine_space,
    output logic                engine_push,
    output eng_request_t        engine_request,
    // session sequence mirror
    input  logic                mirror_space,
    output logic                mirror_push,
    output sess_t               mirror_index,
    output sess_seq_t           mirror_data,
    // NOP-In work, and the work that leaves for pdutx in its order
    input  logic                nop_space,
    output logic                nop_push,
    output tx_work_t            nop_work,
    input  logic                work_sent,
    input  tx_work_kind_e       work_sent_kind,
    input  conn_t               work_sent_conn,
    output logic                busy
);

  typedef enum logic [1:0] {
    SOURCE_DIRECT = 2'd0,
    SOURCE_SLOT   = 2'd1,
    SOURCE_ITT    = 2'd2
  } source_e;

  // Scheduler bits
  logic          [ SessCount-1:0] active_q;
  logic          [ SessCount-1:0] deliver_pending_q;
  logic          [ SessCount-1:0] submit_pending_q;
  logic          [ SessCount-1:0] credit_pending_q;
  logic          [ SessCount-1:0] nop_window_due_q;
  logic          [ SessCount-1:0] starved_q;
  logic          [ SessCount-1:0] needy_q;
  logic          [ SessCount-1:0] deferred_q;
  logic          [ SessCount-1:0] ping_closed_q;
  logic          [ ConnCount-1:0][1:0] borrowed_q;

  // Open slots of every session that hold no entry yet, each backed by a free entry
  localparam int unsigned CountWidth = $clog2(TaskCount + 1);
  logic          [CountWidth-1:0] unbacked_q;

  // Credit steps keep back one entry for every session that is not running, so a session that
  // starts while the others sit idle on open windows still finds one. A new session may take its
  // own kept-back entry. The sums are registered from their next values to keep the compare off
  // the execute path.
  localparam int unsigned ReserveWidth = $clog2(TaskCount + SessCount + 1);
  logic [ReserveWidth-1:0] reserve_q;
  logic [ReserveWidth-1:0] reserve_start_q;
  logic [ReserveWidth-1:0] reserve_next;
  logic   [CountWidth-1:0] spare_credit;
  logic   [CountWidth-1:0] spare_start;

  assign spare_credit = ReserveWidth'(free_count) > reserve_q ?
      CountWidth'(ReserveWidth'(free_count) - reserve_q) : '0;
  assign spare_start = ReserveWidth'(free_count) > reserve_start_q ?
      CountWidth'(ReserveWidth'(free_count) - reserve_start_q) : '0;

  // Entries that back no open slot, the kept-back ones included. A session that is short only
  // because of the kept-back entries is not short of them for the ExpStatSN pings.
  logic [CountWidth-1:0] spare_free;

  assign spare_free = free_count > unbacked_q ? free_count - unbacked_q : '0;

  // An immediate request takes only an entry that neither backs an open slot nor is kept back
  logic entry_spare;

  assign entry_spare = ReserveWidth'(free_count) > reserve_q;

  // Share of the table that each running session may set aside once the quotas of the running
  // sessions add up past the table, indexed by the running count
  localparam int unsigned RunningWidth = $clog2(SessCount + 1);
  typedef logic [SessCount:0][6:0] share_table_t;

  function automatic share_table_t share_table();
    share_table_t table_out;
    for (int unsigned running = 0; running <= SessCount; running++) begin
      int unsigned share;
      share = TaskCount / (running == 0 ? 1 : running);
      table_out[running] = share > RingSlots ? 7'(RingSlots) : 7'(share);
    end
    return table_out;
  endfunction

  localparam share_table_t ShareTable = share_table();

  logic [RunningWidth-1:0] running_q;
  logic [RunningWidth-1:0] running_next;
  logic              [6:0] share_q;
  logic              [6:0] start_share_q;

  // Quota that each session adds to the sum, kept in flops so a start can read its own
  localparam int unsigned QuotaSumWidth = 9 + $clog2(SessCount);
  logic [QuotaSumWidth-1:0] quota_sum_q;
  logic [QuotaSumWidth-1:0] quota_sum_next;
  logic [SessCount-1:0][8:0] quota_counted_q;
  logic                     quota_change;
  logic               [8:0] quota_new;
  logic                     overbooked;

  // Ping state of each connection
  sess_t         [ ConnCount-1:0] conn_session_q;
  logic          [ ConnCount-1:0] ping_armed_q;
  logic          [ ConnCount-1:0] ping_aged_q;
  logic          [ ConnCount-1:0] ping_due_q;
  logic                           ping_wait_q;
  logic          [          15:0] ping_timer_q;
  logic                           ping_valid_q;
  logic                           ping_flight_q;
  conn_t                          ping_conn_q;
  sess_t                          ping_session_q;

  // Pick stage: one step a cycle, its session record read from the RAM
  logic                           pick_valid;
  window_class_e                  pick_class;
  sess_t                          pick_session;
  logic                           execute_q;
  window_class_e                  execute_class_q;
  sess_t                          execute_session_q;
  sess_event_t                    execute_event_q;
  logic                           execute_engine_q;
  conn_t                          execute_conn_q;
  sess_start_t                    execute_setup_q;
  logic                           header_in_flight;
  logic                           wait_free_q;

  // The header stays at the head until the execute stage accepts it, so it is picked once at a
  // time. A header that found the free list empty waits for an entry instead of spinning.
  assign header_in_flight = execute_q && execute_class_q == CLASS_HEADER;

  // A start reads the quota sum in its pick cycle, so it is not picked while a header or another
  // start executes and may change that sum
  logic quota_executing;

  assign quota_executing = execute_q &&
      (execute_class_q == CLASS_HEADER || execute_class_q == CLASS_SETUP);

  cw_task_pick u_pick (
      .clk            (clk),
      .rst_n          (rst_n),
      .deliver_pending(deliver_pending_q),
      .submit_pending (submit_pending_q),
      .credit_pending (credit_pending_q),
      .nop_pending    (nop_window_due_q),
      .event_valid    (event_valid),
      .event_session  (event_data.session),
      .head_valid     (head_valid),
      .head_blocked   (header_in_flight || (wait_free_q && free_count == '0)),
      .head_session   (head_session),
      .setup_valid    (setup_valid && !quota_executing),
      .setup_session  (setup_data.session),
      .ping_valid     (ping_valid_q),
      .ping_session   (ping_session_q),
      .engine_space   (engine_space),
      .mirror_space   (mirror_space),
      .nop_space      (nop_space),
      .pick_valid     (pick_valid),
      .pick_class     (pick_class),
      .pick_session   (pick_session)
  );

  // Take an event or a setup off its queue as it is picked
  assign event_pop = pick_valid && pick_class == CLASS_EVENT;
  assign setup_pop = pick_valid && pick_class == CLASS_SETUP;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      execute_q <= 1'b0;
    end else begin
      execute_q <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      execute_class_q   <= pick_class;
      execute_session_q <= pick_session;
      execute_event_q   <= event_data;
      execute_engine_q  <= engine_space;
      execute_conn_q    <= ping_conn_q;
      execute_setup_q   <= setup_data;
    end
  end

  // Session records
  logic        write_session;
  sess_state_t stored;
  sess_state_t next;

  cw_sram_1r1w #(
      .Depth(SessCount),
      .Width($bits(sess_state_t))
  ) u_state (
      .clk          (clk),
      .write_enable (execute_q && write_session),
      .write_address(execute_session_q),
      .write_data   (next),
      .read_enable  (pick_valid),
      .read_address (pick_session),
      .read_data    (stored)
  );

  // Forward the record written in the cycle of the read, because the RAM returns the old word
  logic        forward_q;
  sess_state_t forward_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_q <= 1'b0;
    end else begin
      forward_q <= pick_valid && execute_q && write_session && execute_session_q == pick_session;
    end
  end

  always_ff @(posedge clk) begin
    if (execute_q && write_session) begin
      forward_data_q <= next;
    end
  end

  // ---------------------------------------------------------------------------
  // Execute stage
  // ---------------------------------------------------------------------------
  sess_t       ms;
  sess_state_t current;
  logic        active;
  sess_event_t ev;

  assign ms = execute_session_q;
  assign ev = execute_event_q;
  assign active = active_q[ms];

  // A session that was never started reads as all zero
  always_comb begin
    current = forward_q ? forward_data_q : stored;
    if (!active) begin
      current = '0;
    end
  end

  // Allow min(quota - held, 64 - lag) open slots
  function automatic logic [6:0] allowed_slots(logic [8:0] quota, logic [8:0] held,
                                               logic [6:0] lag);
    logic [8:0] by_quota;
    logic [6:0] by_ring;
    by_quota = held >= quota ? 9'd0 : quota - held;
    by_ring  = 7'd64 - lag;
    return by_quota > 9'(by_ring) ? by_ring : by_quota[6:0];
  endfunction

  // Header checks against the record
  sess_t hs;
  slot_t header_slot;
  logic header_needs_cfg;
  logic header_running;
  logic header_in_window;
  logic header_duplicate;
  logic header_accept_cmd;
  sn_t header_offset;

  assign hs = head_session;
  assign header_slot = head_cmd_sn[SlotWidth-1:0];
  assign header_needs_cfg = head_kind == HDR_COMMAND || head_kind == HDR_NON_SCSI;
  assign header_running = head_cfg.valid && active && current.tsih == head_cfg.tsih;
  assign header_offset = head_cmd_sn - current.exp;
  assign header_in_window = header_offset[31:7] == '0 && header_offset[6:0] < current.window;
  assign header_duplicate = current.occupied[header_slot];

  // An immediate request may borrow up to two entries beyond the quota on each connection, of any
  // kind. RFC 7143 (section 4.2.2.1) asks for one Task Management and one other request, and an
  // immediate Task Management request has no data, so it needs no entry and both go to requests
  // with data. A NOP-Out that answers a NOP-In borrows nothing and is dropped when no entry is
  // spare, because it asks for no answer. An immediate ping of up to 16 KiB takes no entry at all,
  // because the engine echoes it from its header and the connection's ping area.
  localparam int unsigned BorrowLimit = 2;
  localparam int unsigned ImmediateReserve = BorrowLimit * ConnPerSess;

  logic head_borrows;
  logic head_ping_area;
  logic borrow_busy;
  logic header_no_storage;
  logic header_wait_free;

  // An immediate Text, Task Management or Logout request without data takes no entry. pdurx
  // hands its header to firmware.
  assign header_no_storage = head_immediate && head_kind == HDR_NON_SCSI && !head_info.login &&
      head_info.fw_kind != EXC_NOP_OUT && head_info.dsl == '0;

  assign head_ping_area = head_immediate && head_info.nop_ping &&
      head_info.dsl <= 24'(PingAreaBytes);
  assign head_borrows = head_immediate && !head_info.nop_reply && !head_ping_area;
  assign borrow_busy = head_borrows && borrowed_q[head_conn] == 2'(BorrowLimit);

  always_comb begin
    if (head_immediate) begin
      header_accept_cmd = 10'(current.window) + 10'(current.held) <
          10'(head_quota) + 10'(ImmediateReserve) && entry_spare && !borrow_busy;
    end else begin
      header_accept_cmd = header_in_window && !header_duplicate;
    end
  end

  // An in-window request tries again once the free list holds an entry
  assign header_wait_free = !head_immediate && header_accept_cmd && free_count == '0;

  // Open slots up to the quota, the ring and the session's share of unbacked slots, and only as
  // far as spare entries back them. A session that still has open slots leaves spare entries to
  // sessions that are short of them.
  logic       [6:0] credit_target;
  logic       [6:0] share_room;
  logic       [7:0] share_limit;
  logic       [6:0] credit_want;
  logic             target_over_share;
  logic             target_over_room;
  logic             share_over_room;
  logic       [9:0] credit_room;
  logic       [6:0] credit_grant;
  logic             credit_short;
  typedef logic [SessCount-1:0] sess_mask_t;

  logic             credit_yield;
  logic             allowed_credit;
  sess_mask_t       credit_others;

  assign credit_target = allowed_slots(current.quota, current.held, current.lag);
  assign share_room = share_q > current.unbacked ? share_q - current.unbacked : '0;
  assign share_limit = 8'(current.window) + 8'(share_room);
  assign credit_room = 10'(current.window) + 10'(spare_credit);
  assign target_over_share = 8'(credit_target) > share_limit;
  assign target_over_room = 10'(credit_target) > credit_room;
  assign share_over_room = 10'(share_limit) > credit_room;
  assign credit_want = target_over_share ? share_limit[6:0] : credit_target;

  // Take the least of the three limits from compares made side by side, to keep the record write
  // path short
  assign credit_short = target_over_room && share_over_room;
  assign credit_grant = credit_short ? credit_room[6:0] :
      target_over_share ? share_limit[6:0] : credit_target;
  assign credit_others = starved_q & ~(sess_mask_t'(1) << ms);

  logic [9:0] free_room;
  logic       credit_needy;

  assign free_room = 10'(current.window) + 10'(spare_free);
  assign credit_needy = 10'(credit_target) > free_room && 10'(share_limit) > free_room;
  assign credit_yield = current.window != '0 && credit_others != '0;
  assign allowed_credit = credit_grant > current.window && !credit_yield;

  // Start a session with the window of its quota and share, as far as spare entries back it. The
  // entries set aside for a session that is replaced count as spare, and a new session may also
  // take its own kept-back entry.
  logic       [6:0] start_target;
  logic       [9:0] start_room;
  logic       [6:0] start_grant;
  logic             start_short;
  sess_start_t      su;

  assign su = execute_setup_q;
  assign start_target = su.quota > 9'(start_share_q) ? start_share_q : su.quota[6:0];
  assign start_room = 10'(active ? spare_credit : spare_start) + 10'(current.unbacked);
  assign start_short = 10'(start_target) > start_room;
  assign start_grant = start_short ? start_room[6:0] : start_target;

  logic start_needy;

  assign start_needy = 10'(start_target) > 10'(spare_free) + 10'(current.unbacked);

  slot_t              submit_slot;
  slot_t              deliver_slot;
  logic               next_window_due;
  logic               next_active;
  logic               start_session;
  logic               set_deliver;
  logic               clear_deliver;
  logic               set_submit;
  logic               clear_submit;
  logic               set_credit;
  logic               clear_credit;
  logic               set_starved;
  logic               clear_starved;
  logic               set_needy;
  logic               clear_needy;
  logic               set_deferred;
  logic               session_up;
  logic               session_down;
  logic               entry_returned;
  logic               push_mirror;
  logic               pass_valid;
  source_e            pass_source;
  eng_request_t       pass_request;
  logic               slot_enable;
  logic               slot_write;
  slot_t              slot_index;
  logic               itt_insert;
  logic               itt_remove;
  logic               itt_lookup;
  logic               borrow_take;
  logic               borrow_give;
  logic               wait_free_set;
  logic               deliver;
  logic               submit;
  logic               deliver_now;
  logic               submit_now;
  logic         [6:0] unbacked_add;
  logic         [6:0] unbacked_sub;
  logic               ping_sent;
  logic               ping_rearm;
  logic               conn_seen;

  assign submit_slot = current.exp[SlotWidth-1:0] - current.lag[SlotWidth-1:0];
  assign deliver_slot = current.exp[SlotWidth-1:0];
  assign deliver_now = execute_engine_q && ev.slot == deliver_slot && current.window != '0;
  assign submit_now = execute_engine_q && ev.slot == submit_slot && current.lag != '0;

  always_comb begin
    next = current;
    next_window_due = nop_window_due_q[ms];
    next_active = active;
    start_session = 1'b0;
    set_deliver = 1'b0;
    clear_deliver = 1'b0;
    set_submit = 1'b0;
    clear_submit = 1'b0;
    set_credit = 1'b0;
    clear_credit = 1'b0;
    set_starved = 1'b0;
    clear_starved = 1'b0;
    set_needy = 1'b0;
    clear_needy = 1'b0;
    set_deferred = 1'b0;
    session_up = 1'b0;
    session_down = 1'b0;
    quota_change = 1'b0;
    quota_new = '0;
    entry_returned = 1'b0;
    write_session = 1'b0;
    push_mirror = 1'b0;
    pass_valid = 1'b0;
    pass_source = SOURCE_DIRECT;
    pass_request = '0;
    slot_enable = 1'b0;
    slot_write = 1'b0;
    slot_index = '0;
    itt_insert = 1'b0;
    itt_remove = 1'b0;
    itt_lookup = 1'b0;
    head_accept = 1'b0;
    free_pop = 1'b0;
    nop_push = 1'b0;
    nop_work = '0;
    borrow_take = 1'b0;
    borrow_give = 1'b0;
    wait_free_set = 1'b0;
    deliver = 1'b0;
    submit = 1'b0;
    unbacked_add = '0;
    unbacked_sub = '0;
    ping_sent = 1'b0;
    ping_rearm = 1'b0;
    conn_seen = 1'b0;

    if (execute_q) begin
      unique case (execute_class_q)
        // Apply engine events
        CLASS_EVENT: begin
          write_session = 1'b1;
          push_mirror   = 1'b1;
          unique case (ev.kind)
            // Deliver the ring head at once when it is the slot just committed
            SESS_COMMIT: begin
              set_deliver = 1'b1;
              if (deliver_now) begin
                deliver = 1'b1;
              end else begin
                next.ready[ev.slot] = 1'b1;
              end
            end
            // A released slot of the ring needs a spare entry again, unless the session has
            // stopped
            SESS_RELEASE: begin
              borrow_give = ev.borrowed;
              // The entry was counted as unbacked when the release was queued, because the free
              // list holds it from then on. The slot keeps that count, and any other release
              // gives it back.
              if (ev.immediate) begin
                next.held = current.held - 9'd1;
                unbacked_sub = 7'd1;
              end else if (active) begin
                next.occupied[ev.slot] = 1'b0;
                next.ready[ev.slot] = 1'b0;
                next.unbacked = current.unbacked + 7'd1;
              end else begin
                unbacked_sub = 7'd1;
              end
              itt_remove = ev.hashed;
              set_credit = 1'b1;
              entry_returned = 1'b1;
            end
            // Submit the oldest delivered slot at once when it is the one that may now go
            SESS_GO: begin
              set_submit = 1'b1;
              if (submit_now) begin
                submit = 1'b1;
              end else begin
                next.go[ev.slot] = 1'b1;
              end
            end
            SESS_FREE: begin
              borrow_give = ev.borrowed;
              next.held = current.held - 9'd1;
              if (ev.retained) begin
                next.retained = current.retained - 9'd1;
              end
              itt_remove = ev.hashed;
              set_credit = 1'b1;
              entry_returned = 1'b1;
            end
            // A status has been sent on the event's connection
            default: begin
              next.retained = current.retained + 9'd1;
              set_credit = 1'b1;
              conn_seen = 1'b1;
            end
          endcase
        end

        // Deliver the ring head in CmdSN order
        CLASS_DELIVER: begin
          if (current.window != '0 && current.ready[deliver_slot]) begin
            deliver = 1'b1;
          end else begin
            clear_deliver = 1'b1;
          end
        end

        // Release the oldest delivered task once it may go
        CLASS_SUBMIT: begin
          if (current.lag != '0 && current.go[submit_slot]) begin
            submit = 1'b1;
          end else begin
            clear_submit = 1'b1;
          end
        end

        // Open window slots backed by the quota and by spare entries
        CLASS_CREDIT: begin
          clear_credit  = 1'b1;
          write_session = 1'b1;
          set_starved   = credit_short && !credit_yield;
          clear_starved = !credit_short;
          set_needy     = credit_needy && !credit_yield;
          clear_needy   = !credit_needy;
          set_deferred  = credit_yield && credit_want > current.window;
          if (allowed_credit) begin
            next.max = current.exp + sn_t'(credit_grant) - 1;
            next.window = credit_grant;
            next.unbacked = current.unbacked + (credit_grant - current.window);
            unbacked_add = credit_grant - current.window;
            push_mirror = 1'b1;
          end
        end

        // Send the NOP-In of a reopened window, if it is still owed
        CLASS_NOP: begin
          if (nop_window_due_q[ms]) begin
            nop_push = 1'b1;
            nop_work.conn = current.last_conn;
            nop_work.itt = ReservedTag;
            nop_work.sn = current.max;
            nop_work.kind = TXW_NOP_WINDOW;
            next_window_due = 1'b0;
            write_session = 1'b1;
            push_mirror = 1'b1;
          end
        end

        // Start a session under a new TSIH, or stop it, and hand back the entries it set aside
        CLASS_SETUP: begin
          if (!su.valid) begin
            write_session = 1'b1;
            push_mirror = 1'b1;
            next = '0;
            next_active = 1'b0;
            session_down = active;
            quota_change = 1'b1;
            unbacked_sub = current.unbacked;
            next_window_due = 1'b0;
            clear_deliver = 1'b1;
            clear_submit = 1'b1;
            clear_credit = 1'b1;
            clear_starved = 1'b1;
            clear_needy = 1'b1;
          end else if (!active || current.tsih != su.tsih) begin
            write_session = 1'b1;
            push_mirror = 1'b1;
            start_session = 1'b1;
            session_up = !active;
            quota_change = 1'b1;
            quota_new = su.quota;
            next = '0;
            next_active = 1'b1;
            next.tsih = su.tsih;
            next.exp = su.initial_cmd_sn;
            next.max = su.initial_cmd_sn + sn_t'(start_grant) - 1;
            next.window = start_grant;
            next.unbacked = start_grant;
            next.quota = su.quota;
            next.erl = su.erl;
            next.last_conn = su.conn;
            unbacked_add = start_grant;
            unbacked_sub = current.unbacked;
            next_window_due = 1'b0;
            clear_deliver = 1'b1;
            clear_submit = 1'b1;
            clear_credit = 1'b1;
            set_starved = start_short;
            clear_starved = !start_short;
            set_needy = start_needy;
            clear_needy = !start_needy;
          end
        end

        // Ping a connection whose entries wait only on its ExpStatSN while the window is closed
        // or another session is short of entries
        CLASS_PING: begin
          if (active && (current.window == '0 || needy_q != '0) && current.erl != 2'd0 &&
              retain_listed[execute_conn_q]) begin
            nop_push = 1'b1;
            nop_work.conn = execute_conn_q;
            nop_work.itt = ReservedTag;
            nop_work.sn = current.max;
            nop_work.kind = TXW_NOP_EXPSTATSN;
            ping_sent = 1'b1;
          end else begin
            ping_rearm = 1'b1;
          end
        end

        // Check and admit a request header
        default: begin
          pass_request.conn = head_conn;
          pass_request.session = hs;
          pass_request.immediate = head_immediate;
          pass_request.cmd_sn = head_cmd_sn;
          pass_request.itt = head_itt;
          pass_request.info = head_info;
          pass_request.params = head_params;
          if (head_info.login) begin
            // Take a Login Request in any session state, with its login slot and nothing else
            head_accept = 1'b1;
            pass_valid = 1'b1;
            pass_request.kind = ENG_LOGIN;
          end else if (header_needs_cfg && !header_running) begin
            head_accept = 1'b1;
            pass_valid = 1'b1;
            pass_request.kind = ENG_HDR_REPLY;
            pass_request.verdict = HDR_DISCARD;
          end else if (header_needs_cfg && head_ping_area) begin
            // The engine answers a ping from its ping area state. ExpStatSN travels in the CmdSN
            // field, because an immediate ping consumes no CmdSN.
            head_accept = 1'b1;
            pass_valid = 1'b1;
            write_session = 1'b1;
            next.quota = head_quota;
            quota_change = 1'b1;
            quota_new = head_quota;
            next.erl = head_params.erl;
            next.last_conn = head_conn;
            pass_request.kind = ENG_PING;
            pass_request.cmd_sn = head_exp_stat_sn;
          end else if (header_needs_cfg && header_wait_free && !header_no_storage) begin
            wait_free_set = 1'b1;
          end else if (header_needs_cfg) begin
            head_accept = 1'b1;
            pass_valid = 1'b1;
            write_session = 1'b1;
            next.quota = head_quota;
            quota_change = 1'b1;
            quota_new = head_quota;
            next.erl = head_params.erl;
            next.last_conn = head_conn;
            if (header_accept_cmd && !header_no_storage) begin
              free_pop = 1'b1;
              pass_request.kind = ENG_ALLOC;
              pass_request.task_index = free_task;
              itt_insert = 1'b1;
              if (head_kind == HDR_COMMAND && !head_info.fast) begin
                pass_request.verdict = HDR_TO_FIRMWARE;
              end else begin
                pass_request.verdict = HDR_ACCEPT;
              end
              if (head_immediate) begin
                next.held   = current.held + 9'd1;
                push_mirror = 1'b1;
                borrow_take = head_borrows;
              end else begin
                // Take the entry set aside for this slot
                next.occupied[header_slot] = 1'b1;
                next.ready[header_slot] = 1'b0;
                next.go[header_slot] = 1'b0;
                next.direct[header_slot] = !head_info.write_dir;
                next.unbacked = current.unbacked - 7'd1;
                unbacked_sub = 7'd1;
                slot_enable = 1'b1;
                slot_write = 1'b1;
                slot_index = header_slot;
              end
            end else begin
              // Hand a request without data to firmware, and reject an immediate request that
              // finds no entry to borrow
              pass_request.kind = ENG_HDR_REPLY;
              if (header_no_storage) begin
                pass_request.verdict = HDR_HEADER_TO_FIRMWARE;
              end else if (head_immediate && !head_info.nop_reply) begin
                pass_request.verdict = HDR_TOO_MANY_IMMEDIATE;
              end else begin
                pass_request.verdict = HDR_DISCARD;
              end
            end
          end else if (head_kind == HDR_DATA_OUT && head_ttt != ReservedTag) begin
            // Solicited Data-Out names its task in the Target Transfer Tag
            head_accept = 1'b1;
            pass_valid = 1'b1;
            pass_request.kind = ENG_LOOKUP;
            pass_request.task_index = head_ttt[TaskWidth-1:0];
            pass_request.generation = head_ttt[TaskWidth+3:TaskWidth];
            pass_request.check_generation = 1'b1;
            pass_request.found = head_ttt[31:TaskWidth+4] == '0;
          end else begin
            head_accept = 1'b1;
            pass_valid = 1'b1;
            pass_source = SOURCE_ITT;
            pass_request.kind = ENG_LOOKUP;
            pass_request.rdata = head_kind == HDR_RDATA;
            itt_lookup = 1'b1;
          end
        end
      endcase

      // Hand the ring head to the engine. A request that collects no data and has no older
      // slot waiting is submitted by the same engine step, so its slot is freed here.
      if (deliver) begin
        slot_enable = 1'b1;
        slot_index = deliver_slot;
        pass_valid = 1'b1;
        pass_source = SOURCE_SLOT;
        pass_request.kind = ENG_DELIVER;
        pass_request.session = ms;
        next.ready[deliver_slot] = 1'b0;
        next.exp = current.exp + 1;
        next.window = current.window - 7'd1;
        next.held = current.held + 9'd1;
        write_session = 1'b1;
        push_mirror = 1'b1;
        if (current.lag == '0 && current.direct[deliver_slot]) begin
          pass_request.submit = 1'b1;
          next.occupied[deliver_slot] = 1'b0;
          set_credit = 1'b1;
        end else begin
          next.lag   = current.lag + 7'd1;
          set_submit = 1'b1;
        end
      end

      // Hand the oldest delivered slot to the engine
      if (submit) begin
        slot_enable = 1'b1;
        slot_index = submit_slot;
        pass_valid = 1'b1;
        pass_source = SOURCE_SLOT;
        pass_request.kind = ENG_SUBMIT;
        pass_request.session = ms;
        next.occupied[submit_slot] = 1'b0;
        next.go[submit_slot] = 1'b0;
        next.lag = current.lag - 7'd1;
        write_session = 1'b1;
        set_credit = 1'b1;
      end

      // Track a closed window and the NOP-In its reopening owes
      if (write_session && next_active) begin
        if (next.window == '0) begin
          next.closed = 1'b1;
        end else if (next.closed) begin
          next.closed = 1'b0;
          next_window_due = 1'b1;
          push_mirror = 1'b1;
        end
      end
    end
  end

  // ITT table
  logic  lookup_found;
  task_t lookup_task;
  task_t slot_task;

  cw_task_itt u_itt (
      .clk          (clk),
      .rst_n        (rst_n),
      .probe_session(hs),
      .probe_itt    (head_itt),
      .insert       (itt_insert),
      .insert_task  (free_task),
      .remove       (itt_remove),
      .remove_task  (ev.task_index),
      .lookup       (itt_lookup),
      .lookup_found (lookup_found),
      .lookup_task  (lookup_task)
  );

  // Reorder ring slots hold task indices
  cw_sram_1p #(
      .Depth(SessCount * RingSlots),
      .Width(TaskWidth)
  ) u_slots (
      .clk       (clk),
      .enable    (slot_enable),
      .write     (slot_write),
      .address   ({ms, slot_index}),
      .write_data(free_task),
      .read_data (slot_task)
  );

  // Count the running sessions and their quotas
  always_comb begin
    running_next = running_q;
    if (session_up) begin
      running_next = running_q + 1'b1;
    end else if (session_down) begin
      running_next = running_q - 1'b1;
    end
    quota_sum_next = quota_sum_q;
    if (quota_change) begin
      quota_sum_next = quota_sum_q + QuotaSumWidth'(quota_new) - QuotaSumWidth'(quota_counted_q[ms]);
    end
    reserve_next = ReserveWidth'(unbacked_q) + ReserveWidth'(unbacked_add) +
        ReserveWidth'(release_pushed) - ReserveWidth'(unbacked_sub) + ReserveWidth'(SessCount) -
        ReserveWidth'(running_next);
    overbooked = quota_sum_next > QuotaSumWidth'(TaskCount);
  end

  // Form the share of a start in its pick cycle from the quota sum with the session's own quota
  // replaced by the new one, and from the running count it will have
  logic [QuotaSumWidth-1:0] start_quota_sum;
  logic  [RunningWidth-1:0] start_running;

  assign start_quota_sum = quota_sum_q - QuotaSumWidth'(quota_counted_q[setup_data.session]) +
      QuotaSumWidth'(setup_data.quota);
  assign start_running = active_q[setup_data.session] || running_q == RunningWidth'(SessCount) ?
      running_q : running_q + 1'b1;

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      start_share_q <= start_quota_sum > QuotaSumWidth'(TaskCount) ? ShareTable[start_running] :
          7'(RingSlots);
    end
  end

  // Update the scheduler bits
  logic [SessCount-1:0] credit_next;

  // Give starved sessions another try at credit whenever an entry returns to the free list, and
  // the sessions that yielded to them once none is short
  always_comb begin
    credit_next = credit_pending_q;
    if (entry_returned) begin
      credit_next = credit_next | starved_q;
    end
    if (starved_q == '0) begin
      credit_next = credit_next | deferred_q;
    end
    if (set_credit) begin
      credit_next[ms] = 1'b1;
    end else if (clear_credit) begin
      credit_next[ms] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= '0;
      deliver_pending_q <= '0;
      submit_pending_q <= '0;
      credit_pending_q <= '0;
      nop_window_due_q <= '0;
      starved_q <= '0;
      needy_q <= '0;
      deferred_q <= '0;
      running_q <= '0;
      quota_sum_q <= '0;
      share_q <= 7'(RingSlots);
      quota_counted_q <= '0;
      ping_closed_q <= '0;
      borrowed_q <= '0;
      unbacked_q <= '0;
      reserve_q <= ReserveWidth'(SessCount);
      reserve_start_q <= ReserveWidth'(SessCount - 1);
      wait_free_q <= 1'b0;
    end else begin
      if (execute_q && write_session) begin
        active_q[ms] <= next_active;
        nop_window_due_q[ms] <= next_window_due;
        ping_closed_q[ms] <= next_active && next.window == '0 && next.erl != 2'd0;
      end
      if (set_deliver) begin
        deliver_pending_q[ms] <= 1'b1;
      end else if (clear_deliver) begin
        deliver_pending_q[ms] <= 1'b0;
      end
      if (set_submit) begin
        submit_pending_q[ms] <= 1'b1;
      end else if (clear_submit) begin
        submit_pending_q[ms] <= 1'b0;
      end
      credit_pending_q <= credit_next;
      if (set_starved) begin
        starved_q[ms] <= 1'b1;
      end else if (clear_starved) begin
        starved_q[ms] <= 1'b0;
      end
      if (set_needy) begin
        needy_q[ms] <= 1'b1;
      end else if (clear_needy) begin
        needy_q[ms] <= 1'b0;
      end
      if (starved_q == '0) begin
        deferred_q <= '0;
      end
      if (set_deferred) begin
        deferred_q[ms] <= 1'b1;
      end
      running_q <= running_next;
      quota_sum_q <= quota_sum_next;
      share_q <= overbooked ? ShareTable[running_next] : 7'(RingSlots);
      if (quota_change) begin
        quota_counted_q[ms] <= quota_new;
      end
      // A header and an engine event never execute in the same cycle
      if (borrow_take) begin
        borrowed_q[head_conn] <= borrowed_q[head_conn] + 2'd1;
      end else if (borrow_give) begin
        borrowed_q[ev.conn] <= borrowed_q[ev.conn] - 2'd1;
      end
      unbacked_q <= CountWidth'(10'(unbacked_q) + 10'(unbacked_add) + 10'(release_pushed) -
          10'(unbacked_sub));
      reserve_q <= reserve_next;
      reserve_start_q <= running_next == RunningWidth'(SessCount) ? reserve_next :
          reserve_next - 1'b1;
      if (wait_free_set) begin
        wait_free_q <= 1'b1;
      end else if (free_count != '0 || head_accept) begin
        wait_free_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ExpStatSN pings
  // ---------------------------------------------------------------------------
  // A connection is armed while it may be pinged: at first, after a status has left for pdutx on
  // it since its last ping left, and two ticks of the 65,536-cycle timer after its last ping. The
  // work output is the one point where pings and statuses of a connection take their wire order,
  // so only one ping is between the window and that output at a time. A ping candidate is loaded
  // from registered request bits only while the candidate register is empty, so neither the
  // arbiter nor the class pick lies on the other's path.
  logic [ConnCount-1:0] conn_closed;
  logic                 entries_short;
  logic [ConnCount-1:0] ping_request;
  logic [ConnCount-1:0] ping_grant;
  conn_t                ping_pick;
  logic                 ping_any;
  logic                 ping_load;
  logic                 ping_taken;
  logic                 ping_tick;
  logic                 status_out;
  logic                 ping_out;
  logic [ConnCount-1:0] armed_next;
  logic [ConnCount-1:0] aged_next;

  always_comb begin
    for (int unsigned conn = 0; conn < ConnCount; conn++) begin
      conn_closed[conn] = ping_closed_q[conn_session_q[conn]];
    end
  end

  assign entries_short = needy_q != '0;
  assign ping_request = ping_due_q & ping_armed_q;
  assign ping_taken = pick_valid && pick_class == CLASS_PING;
  assign ping_load = ping_any && !ping_valid_q && !ping_flight_q;
  assign status_out = work_sent &&
      work_sent_kind inside {TXW_STATUS, TXW_DATA_IN, TXW_NOP_REPLY, TXW_PING_ECHO};
  assign ping_out = work_sent && work_sent_kind == TXW_NOP_EXPSTATSN;
  assign ping_tick = ping_timer_q == '1;

  cw_arbiter #(
      .Count(ConnCount)
  ) u_ping_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ping_request),
      .advance    (ping_load),
      .grant      (ping_grant),
      .grant_index(ping_pick),
      .grant_valid(ping_any)
  );

  // Disarm a connection when it becomes the candidate and when its ping leaves, so a status that
  // left ahead of the ping re-arms nothing
  always_comb begin
    armed_next = ping_armed_q;
    aged_next  = ping_aged_q;
    if (ping_tick) begin
      armed_next = ping_armed_q | ping_aged_q;
      aged_next  = ~ping_armed_q & ~ping_aged_q;
    end
    if (status_out) begin
      armed_next[work_sent_conn] = 1'b1;
    end
    if (ping_out) begin
      armed_next[work_sent_conn] = 1'b0;
      aged_next[work_sent_conn]  = 1'b0;
    end
    if (ping_load) begin
      armed_next[ping_pick] = 1'b0;
    end
    if (ping_rearm) begin
      armed_next[execute_conn_q] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ping_armed_q <= '1;
      ping_aged_q <= '0;
      ping_due_q <= '0;
      ping_wait_q <= 1'b0;
      ping_timer_q <= '0;
      ping_valid_q <= 1'b0;
      ping_flight_q <= 1'b0;
    end else begin
      ping_armed_q <= armed_next;
      ping_aged_q <= aged_next;
      ping_due_q <= retain_listed & (conn_closed | {ConnCount{entries_short}});
      ping_wait_q <= (retain_listed & (conn_closed | {ConnCount{entries_short}}) & ~ping_armed_q) !=
          '0;
      ping_timer_q <= ping_timer_q + 16'd1;
      if (ping_load) begin
        ping_valid_q <= 1'b1;
      end else if (ping_taken) begin
        ping_valid_q <= 1'b0;
      end
      if (ping_sent) begin
        ping_flight_q <= 1'b1;
      end else if (ping_out) begin
        ping_flight_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ping_load) begin
      ping_conn_q <= ping_pick;
      ping_session_q <= conn_session_q[ping_pick];
    end
    if (conn_seen) begin
      conn_session_q[ev.conn] <= ms;
    end
  end

  // Mirror the sequence state for pdutx and erl
  always_comb begin
    mirror_data = '0;
    mirror_data.tsih = next.tsih;
    mirror_data.exp_cmd_sn = next.exp;
    mirror_data.max_cmd_sn = next.max;
    mirror_data.entries_held = next.held;
    mirror_data.window_reserved = 9'(next.window);
    mirror_data.window_closed = next.closed;
    mirror_data.nop_reopen_due = next_window_due;
    mirror_data.valid = next_active;
  end
  assign mirror_push  = execute_q && push_mirror;
  assign mirror_index = ms;

  // ---------------------------------------------------------------------------
  // Pass stage: fill in RAM results and hand the request to the engine
  // ---------------------------------------------------------------------------
  logic         pass_q;
  source_e      pass_source_q;
  eng_request_t pass_request_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_q <= 1'b0;
    end else begin
      pass_q <= execute_q && pass_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (execute_q && pass_valid) begin
      pass_source_q  <= pass_source;
      pass_request_q <= pass_request;
    end
  end

  always_comb begin
    engine_request = pass_request_q;
    unique case (pass_source_q)
      SOURCE_SLOT: engine_request.task_index = slot_task;
      SOURCE_ITT: begin
        engine_request.task_index = lookup_task;
        engine_request.found = lookup_found;
      end
      default: ;
    endcase
  end
  assign engine_push = pass_q;

  logic unused;
  assign unused = ^{ev.session, su.session, ping_grant, start_session};

  // Keep the clock while a ping waits for its timer
  assign busy = execute_q || pass_q || deliver_pending_q != '0 || submit_pending_q != '0 ||
      credit_pending_q != '0 || nop_window_due_q != '0 || ping_valid_q || ping_flight_q ||
      ping_due_q != '0 || ping_wait_q;

endmodule
