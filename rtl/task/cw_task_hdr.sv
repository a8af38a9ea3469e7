// Task header intake

module cw_task_hdr
  import cw_pkg::*;
  import cw_task_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  cw_cfg_t             cfg,
    input  logic                enable,
    input  logic                req_valid,
    output logic                req_ready,
    input  hdr_req_t            req,
    output logic                cfg_req_valid,
    input  logic                cfg_req_ready,
    output sess_t               cfg_req_index,
    input  logic                cfg_rsp_valid,
    input  sess_cfg_t           cfg_rsp_data,
    output logic                head_valid,
    input  logic                head_accept,
    output hdr_kind_e           head_kind,
    output conn_t               head_conn,
    output sess_t               head_session,
    output logic                head_immediate,
    output sn_t                 head_cmd_sn,
    output logic         [31:0] head_itt,
    output logic         [31:0] head_ttt,
    output sn_t                 head_exp_stat_sn,
    output cmd_info_t           head_info,
    output task_params_t        head_params,
    output sess_cfg_t           head_cfg,
    output logic         [ 8:0] head_quota,
    output logic                busy
);

  localparam int unsigned QueueDepth = 4;

  typedef struct packed {
    hdr_req_t  req;
    cmd_info_t info;
    logic      needs_cfg;
  } queued_t;

  logic                                 in_valid;
  logic                                 in_pop;
  hdr_req_t                             in_data;
  logic      [                     1:0] in_count;
  logic                                 issue;
  logic                                 needs_cfg;
  queued_t                              queue_push;
  logic                                 queue_ready;
  logic                                 queue_valid;
  logic                                 queue_pop;
  queued_t                              queue_head;
  logic      [$clog2(QueueDepth+1)-1:0] queue_count;
  logic                                 rsp_valid;
  sess_cfg_t                            rsp_head;
  logic      [$clog2(QueueDepth+1)-1:0] rsp_count;
  logic                                 rsp_push_ready;
  cmd_info_t                            info;

  // Hold incoming headers that cannot go on in their own cycle
  logic                                 in_queued;
  hdr_req_t                             in_queued_data;
  logic                                 in_direct;

  cw_fifo #(
      .Width($bits(hdr_req_t)),
      .Depth(2)
  ) u_in (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(req_valid && !in_direct),
      .push_ready(req_ready),
      .push_data (req),
      .pop_valid (in_queued),
      .pop_ready (in_pop && in_queued),
      .pop_data  (in_queued_data),
      .count     (in_count)
  );

  assign in_valid  = in_queued || (req_valid && req_ready);
  assign in_data   = in_queued ? in_queued_data : req;
  assign in_direct = req_valid && req_ready && !in_queued && in_pop;

  // Decode the command fields
  cw_task_decode u_decode (
      .cfg (cfg),
      .req (in_data),
      .info(info)
  );

  // Read the session configuration for requests that carry a CmdSN
  assign needs_cfg = in_data.kind == HDR_COMMAND || in_data.kind == HDR_NON_SCSI;
  assign cfg_req_valid = in_valid && enable && needs_cfg && queue_ready;
  assign cfg_req_index = in_data.session;
  assign issue = in_valid && enable && queue_ready && (!needs_cfg || cfg_req_ready);
  assign in_pop = issue;

  assign queue_push.req = in_data;
  assign queue_push.info = info;
  assign queue_push.needs_cfg = needs_cfg;

  cw_fifo #(
      .Width($bits(queued_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue),
      .push_ready(queue_ready),
      .push_data (queue_push),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_head),
      .count     (queue_count)
  );

  // Catch every configuration response that is not taken in its own cycle; the queue bounds
  // the reads in flight
  logic      rsp_queued;
  sess_cfg_t rsp_queued_data;
  logic      rsp_direct;

  assign rsp_direct = !rsp_queued && cfg_rsp_valid && queue_pop && queue_head.needs_cfg;

  cw_fifo #(
      .Width($bits(sess_cfg_t)),
      .Depth(QueueDepth)
  ) u_rsp (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cfg_rsp_valid && !rsp_direct),
      .push_ready(rsp_push_ready),
      .push_data (cfg_rsp_data),
      .pop_valid (rsp_queued),
      .pop_ready (queue_pop && queue_head.needs_cfg && rsp_queued),
      .pop_data  (rsp_queued_data),
      .count     (rsp_count)
  );

  assign rsp_valid = rsp_queued || cfg_rsp_valid;
  assign rsp_head  = rsp_queued ? rsp_queued_data : cfg_rsp_data;

  // Head register: session parameters and the CmdSN offset
  logic               head_q;
  queued_t            entry_q;
  sess_cfg_t          cfg_q;
  task_params_t       params_q;
  logic         [8:0] quota_q;
  logic               load;
  logic         [8:0] quota;
  task_params_t       params;
  offset_t            first_burst;
  offset_t            unsol_initial;
  logic               dsl_above_first;
  logic               dsl_above_xfer;
  logic               first_above_xfer;

  assign load = queue_valid && (!queue_head.needs_cfg || rsp_valid) && (!head_q || head_accept);
  assign queue_pop = load;

  // Work out the session limits for this request
  // Only the burst, data, ordering and quota fields are read here
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    sess_cfg_t source;
    source = queue_head.needs_cfg ? rsp_head : '0;
    quota = source.quota != '0 ? source.quota : cfg.default_quota[8:0];

    // Take the least of the immediate data, FirstBurstLength and the transfer length from three
    // compares side by side. Two compares in a row behind the session configuration response do
    // not fit in the cycle.
    dsl_above_first = queue_head.info.dsl > source.first_burst_len;
    dsl_above_xfer = queue_head.info.dsl > 24'(queue_head.info.xfer_len);
    first_above_xfer = source.first_burst_len > pdu_len_t'(queue_head.info.xfer_len);
    first_burst = first_above_xfer ? queue_head.info.xfer_len : offset_t'(source.first_burst_len);
    if (!dsl_above_first && !dsl_above_xfer) begin
      unsol_initial = offset_t'(queue_head.info.dsl);
    end else if (!dsl_above_first || first_above_xfer) begin
      unsol_initial = queue_head.info.xfer_len;
    end else begin
      unsol_initial = offset_t'(source.first_burst_len);
    end

    params.erl = source.erl;
    params.retain_seconds = source.retain_seconds;
    params.unsol_end = !queue_head.info.write_dir ? '0 :
        source.initial_r2t ? unsol_initial : first_burst;
    // Immediate data that the keys forbid is refused with the command
    params.immediate_ok = queue_head.info.dsl == '0 ||
        (source.immediate_data && queue_head.info.dsl <= source.first_burst_len);
    params.in_order = source.data_pdu_in_order && source.data_sequence_in_order;
    params.max_burst = source.max_burst_len == '0 || source.max_burst_len[23:20] != '0 ?
        offset_t'(1 << 20) : offset_t'(source.max_burst_len);
    params.max_outstanding = source.max_outstanding_r2t == '0 ? 4'd1 :
        source.max_outstanding_r2t > 16'd15 ? 4'd15 : source.max_outstanding_r2t[3:0];
  end
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= 1'b0;
    end else begin
      if (load) begin
        head_q <= 1'b1;
      end else if (head_accept) begin
        head_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      entry_q <= queue_head;
      cfg_q <= queue_head.needs_cfg ? rsp_head : '0;
      params_q <= params;
      quota_q <= quota;
    end
  end

  assign head_valid = head_q;
  assign head_kind = entry_q.req.kind;
  assign head_conn = entry_q.req.conn;
  assign head_session = entry_q.req.session;
  assign head_immediate = entry_q.req.immediate;
  assign head_cmd_sn = entry_q.req.cmd_sn;
  assign head_itt = entry_q.req.itt;
  assign head_ttt = entry_q.req.ttt;
  assign head_exp_stat_sn = {
    entry_q.req.bhs[8*28+:8], entry_q.req.bhs[8*29+:8], entry_q.req.bhs[8*30+:8],
    entry_q.req.bhs[8*31+:8]
  };
  assign head_info = entry_q.info;
  assign head_params = params_q;
  assign head_cfg = cfg_q;
  assign head_quota = quota_q;

  assign busy = in_valid || queue_valid || rsp_valid || head_q;

  // The FIFO counts are seen by the checker only
  logic unused;
  assign unused = ^{in_count, queue_count, rsp_count, rsp_push_ready, entry_q.req.bhs, entry_q.needs_cfg};

endmodule
