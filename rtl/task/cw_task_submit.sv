// Backend submission

module cw_task_submit
  import cw_pkg::*;
  import cw_task_pkg::*;
(
    input  logic                      clk,
    input  logic                      free_clk,
    input  logic                      rst_n,
    // Each stage reads only its own configuration fields
    // verilator lint_off UNUSEDSIGNAL
    input  cw_cfg_t                   cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      request_valid,
    output logic                      request_pop,
    input  backend_request_t          request,
    input  logic               [15:0] sq_head,
    output logic               [15:0] sq_tail,
    output logic                      stopped,
    output logic                      sense_valid,
    input  logic                      sense_pop,
    output backend_done_t             sense_done,
           cw_dma_wr_if.client        dma_wr,
    output logic                      busy
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned SqeBeats = 4;
  localparam int unsigned DoneDepth = 8;

  typedef struct packed {
    logic         doorbell;
    logic [15:0]  tail;
    backend_sqe_t sqe;
  } job_t;

  // What a write completion finishes, in request order
  typedef struct packed {
    logic       doorbell;
    logic       sense;
    task_t      task_index;
    logic [3:0] generation;
  } kind_t;

  logic     [15:0] mask;
  logic     [15:0] tail_q;
  logic     [15:0] done_tail_q;
  logic     [15:0] rung_tail_q;
  logic     [15:0] done_tail;
  logic            done_error;
  logic            kind_doorbell;
  logic            stopped_q;
  logic            sq_full;
  logic            make_doorbell;
  logic            doorbell_pending_q;
  logic            make_sqe;
  logic            make_sense;
  logic            make_job;
  job_t            new_job;
  logic            request_q;
  dma_req_t        request_data_q;
  logic            data_space;
  logic            done_space;

  // Hold the address bases in flops, so that no configuration input reaches an adder. They run on
  // the free-running clock to follow the configuration while the unit's clock is stopped.
  addr_t           buffer_base_q;
  logic     [ 4:0] buffer_shift_q;
  addr_t           sq_base_q;
  addr_t           sense_base_q;

  always_ff @(posedge free_clk) begin
    buffer_base_q <= cfg.task_buffer_base;
    buffer_shift_q <= cfg.task_buffer_shift;
    sq_base_q <= cfg.backend_sq_base;
    sense_base_q <= cfg.sense_base;
  end

  assign mask = (16'h1 << cfg.backend_sq_shift) - 16'h1;
  assign sq_full = ((tail_q + 16'h1) & mask) == (sq_head & mask);

  // Build the 64-byte entry with the epoch in its tag
  always_comb begin
    backend_sqe_t sqe;
    sqe = '0;
    sqe.opcode = request.opcode;
    sqe.tag.epoch = cfg.epoch;
    sqe.tag.generation = request.generation;
    sqe.tag.task_index = request.task_index;
    sqe.session = 8'(request.session);
    sqe.block_shift = 8'(cfg.lun_block_shift[request.lun]);
    sqe.namespace_id = cfg.lun_namespace[request.lun];
    sqe.lba = 64'(request.lba);
    sqe.blocks = request.blocks;
    sqe.buffer_addr = task_buffer_addr(buffer_base_q, buffer_shift_q, request.task_index);
    sqe.byte_count = request.byte_count;
    new_job.sqe = make_sense ? backend_sqe_t'(crc_error_sense()) : sqe;
    new_job.doorbell = make_doorbell;
    new_job.tail = tail_q;
  end

  // Follow every entry with its own doorbell. dma holds the doorbell until the entry's B response,
  // so the doorbell needs no wait here and leaves within cycles of that response.
  assign sq_tail = rung_tail_q;
  assign make_doorbell = doorbell_pending_q;
  // Hold new entries while the backend is disabled. Sense data goes to its own area and
  // needs neither a ring entry nor the backend.
  assign make_sqe = request_valid && !request.sense && !sq_full && !stopped_q && !cfg.stop &&
      cfg.backend_enable;
  assign make_sense = request_valid && request.sense && !stopped_q && !cfg.stop;
  assign make_job = (make_doorbell || make_sqe || make_sense) && (!request_q) && data_space &&
      done_space;
  assign request_pop = make_job && !make_doorbell;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_q <= '0;
      request_q <= 1'b0;
      doorbell_pending_q <= 1'b0;
    end else begin
      if (make_job && !make_doorbell && !make_sense) begin
        tail_q <= (tail_q + 16'h1) & mask;
      end
      if (make_job) begin
        doorbell_pending_q <= !make_doorbell && !make_sense;
      end
      if (make_job) begin
        request_q <= 1'b1;
      end else if (dma_wr.req_ready) begin
        request_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (make_job) begin
      request_data_q.addr <= make_doorbell ? cfg.backend_sq_doorbell :
          make_sense ? sense_base_q + (addr_t'(request.task_index) << 6) :
          sq_base_q + (addr_t'(tail_q) << 6);
      request_data_q.len <= make_doorbell ? dma_len_t'(4) : dma_len_t'(64);
      request_data_q.tag <= dma_tag_t'(make_doorbell);
      request_data_q.region <= make_doorbell ? REGION_BACKEND_DB :
          make_sense ? REGION_SENSE : REGION_BACKEND_SQ;
      request_data_q.conn <= make_sense ? request.conn : '0;
    end
  end

  assign dma_wr.req_valid = request_q;
  assign dma_wr.req = request_data_q;

  // Data beats follow in request order
  logic                            data_valid;
  job_t                            data_job;
  logic                            data_pop;
  logic                            data_ready;
  logic [$clog2(QueueDepth+1)-1:0] data_count;
  logic [                     1:0] beat_q;
  logic [                     3:0] doorbell_lane;
  logic [                     2:0] granted_q;

  cw_fifo #(
      .Width($bits(job_t)),
      .Depth(QueueDepth)
  ) u_data (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(make_job),
      .push_ready(data_ready),
      .push_data (new_job),
      .pop_valid (data_valid),
      .pop_ready (data_pop),
      .pop_data  (data_job),
      .count     (data_count)
  );

  assign data_space = data_count < ($clog2(QueueDepth + 1))'(QueueDepth);
  assign doorbell_lane = cfg.backend_sq_doorbell[3:0];

  // Send a job's data from the cycle its request is accepted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_q <= '0;
    end else begin
      granted_q <= granted_q + 3'(dma_wr.req_valid && dma_wr.req_ready) - 3'(data_pop);
    end
  end

  always_comb begin
    dma_wr.data_valid = data_valid && (granted_q != '0 || (dma_wr.req_valid && dma_wr.req_ready));
    dma_wr.data = '0;
    if (data_job.doorbell) begin
      dma_wr.data.data = axi_data_t'(32'(data_job.tail)) << (8 * doorbell_lane);
      dma_wr.data.strb = axi_strb_t'(16'h000F << doorbell_lane);
      dma_wr.data.last = 1'b1;
    end else begin
      dma_wr.data.data = data_job.sqe[int'(beat_q)*128+:128];
      dma_wr.data.strb = '1;
      dma_wr.data.last = beat_q == 2'(SqeBeats - 1);
    end
  end

  assign data_pop = dma_wr.data_valid && dma_wr.data_ready && dma_wr.data.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (dma_wr.data_valid && dma_wr.data_ready) begin
      beat_q <= dma_wr.data.last ? 2'd0 : beat_q + 2'd1;
    end
  end

  // Completions return in request order; a failed write stops every submission
  logic                           kind_valid;
  logic                           kind_ready;
  logic                           entry_done;
  logic [$clog2(DoneDepth+1)-1:0] kind_count;
  kind_t                          kind_push;
  kind_t                          kind_head;
  logic                           sense_push;
  backend_done_t                  sense_push_data;
  logic                           sense_ready;
  logic [$clog2(DoneDepth+1)-1:0] sense_count;

  assign kind_push = '{
      doorbell: make_doorbell,
      sense: make_sense,
      task_index: request.task_index,
      generation: request.generation
  };

  cw_fifo #(
      .Width($bits(kind_t)),
      .Depth(DoneDepth)
  ) u_kind (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(make_job),
      .push_ready(kind_ready),
      .push_data (kind_push),
      .pop_valid (kind_valid),
      .pop_ready (dma_wr.done_valid),
      .pop_data  (kind_head),
      .count     (kind_count)
  );

  assign kind_doorbell = kind_head.doorbell;

  // Keep room for the completion of every sense write in flight
  assign done_space = 5'(kind_count) + 5'(sense_count) < 5'(DoneDepth);

  // Answer a written sense entry like a backend completion with CHECK CONDITION. A failed
  // write drops the task's connection, and the completion without sense lets the task end.
  assign sense_push = dma_wr.done_valid && kind_head.sense;
  assign sense_push_data = '{
      task_index: kind_head.task_index,
      generation: kind_head.generation,
      status: ScsiCheckCondition,
      sense_len: dma_wr.done.error ? 8'd0 : CrcErrorSenseLength,
      residual: '0
  };

  cw_fifo #(
      .Width($bits(backend_done_t)),
      .Depth(DoneDepth)
  ) u_sense (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(sense_push),
      .push_ready(sense_ready),
      .push_data (sense_push_data),
      .pop_valid (sense_valid),
      .pop_ready (sense_pop),
      .pop_data  (sense_done),
      .count     (sense_count)
  );

  // Count completed entries, and take the tail of each doorbell that was written
  assign entry_done = dma_wr.done_valid && !dma_wr.done.error && !kind_doorbell &&
      !kind_head.sense && !stopped_q;
  assign done_error = dma_wr.done_valid && dma_wr.done.error && !kind_head.sense;
  assign done_tail  = entry_done ? (done_tail_q + 16'h1) & mask : done_tail_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_tail_q <= '0;
      rung_tail_q <= '0;
      stopped_q   <= 1'b0;
    end else begin
      if (done_error) begin
        stopped_q <= 1'b1;
      end
      if (dma_wr.done_valid && kind_doorbell && !done_error && !stopped_q) begin
        rung_tail_q <= done_tail_q;
      end
      done_tail_q <= done_tail;
    end
  end

  assign stopped = stopped_q;
  assign busy = request_q || data_valid || kind_valid || doorbell_pending_q || sense_valid;

  logic unused;
  assign unused = ^{data_ready, kind_ready, sense_ready, dma_wr.done.tag};

endmodule
