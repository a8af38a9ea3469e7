// TCP receive

module cw_tcprx
  import cw_pkg::*;
  import cw_tcprx_pkg::*;
(
    input  logic               clk,
    input  logic               free_clk,
    input  logic               rst_n,
    input  logic [ConnCount-1:0] rx_hold,
           cw_cfg_if.sink      cfg,
           cw_level_if.rx      time_base,
    output logic               busy,
           cw_msg_if.rx        rx_segment,
           cw_msg_if.tx        fs_read_req,
           cw_msg_if.rx        fs_read_data,
           cw_msg_if.tx        fs_release,
           cw_msg_if.tx        rx_chunk,
           cw_msg_if.tx        ack_fields,
           cw_msg_if.tx        rx_event,
           cw_msg_if.tx        timer_cmd,
           cw_msg_if.rx        conn_cmd,
           cw_msg_if.rx        erl_cmd,
           cw_msg_if.tx        event_out,
           cw_msg_if.tx        drop,
           cw_ctx_if.client    tcp_rx,
           cw_ctx_if.client    tcp_tx,
           cw_ctx_if.client    conn_cfg,
           cw_dma_rd_if.client dma_rd,
           cw_dma_wr_if.client dma_wr
);

  localparam int InFlightMax = 4;
  localparam int InFlightWidth = $clog2(InFlightMax + 1);
  localparam int HistoryDepth = 4;
  localparam int ShedWait = 4096;
  localparam int JobWaitWidth = $clog2(ShedWait);
  localparam logic [JobWaitWidth-1:0] JobWaitLast = JobWaitWidth'(ShedWait - 1);
  localparam int FifoCountWidth = $clog2(InFlightMax + 1);
  localparam logic [InFlightWidth-1:0] InFlightLimit = InFlightWidth'(InFlightMax);
  localparam logic [InFlightWidth-1:0] SegmentLimit = InFlightWidth'(InFlightMax - 1);
  localparam int ReportCountWidth = $clog2(ReportDepth + 1);

  typedef enum logic [1:0] {
    PORT_RX  = 2'd0,
    PORT_TX  = 2'd1,
    PORT_CFG = 2'd2
  } read_port_e;

  // --------------------------------------------------------------------------
  // Entry: segments, connection commands and drain reports share the pipeline
  // --------------------------------------------------------------------------
  logic [ConnCount-1:0] rx_hold_q;

  // Register the receive hold
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_hold_q <= '0;
    end else begin
      rx_hold_q <= rx_hold;
    end
  end

  logic    [   InFlightWidth-1:0] in_flight_q;
  logic                           report_take;
  logic                           report_waiting;
  report_t                        report_head;
  logic                           report_push;
  report_t                        report_entry;
  logic                           report_room;
  logic    [ReportCountWidth-1:0] report_count;
  logic    [   InFlightWidth-1:0] reports_in_flight_q;
  logic                           report_commit;
  logic                           turn_command_q;
  logic                           entry_open;
  logic                           segment_open;
  logic                           command_pick;
  logic                           segment_take;
  logic                           command_take;
  logic                           command_direct;
  logic                           command_queued;
  logic                           command_enter;
  conn_cmd_t                      command_q;
  logic                           command_waiting;
  logic                           command_valid;
  conn_cmd_t                      command_data;
  logic                           commit;
  item_t                          entry_item;
  logic                           wait_room;
  logic                           rx_room;
  logic                           tx_room;
  logic                           cfg_room;
  logic                           side_room;
  // Read only by the checker
  // verilator lint_off UNUSEDSIGNAL
  logic                           side_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic                           side_pop;
  ack_side_t                      side_push_data;
  ack_side_t                      side_head;
  logic    [  FifoCountWidth-1:0] side_count;

  logic                           issue_valid_q;
  item_t                          issue_item_q;
  logic    [                 2:0] issue_done_q;
  logic    [                 2:0] issue_now;
  logic                           issue_finish;
  logic                           take;
  logic                           take_finish;
  logic                           wait_push;
  item_t                          wait_item;

  // Take init_done from a flop, so that no port reaches the context requests through it. The level
  // rises once after reset, and no unit offers input to tcprx in the cycle it rises. This flop and
  // the configuration copies below run on the free-running clock to follow their sources while
  // the unit's clock is stopped.
  logic init_done_q;

  always_ff @(posedge free_clk) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= cfg.init_done;
    end
  end

  // Register the configuration fields, so that the expander's address adders and the
  // decision stages start at flops
  addr_t       reassembly_base_q;
  logic [4:0]  reassembly_shift_q;
  logic [31:0] delack_us_q;

  always_ff @(posedge free_clk) begin
    reassembly_base_q  <= cfg.cfg.reassembly_base;
    reassembly_shift_q <= cfg.cfg.reassembly_shift;
    delack_us_q        <= cfg.cfg.delack_us;
  end

  // Accept only with room for the item everywhere up to its commit. The FIFO
  // terms are implied by the in-flight limit and only guard against a change of it.
  assign entry_open = rst_n && init_done_q && !issue_valid_q &&
      in_flight_q < InFlightLimit && wait_room && rx_room && tx_room && cfg_room && side_room;
  // Keep the last place in flight for a report. A segment may wait at commit for a report place,
  // and places free only as reports enter, so without it a full pipeline can wait on itself.
  assign segment_open = entry_open && in_flight_q < SegmentLimit;
  // Reports go first. A command waits until no report is queued or in flight,
  // so a report never reaches a connection opened after it was raised.
  // A command of firmware in the register goes before segments, so segments taken after it are
  // handled after it. Otherwise the turn alternates only while both a segment and a stop of erl
  // wait, so a lone segment is taken in the cycle it arrives.
  assign report_take = entry_open && report_waiting;
  assign command_pick = !report_waiting && reports_in_flight_q == '0 &&
      (command_queued || turn_command_q || !rx_segment.valid);
  assign rx_segment.ready = segment_open && !report_waiting && !command_queued &&
      (!turn_command_q || !command_waiting);
  assign command_waiting = (command_queued || erl_cmd.valid) && reports_in_flight_q == '0;
  assign segment_take = rx_segment.valid && rx_segment.ready;
  assign command_enter = command_queued && segment_open && command_pick;
  assign command_take = command_enter || (erl_cmd.valid && erl_cmd.ready);

  // Take a command of firmware into a register, and drop CONN_FIN and CONN_UPDATE there, because
  // they leave the receive context as it is. Firmware waits for its commands while the receive
  // path may wait for firmware, so the take must not wait for the pipeline. A full register
  // still takes the commands that are dropped.
  assign command_direct = conn_cmd.data.op inside {CONN_FIN, CONN_UPDATE};
  assign conn_cmd.ready = rst_n && init_done_q && (!command_queued || command_direct);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_queued <= 1'b0;
    end else if (conn_cmd.valid && conn_cmd.ready && !command_direct) begin
      command_queued <= 1'b1;
    end else if (command_enter) begin
      command_queued <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (conn_cmd.valid && conn_cmd.ready && !command_direct) begin
      command_q <= conn_cmd.data;
    end
  end

  // The stops of erl share the command entry, after the commands of firmware
  assign erl_cmd.ready = segment_open && command_pick && !command_queued;
  assign command_valid = command_queued || erl_cmd.valid;
  assign command_data = command_queued ? command_q : erl_cmd.data;
  assign take = segment_take || command_take || report_take;

  cw_fifo #(
      .Width($bits(report_t)),
      .Depth(ReportDepth)
  ) u_report_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(report_push),
      .push_ready(report_room),
      .push_data (report_entry),
      .pop_valid (report_waiting),
      .pop_ready (report_take),
      .pop_data  (report_head),
      .count     (report_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reports_in_flight_q <= '0;
    end else begin
      reports_in_flight_q <= reports_in_flight_q + InFlightWidth'(report_take) -
          InFlightWidth'(report_commit);
    end
  end

  always_comb begin
    entry_item = '0;
    // Pick the item without the entry terms, because the pick steers the read
    // index of a take within the cycle
    if (report_waiting) begin
      entry_item.report = 1'b1;
      entry_item.segment.conn = report_head.conn;
      entry_item.segment.seq = report_head.deliver_ptr;
    end else if (command_valid && command_pick) begin
      entry_item.command = 1'b1;
      entry_item.op = command_data.op;
      entry_item.segment.conn = command_data.conn;
    end else begin
      // Judge a frame cut at a full store as a segment without data
      entry_item.segment = '{
          conn: rx_segment.data.conn,
          seq: rx_segment.data.seq,
          ack: rx_segment.data.ack,
          flags: rx_segment.data.flags,
          ts_present: rx_segment.data.ts_present,
          ts_val: rx_segment.data.ts_val,
          payload_addr: rx_segment.data.payload_addr,
          payload_len: rx_segment.data.in_store ? rx_segment.data.payload_len : '0,
          frame_id: rx_segment.data.frame_id,
          in_store: rx_segment.data.in_store
      };
    end
  end

  // Park the fields that only the ACK fields carry until the segment commits.
  // This queue and the wide ones below sit in register file macros although
  // they are below the flop limit, because as flops every bit also costs a
  // write multiplexer and a share of the read multiplexer.
  assign side_push_data = '{
          window: rx_segment.data.window,
          sent_len: rx_segment.data.payload_len,
          ts_ecr: rx_segment.data.ts_ecr,
          sack_count: rx_segment.data.sack_count,
          sack: rx_segment.data.sack
      };

  cw_fifo #(
      .Width($bits(ack_side_t)),
      .Depth(InFlightMax),
      .Macro(1'b1)
  ) u_side_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(segment_take),
      .push_ready(side_room),
      .push_data (side_push_data),
      .pop_valid (side_valid),
      .pop_ready (side_pop),
      .pop_data  (side_head),
      .count     (side_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_command_q <= 1'b0;
      in_flight_q <= '0;
    end else begin
      turn_command_q <= !turn_command_q;
      in_flight_q <= in_flight_q + InFlightWidth'(take) -
          InFlightWidth'(commit);
    end
  end

  // --------------------------------------------------------------------------
  // Context reads, one item at a time on three ports
  // --------------------------------------------------------------------------
  logic    [HistoryDepth-1:0] history_valid_q;
  conn_t   [HistoryDepth-1:0] history_conn_q;
  rx_ctx_t                    history_data_q  [HistoryDepth];
  logic    request_valid_q;
  logic    request_older_q;
  logic    request_load;
  logic    write_valid_q;

  // A write-back waits in the request register and goes first. The reads are offered in the cycle
  // of the take whenever no write-back waits, and from the issue stage until ctx takes them.
  // A read that is offered stays offered until ctx takes it, and a write-back raised meanwhile
  // waits behind it, which the write-back history covers.
  // The request register holds no data of its own. Its write-back is the newest history entry,
  // or the one after it once a later item has committed, because that item's write-back then
  // waits behind it and no third commit can happen meanwhile.
  logic direct_read;
  logic read_offered_q;

  assign request_load = (!request_valid_q || tcp_rx.req_ready) && !direct_read;
  assign direct_read = !request_valid_q && ((issue_valid_q && !issue_done_q[PORT_RX] &&
      (!write_valid_q || read_offered_q)) || (take && !write_valid_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_offered_q <= 1'b0;
    end else begin
      read_offered_q <= direct_read && !tcp_rx.req_ready;
    end
  end
  assign issue_now[PORT_RX] = direct_read && tcp_rx.req_ready;
  assign issue_now[PORT_TX] = tcp_tx.req_valid && tcp_tx.req_ready;
  assign issue_now[PORT_CFG] = conn_cfg.req_valid && conn_cfg.req_ready;
  assign issue_finish = issue_valid_q && ((issue_done_q | issue_now) == 3'b111);

  // An item whose three reads all leave in the cycle of its take skips the issue stage
  assign take_finish = take && issue_now == 3'b111;
  assign wait_push = issue_finish || take_finish;
  assign wait_item = issue_valid_q ? issue_item_q : entry_item;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
      issue_done_q  <= '0;
    end else if (take) begin
      issue_valid_q <= !take_finish;
      issue_done_q  <= issue_now;
    end else if (issue_finish) begin
      issue_valid_q <= 1'b0;
    end else begin
      issue_done_q <= issue_done_q | issue_now;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      issue_item_q <= entry_item;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
      request_older_q <= 1'b0;
    end else if (request_load) begin
      request_valid_q <= write_valid_q;
      request_older_q <= 1'b0;
    end else if (commit) begin
      request_older_q <= 1'b1;
    end
  end

  assign tcp_rx.req_valid = request_valid_q || direct_read;
  assign tcp_rx.req_write = request_valid_q;
  assign tcp_rx.req_index = request_valid_q ? (request_older_q ? history_conn_q[1] :
      history_conn_q[0]) : wait_item.segment.conn;
  assign tcp_rx.req_data = tcp_rx_ctx_t'(request_older_q ? history_data_q[1] : history_data_q[0]);

  assign tcp_tx.req_valid = (issue_valid_q && !issue_done_q[PORT_TX]) || take;
  assign tcp_tx.req_write = 1'b0;
  assign tcp_tx.req_index = wait_item.segment.conn;
  assign tcp_tx.req_data = '0;

  assign conn_cfg.req_valid = (issue_valid_q && !issue_done_q[PORT_CFG]) || take;
  assign conn_cfg.req_write = 1'b0;
  assign conn_cfg.req_index = wait_item.segment.conn;
  assign conn_cfg.req_data = '0;

  // --------------------------------------------------------------------------
  // Items waiting for their reads, and the responses
  // --------------------------------------------------------------------------
  item_t                          wait_head;
  logic                           wait_valid;
  logic                           join_fire;
  logic      [FifoCountWidth-1:0] wait_count;
  rx_ctx_t                        rx_head;
  logic                           rx_head_valid;
  logic      [FifoCountWidth-1:0] rx_count;
  tx_view_t                       tx_head;
  logic                           tx_head_valid;
  logic      [FifoCountWidth-1:0] tx_count;
  cfg_view_t                      cfg_head;
  logic                           cfg_head_valid;
  logic      [FifoCountWidth-1:0] cfg_count;
  tx_view_t                       tx_response;
  cfg_view_t                      cfg_response;

  cw_fifo #(
      .Width($bits(item_t)),
      .Depth(InFlightMax),
      .Macro(1'b1)
  ) u_wait_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wait_push),
      .push_ready(wait_room),
      .push_data (wait_item),
      .pop_valid (wait_valid),
      .pop_ready (join_fire),
      .pop_data  (wait_head),
      .count     (wait_count)
  );

  // Responses have no ready, and the in-flight limit keeps these from filling
  cw_fifo #(
      .Width($bits(rx_ctx_t)),
      .Depth(InFlightMax),
      .Macro(1'b1)
  ) u_rx_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tcp_rx.rsp_valid),
      .push_ready(rx_room),
      .push_data (rx_ctx_t'(tcp_rx.rsp_data)),
      .pop_valid (rx_head_valid),
      .pop_ready (join_fire),
      .pop_data  (rx_head),
      .count     (rx_count)
  );

  assign tx_response = '{
          snd_max: tcp_tx.rsp_data.snd_max,
          last_ack_sent: tcp_tx.rsp_data.last_ack_sent
      };

  cw_fifo #(
      .Width($bits(tx_view_t)),
      .Depth(InFlightMax)
  ) u_tx_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tcp_tx.rsp_valid),
      .push_ready(tx_room),
      .push_data (tx_response),
      .pop_valid (tx_head_valid),
      .pop_ready (join_fire),
      .pop_data  (tx_head),
      .count     (tx_count)
  );

  assign cfg_response = '{
          irs: conn_cfg.rsp_data.irs,
          peer_ts_recent: conn_cfg.rsp_data.peer_ts_recent,
          mss: conn_cfg.rsp_data.mss,
          snd_wscale: conn_cfg.rsp_data.snd_wscale,
          ts_enabled: conn_cfg.rsp_data.ts_enabled,
          sack_enabled: conn_cfg.rsp_data.sack_enabled
      };

  cw_fifo #(
      .Width($bits(cfg_view_t)),
      .Depth(InFlightMax)
  ) u_cfg_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(conn_cfg.rsp_valid),
      .push_ready(cfg_room),
      .push_data (cfg_response),
      .pop_valid (cfg_head_valid),
      .pop_ready (join_fire),
      .pop_data  (cfg_head),
      .count     (cfg_count)
  );

  // --------------------------------------------------------------------------
  // Join, with forwarding of recent write-backs
  // --------------------------------------------------------------------------
  logic    [             2:0] stage_valid;
  conn_t   [             2:0] stage_conn;
  logic                       hazard;
  logic                       advance;
  logic                       decide_valid;
  result_t                    decide_result;
  logic                       can_commit;
  rx_ctx_t                    join_context;

  // Hold a segment back while an older one of its connection is deciding
  always_comb begin
    hazard = 1'b0;
    for (int stage = 0; stage < 3; stage++) begin
      if (stage_valid[stage] && stage_conn[stage] == wait_head.segment.conn) begin
        hazard = 1'b1;
      end
    end
  end

  assign advance = !decide_valid || can_commit;
  assign join_fire = advance && wait_valid && rx_head_valid && tx_head_valid &&
      cfg_head_valid && !hazard;

  // A read may have passed a write-back still queued, so take the newest copy
  always_comb begin
    join_context = rx_head;
    for (int entry = HistoryDepth - 1; entry >= 0; entry--) begin
      if (history_valid_q[entry] && history_conn_q[entry] == wait_head.segment.conn) begin
        join_context = history_data_q[entry];
      end
    end
  end

  cw_tcprx_decide u_decide (
      .clk             (clk),
      .rst_n           (rst_n),
      .advance         (advance),
      .in_valid        (join_fire),
      .in_item         (wait_head),
      .in_context      (join_context),
      .in_tx           (tx_head),
      .in_cfg          (cfg_head),
      .in_side         (side_head),
      .now_us          (time_base.data.now_us),
      .delack_us       (delack_us_q),
      .reassembly_shift(reassembly_shift_q),
      .hold            (rx_hold_q),
      .stage_valid     (stage_valid),
      .stage_conn      (stage_conn),
      .out_valid       (decide_valid),
      .out_result      (decide_result)
  );

  // --------------------------------------------------------------------------
  // Commit: write-back and every message of the item in one cycle
  // --------------------------------------------------------------------------
  logic                             ack_room;
  logic                             event_room;
  logic                             drop_room;
  logic                             timer_room;
  logic                             conn_event_room;
  logic                             job_room;
  logic        [  JobWaitWidth-1:0] job_wait_q;
  logic                             shedding_q;
  logic                             shed;
  logic                             payload_room;
  logic                             release_room;
  logic                             deliver_busy;
  logic                             extent_ready;
  logic                             quiet;
  logic        [FifoCountWidth-1:0] ack_count;
  logic        [               1:0] event_count;
  logic        [               1:0] drop_count;
  logic        [               1:0] timer_count;
  logic        [               1:0] conn_event_count;
  logic        [               3:0] drop_data;
  conn_event_t                      conn_event;

  // Shed the payload of segments once one has waited ShedWait cycles for job room or an extent
  // place, until room opens. A shed segment leaves the context as it was, releases its frame and is
  // counted as DROP_STORE_FULL, but its ACK fields still go to tcptx. Without this, a stalled pdurx
  // or a long receive hold stops every connection's ACKs here, and the ACKs can be what pdurx and
  // the hold wait for.
  assign payload_room = job_room && (extent_ready || !decide_result.send_extent);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_wait_q <= '0;
      shedding_q <= 1'b0;
    end else if (payload_room) begin
      job_wait_q <= '0;
      shedding_q <= 1'b0;
    end else if (decide_valid && decide_result.send_job) begin
      if (job_wait_q == JobWaitLast) begin
        shedding_q <= 1'b1;
      end else begin
        job_wait_q <= job_wait_q + 1'b1;
      end
    end
  end

  assign shed = shedding_q && decide_result.send_job && !decide_result.command &&
      !decide_result.report;

  assign can_commit = !write_valid_q && ack_room && event_room && drop_room && timer_room &&
      conn_event_room && (job_room || shed || !decide_result.send_job) && release_room &&
      (extent_ready || shed || !decide_result.send_extent) &&
      (quiet || !decide_result.needs_quiet);
  assign commit = decide_valid && can_commit;

  assign report_commit = commit && decide_result.report;
  assign side_pop = commit && !decide_result.command && !decide_result.report;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else if (commit) begin
      write_valid_q <= decide_result.write_context && !shed;
    end else if (request_load) begin
      write_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_valid_q <= '0;
    end else if (commit) begin
      history_valid_q <= {history_valid_q[HistoryDepth-2:0], !shed};
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      history_conn_q[0] <= decide_result.conn;
      history_data_q[0] <= decide_result.rx_context;
      for (int entry = 1; entry < HistoryDepth; entry++) begin
        history_conn_q[entry] <= history_conn_q[entry-1];
        history_data_q[entry] <= history_data_q[entry-1];
      end
    end
  end

  cw_fifo #(
      .Width($bits(ack_fields_t)),
      .Depth(InFlightMax),
      .Macro(1'b1)
  ) u_ack_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(commit && decide_result.send_ack_fields),
      .push_ready(ack_room),
      .push_data (decide_result.ack),
      .pop_valid (ack_fields.valid),
      .pop_ready (ack_fields.ready),
      .pop_data  (ack_fields.data),
      .count     (ack_count)
  );

  cw_fifo #(
      .Width($bits(rx_event_t)),
      .Depth(2)
  ) u_event_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(commit && decide_result.send_event && !shed),
      .push_ready(event_room),
      .push_data (decide_result.rx_event),
      .pop_valid (rx_event.valid),
      .pop_ready (rx_event.ready),
      .pop_data  (rx_event.data),
      .count     (event_count)
  );

  cw_fifo #(
      .Width($bits(drop_reason_e)),
      .Depth(2)
  ) u_drop_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(commit && (decide_result.send_drop || shed)),
      .push_ready(drop_room),
      .push_data (shed ? DROP_STORE_FULL : decide_result.drop),
      .pop_valid (drop.valid),
      .pop_ready (drop.ready),
      .pop_data  (drop_data),
      .count     (drop_count)
  );

  assign drop.data  = drop_reason_e'(drop_data);
  assign conn_event = '{conn: decide_result.conn, kind: decide_result.conn_event};

  cw_fifo #(
      .Width($bits(timer_cmd_t)),
      .Depth(2)
  ) u_timer_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(commit && decide_result.send_timer && !shed),
      .push_ready(timer_room),
      .push_data (decide_result.timer),
      .pop_valid (timer_cmd.valid),
      .pop_ready (timer_cmd.ready),
      .pop_data  (timer_cmd.data),
      .count     (timer_count)
  );

  cw_fifo #(
      .Width($bits(conn_event_t)),
      .Depth(2)
  ) u_conn_event_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(commit && decide_result.send_conn_event && !shed),
      .push_ready(conn_event_room),
      .push_data (conn_event),
      .pop_valid (event_out.valid),
      .pop_ready (event_out.ready),
      .pop_data  (event_out.data),
      .count     (conn_event_count)
  );

  // --------------------------------------------------------------------------
  // Frame store reads, reassembly writes and the drain
  // --------------------------------------------------------------------------
  logic                read_push;
  logic                read_room;
  read_piece_t         read_piece;
  logic                dram_valid;
  logic                dram_ready;
  fs_read_data_t       dram_beat;
  logic                dram_first;
  logic          [3:0] dram_offset;
  logic                drain_want;
  logic                drain_valid;
  logic                drain_ready;
  rx_chunk_t           drain_beat;
  logic                deliver_done;
  logic                write_push;
  logic                write_room;
  write_piece_t        write_piece;
  logic                reassembly_busy;

  cw_tcprx_reassembly u_reassembly (
      .clk             (clk),
      .rst_n           (rst_n),
      .reassembly_base (reassembly_base_q),
      .reassembly_shift(reassembly_shift_q),
      .hold            (rx_hold_q),
      .commit_conn     (decide_result.conn),
      .stop_wait       (decide_valid && decide_result.needs_quiet),
      .stop_push       (commit && decide_result.needs_quiet),
      .job_push        (commit && decide_result.send_job && !shed),
      .job_room        (job_room),
      .job             (decide_result.job),
      .extent_push     (commit && decide_result.send_extent && !shed),
      .extent_ready    (extent_ready),
      .extent          (decide_result.extent),
      .read_push       (read_push),
      .read_room       (read_room),
      .read_piece      (read_piece),
      .dram_valid      (dram_valid),
      .dram_ready      (dram_ready),
      .dram_beat       (dram_beat),
      .dram_first      (dram_first),
      .dram_offset     (dram_offset),
      .deliver_done    (deliver_done),
      .write_push      (write_push),
      .write_room      (write_room),
      .write_piece     (write_piece),
      .chunk_open      (rx_chunk.ready),
      .drain_want      (drain_want),
      .drain_valid     (drain_valid),
      .drain_ready     (drain_ready),
      .drain_beat      (drain_beat),
      .report_push     (report_push),
      .report_room     (report_room),
      .report_entry    (report_entry),
      .report_take     (report_take),
      .dma_rd          (dma_rd),
      .dma_wr          (dma_wr),
      .quiet           (quiet),
      .busy            (reassembly_busy)
  );

  cw_tcprx_deliver u_deliver (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_push    (read_push),
      .read_room    (read_room),
      .read_piece   (read_piece),
      .release_push (commit && (decide_result.release_frame || shed)),
      .release_room (release_room),
      .release_frame(decide_result.frame_id),
      .fs_read_req  (fs_read_req),
      .fs_read_data (fs_read_data),
      .fs_release   (fs_release),
      .rx_chunk     (rx_chunk),
      .write_push   (write_push),
      .write_room   (write_room),
      .write_piece  (write_piece),
      .dram_valid   (dram_valid),
      .dram_ready   (dram_ready),
      .dram_beat    (dram_beat),
      .dram_first   (dram_first),
      .dram_offset  (dram_offset),
      .drain_want   (drain_want),
      .drain_valid  (drain_valid),
      .drain_ready  (drain_ready),
      .drain_beat   (drain_beat),
      .deliver_done (deliver_done),
      .busy         (deliver_busy)
  );


  // A take counts as busy, because its reads leave in the same cycle
  assign busy = take || command_queued || in_flight_q != '0 || issue_valid_q || request_valid_q ||
      write_valid_q || wait_count != '0 || rx_count != '0 || tx_count != '0 || cfg_count != '0 ||
      ack_count != '0 || event_count != '0 || drop_count != '0 || timer_count != '0 ||
      conn_event_count != '0 || side_count != '0 || deliver_busy || reassembly_busy || report_count != '0 ||
      reports_in_flight_q != '0;

endmodule
