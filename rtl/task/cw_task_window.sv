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
    input  hash_set_t           head_hash_set,
    input  cmd_info_t           head_info,
    input  task_params_t        head_params,
    // Only the session identity fields are needed here
    // verilator lint_off UNUSEDSIGNAL
    input  sess_cfg_t           head_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [ 8:0] head_quota,
    input  logic         [ 6:0] head_window,
    input  sn_t                 head_initial_max,
    // events from the task engine
    input  logic                event_valid,
    output logic                event_pop,
    input  sess_event_t         event_data,
    // free list
    input  logic                free_valid,
    input  task_t               free_task,
    output logic                free_pop,
    // requests to the task engine
    input  logic                engine_space,
    output logic                engine_push,
    output eng_request_t        engine_request,
    // session sequence mirror
    input  logic                mirror_space,
    output logic                mirror_push,
    output sess_t               mirror_index,
    output sess_seq_t           mirror_data,
    // NOP-In work
    input  logic                nop_space,
    output logic                nop_push,
    output tx_work_t            nop_work,
    output logic                busy
);

  typedef enum logic [1:0] {
    SOURCE_DIRECT = 2'd0,
    SOURCE_SLOT   = 2'd1,
    SOURCE_HASH   = 2'd2
  } source_e;

  // Scheduler bits
  logic          [ SessCount-1:0] active_q;
  logic          [ SessCount-1:0] deliver_pending_q;
  logic          [ SessCount-1:0] submit_pending_q;
  logic          [ SessCount-1:0] credit_pending_q;
  logic          [ SessCount-1:0] nop_window_due_q;
  logic          [ SessCount-1:0] nop_expstatsn_due_q;
  logic          [ ConnCount-1:0][1:0] borrowed_q;

  // Pick stage: one step a cycle, its session record read from the RAM
  logic                           pick_valid;
  window_class_e                  pick_class;
  sess_t                          pick_session;
  logic                           execute_q;
  window_class_e                  execute_class_q;
  sess_t                          execute_session_q;
  sess_event_t                    execute_event_q;
  logic                           execute_engine_q;
  logic                           header_in_flight;
  logic                           wait_free_q;

  // The header stays at the head until the execute stage accepts it, so it is picked once at a
  // time. A header that found no free entry waits for one instead of spinning.
  assign header_in_flight = execute_q && execute_class_q == CLASS_HEADER;

  cw_task_pick u_pick (
      .clk            (clk),
      .rst_n          (rst_n),
      .deliver_pending(deliver_pending_q),
      .submit_pending (submit_pending_q),
      .credit_pending (credit_pending_q),
      .nop_pending    (nop_window_due_q | nop_expstatsn_due_q),
      .event_valid    (event_valid),
      .event_session  (event_data.session),
      .head_valid     (head_valid),
      .head_blocked   (header_in_flight || (wait_free_q && !free_valid)),
      .head_session   (head_session),
      .engine_space   (engine_space),
      .mirror_space   (mirror_space),
      .nop_space      (nop_space),
      .pick_valid     (pick_valid),
      .pick_class     (pick_class),
      .pick_session   (pick_session)
  );

  // Take an event off its queue as it is picked
  assign event_pop = pick_valid && pick_class == CLASS_EVENT;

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
  logic header_activate;
  logic header_in_window;
  logic header_duplicate;
  logic header_accept_cmd;
  logic header_wait_free;
  sn_t header_offset;
  logic insert_ok;
  hash_loc_t insert_loc;

  assign hs = head_session;
  assign header_slot = head_cmd_sn[SlotWidth-1:0];
  assign header_needs_cfg = head_kind == HDR_COMMAND || head_kind == HDR_NON_SCSI;
  assign header_activate = head_cfg.valid && (!active || current.tsih != head_cfg.tsih);
  assign header_offset = head_cmd_sn - current.exp;
  assign header_in_window = header_offset[31:7] == '0 && header_offset[6:0] < current.window;
  assign header_duplicate = current.occupied[header_slot];

  // An immediate request may borrow up to two entries beyond the quota on each connection, of any
  // kind. RFC 7143 (section 4.2.2.1) asks for one Task Management and one other request, and an
  // immediate Task Management request has no data, so it needs no entry and both go to requests
  // with data. A borrowed entry is not backed by the quota sum, so an in-window command can then
  // wait for a free entry. A NOP-Out that answers a NOP-In borrows nothing and is dropped when no
  // entry is free, because it asks for no answer. A ping takes a free entry outside the two lent
  // ones, because its entry stays retained until ExpStatSN passes its echo, and the next ping of
  // the connection would find it still held.
  localparam int unsigned BorrowLimit = 2;
  localparam int unsigned ImmediateReserve = BorrowLimit * ConnPerSess;

  logic head_borrows;
  logic borrow_busy;
  logic header_no_storage;

  // An immediate Text, Task Management or Logout request without data takes no entry. pdurx
  // hands its header to firmware.
  assign header_no_storage = head_immediate && head_kind == HDR_NON_SCSI && !head_info.login &&
      head_info.fw_kind != EXC_NOP_OUT && head_info.dsl == '0;

  assign head_borrows = head_immediate && !head_info.nop_reply && !head_info.nop_ping;
  assign borrow_busy = head_borrows && borrowed_q[head_conn] == 2'(BorrowLimit);

  always_comb begin
    if (head_immediate) begin
      header_accept_cmd = 10'(current.window) + 10'(current.held) <
          10'(head_quota) + 10'(ImmediateReserve) && free_valid && !borrow_busy;
    end else begin
      header_accept_cmd = header_in_window && !header_duplicate;
    end
  end

  // An in-window request with no free entry is tried again once an entry is released
  assign header_wait_free = header_needs_cfg && head_cfg.valid && !header_activate &&
      !head_immediate && !head_info.login && header_accept_cmd && !free_valid;

  logic               allowed_credit;
  logic         [6:0] credit_allowed;
  slot_t              submit_slot;
  slot_t              deliver_slot;
  logic               next_window_due;
  logic               next_expstatsn_due;
  logic               next_active;
  logic               set_deliver;
  logic               clear_deliver;
  logic               set_submit;
  logic               clear_submit;
  logic               set_credit;
  logic               clear_credit;
  logic               push_mirror;
  logic               pass_valid;
  source_e            pass_source;
  eng_request_t       pass_request;
  logic               slot_enable;
  logic               slot_write;
  slot_t              slot_index;
  logic               hash_insert;
  logic               hash_remove;
  logic               hash_lookup;
  logic               wait_free_set;
  logic               borrow_take;
  logic               borrow_give;
  logic               deliver;
  logic               submit;
  logic               deliver_now;
  logic               submit_now;

  assign credit_allowed = allowed_slots(current.quota, current.held, current.lag);
  assign allowed_credit = credit_allowed > current.window;
  assign submit_slot = current.exp[SlotWidth-1:0] - current.lag[SlotWidth-1:0];
  assign deliver_slot = current.exp[SlotWidth-1:0];
  assign deliver_now = execute_engine_q && ev.slot == deliver_slot && current.window != '0;
  assign submit_now = execute_engine_q && ev.slot == submit_slot && current.lag != '0;

  always_comb begin
    next = current;
    next_window_due = nop_window_due_q[ms];
    next_expstatsn_due = nop_expstatsn_due_q[ms];
    next_active = active;
    set_deliver = 1'b0;
    clear_deliver = 1'b0;
    set_submit = 1'b0;
    clear_submit = 1'b0;
    set_credit = 1'b0;
    clear_credit = 1'b0;
    write_session = 1'b0;
    push_mirror = 1'b0;
    pass_valid = 1'b0;
    pass_source = SOURCE_DIRECT;
    pass_request = '0;
    slot_enable = 1'b0;
    slot_write = 1'b0;
    slot_index = '0;
    hash_insert = 1'b0;
    hash_remove = 1'b0;
    hash_lookup = 1'b0;
    head_accept = 1'b0;
    free_pop = 1'b0;
    nop_push = 1'b0;
    nop_work = '0;
    wait_free_set = 1'b0;
    borrow_take = 1'b0;
    borrow_give = 1'b0;
    deliver = 1'b0;
    submit = 1'b0;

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
            SESS_RELEASE: begin
              borrow_give = ev.borrowed;
              if (ev.immediate) begin
                next.held = current.held - 9'd1;
              end else begin
                next.occupied[ev.slot] = 1'b0;
                next.ready[ev.slot] = 1'b0;
              end
              hash_remove = ev.hashed;
              set_credit  = 1'b1;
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
              hash_remove = ev.hashed;
              set_credit  = 1'b1;
            end
            default: begin
              next.retained = current.retained + 9'd1;
              set_credit = 1'b1;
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

        // Open window slots backed by the quota
        CLASS_CREDIT: begin
          clear_credit  = 1'b1;
          write_session = 1'b1;
          if (allowed_credit) begin
            next.max = current.exp + sn_t'(credit_allowed) - 1;
            next.window = credit_allowed;
            push_mirror = 1'b1;
          end
        end

        // Send one NOP-In, if it is still owed
        CLASS_NOP: begin
          if (nop_window_due_q[ms] || nop_expstatsn_due_q[ms]) begin
            nop_push = 1'b1;
            nop_work.conn = current.last_conn;
            nop_work.itt = ReservedTag;
            nop_work.sn = current.max;
            write_session = 1'b1;
            push_mirror = 1'b1;
            if (nop_window_due_q[ms]) begin
              nop_work.kind   = TXW_NOP_WINDOW;
              next_window_due = 1'b0;
            end else begin
              nop_work.kind = TXW_NOP_EXPSTATSN;
              next_expstatsn_due = 1'b0;
              next.expstatsn_sent = 1'b1;
            end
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
          end else if (header_needs_cfg && !head_cfg.valid) begin
            head_accept = 1'b1;
            pass_valid = 1'b1;
            pass_request.kind = ENG_HDR_REPLY;
            pass_request.verdict = HDR_DISCARD;
          end else if (header_needs_cfg && header_activate) begin
            // Start the session at its first request, with the window of its quota
            write_session = 1'b1;
            push_mirror = 1'b1;
            next = '0;
            next_active = 1'b1;
            next.tsih = head_cfg.tsih;
            next.exp = head_cfg.initial_cmd_sn;
            next.max = head_initial_max;
            next.window = head_window;
            next.quota = head_quota;
            next.erl = head_params.erl;
            next.last_conn = current.last_conn;
            next_window_due = 1'b0;
            next_expstatsn_due = 1'b0;
            clear_deliver = 1'b1;
            clear_submit = 1'b1;
          end else if (header_wait_free) begin
            wait_free_set = 1'b1;
          end else if (header_needs_cfg) begin
            head_accept = 1'b1;
            pass_valid = 1'b1;
            write_session = 1'b1;
            next.quota = head_quota;
            next.erl = head_params.erl;
            next.last_conn = head_conn;
            if (header_accept_cmd && !header_no_storage) begin
              free_pop = 1'b1;
              pass_request.kind = ENG_ALLOC;
              pass_request.task_index = free_task;
              hash_insert = 1'b1;
              pass_request.hash = insert_loc;
              if (!insert_ok) begin
                pass_request.verdict = HDR_TASK_SET_FULL;
              end else if (head_kind == HDR_COMMAND && !head_info.fast) begin
                pass_request.verdict = HDR_TO_FIRMWARE;
              end else begin
                pass_request.verdict = HDR_ACCEPT;
              end
              pass_request.found = insert_ok;
              if (head_immediate) begin
                next.held   = current.held + 9'd1;
                push_mirror = 1'b1;
                borrow_take = head_borrows;
              end else begin
                next.occupied[header_slot] = 1'b1;
                next.ready[header_slot] = 1'b0;
                next.go[header_slot] = 1'b0;
                next.direct[header_slot] = !head_info.write_dir;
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
            pass_source = SOURCE_HASH;
            pass_request.kind = ENG_LOOKUP;
            hash_lookup = 1'b1;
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

      // Track a closed window and the NOP-In it owes
      if (write_session) begin
        if (next.window == '0) begin
          next.closed = 1'b1;
        end else if (next.closed) begin
          next.closed = 1'b0;
          next_window_due = 1'b1;
          next.expstatsn_sent = 1'b0;
          next_expstatsn_due = 1'b0;
          push_mirror = 1'b1;
        end
        if (next.window == '0 && next.retained != '0 && next.erl != 2'd0 &&
            !next.expstatsn_sent) begin
          next_expstatsn_due = 1'b1;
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
      .probe_set    (head_hash_set),
      .probe_session(hs),
      .probe_itt    (head_itt),
      .insert_ok    (insert_ok),
      .insert_loc   (insert_loc),
      .insert       (hash_insert),
      .insert_task  (free_task),
      .remove       (hash_remove),
      .remove_loc   (ev.hash),
      .lookup       (hash_lookup),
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

  // Update the scheduler bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= '0;
      deliver_pending_q <= '0;
      submit_pending_q <= '0;
      credit_pending_q <= '0;
      nop_window_due_q <= '0;
      nop_expstatsn_due_q <= '0;
      borrowed_q <= '0;
      wait_free_q <= 1'b0;
    end else begin
      if (execute_q && write_session) begin
        active_q[ms] <= next_active;
        nop_window_due_q[ms] <= next_window_due;
        nop_expstatsn_due_q[ms] <= next_expstatsn_due;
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
      if (set_credit) begin
        credit_pending_q[ms] <= 1'b1;
      end else if (clear_credit) begin
        credit_pending_q[ms] <= 1'b0;
      end
      // A header and an engine event never execute in the same cycle
      if (borrow_take) begin
        borrowed_q[head_conn] <= borrowed_q[head_conn] + 2'd1;
      end else if (borrow_give) begin
        borrowed_q[ev.conn] <= borrowed_q[ev.conn] - 2'd1;
      end
      if (wait_free_set) begin
        wait_free_q <= 1'b1;
      end else if (free_valid || head_accept) begin
        wait_free_q <= 1'b0;
      end
    end
  end

  // Mirror the sequence state for pdutx and erl
  always_comb begin
    mirror_data = '0;
    mirror_data.exp_cmd_sn = next.exp;
    mirror_data.max_cmd_sn = next.max;
    mirror_data.entries_held = next.held;
    mirror_data.window_reserved = 9'(next.window);
    mirror_data.window_closed = next.closed;
    mirror_data.nop_expstatsn_sent = next.expstatsn_sent;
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
      SOURCE_HASH: begin
        engine_request.task_index = lookup_task;
        engine_request.found = lookup_found;
      end
      default: ;
    endcase
  end
  assign engine_push = pass_q;

  logic unused;
  assign unused = ^ev.session;

  assign busy = execute_q || pass_q || deliver_pending_q != '0 || submit_pending_q != '0 ||
      credit_pending_q != '0 || nop_window_due_q != '0 || nop_expstatsn_due_q != '0;

endmodule
