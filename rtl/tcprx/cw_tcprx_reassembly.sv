// Reassembly writes and the drain

module cw_tcprx_reassembly
  import cw_pkg::*;
  import cw_tcprx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input addr_t       reassembly_base,
    input logic  [4:0] reassembly_shift,

    // Receive hold by connection
    input logic [ConnCount-1:0] hold,

    // Connection of the item at commit, a stop there and its commit
    input conn_t commit_conn,
    input logic  stop_wait,
    input logic  stop_push,

    // Jobs and extents from the commit stage
    input  logic    job_push,
    output logic    job_room,
    input  job_t    job,
    input  logic    extent_push,
    output logic    extent_ready,
    input  extent_t extent,

    // Frame store reads and beats, through the reader
    output logic                read_push,
    input  logic                read_room,
    output read_piece_t         read_piece,
    input  logic                dram_valid,
    output logic                dram_ready,
    input  fs_read_data_t       dram_beat,
    input  logic                dram_first,
    input  logic          [3:0] dram_offset,
    input  logic                deliver_done,

    // Reassembly writes as their frame store reads leave
    input  logic         write_push,
    output logic         write_room,
    input  write_piece_t write_piece,

    // Drain chunks and reports
    input  logic      chunk_open,
    output logic      drain_want,
    output logic      drain_valid,
    input  logic      drain_ready,
    output rx_chunk_t drain_beat,
    output logic      report_push,
    input  logic      report_room,
    output report_t   report_entry,
    input  logic      report_take,

    cw_dma_rd_if.client dma_rd,
    cw_dma_wr_if.client dma_wr,

    output logic quiet,
    output logic busy
);

  localparam int OpenWidth = $clog2(ReportDepth + 1) + 1;

  // --------------------------------------------------------------------------
  // Job counters: an extent drains only after the jobs committed before it
  // --------------------------------------------------------------------------
  job_count_t                    deliver_open_q;
  job_count_t                    write_open_q;
  logic                          write_done;
  logic          [OpenWidth-1:0] extents_open_q;
  extent_entry_t                 extent_entry;
  logic                          extent_room;
  logic                          extent_merge;
  logic                          extent_lost;
  logic          [          1:0] extent_dropped;
  logic                          open_full;

  // Count the jobs still open, deliveries until their last beat leaves and
  // writes until their last completion
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deliver_open_q <= '0;
      write_open_q   <= '0;
    end else begin
      deliver_open_q <= deliver_open_q + job_count_t'(job_push && !job.write) -
          job_count_t'(deliver_done);
      write_open_q <= write_open_q + job_count_t'(job_push && job.write) - job_count_t'(write_done);
    end
  end

  assign extent_entry = '{
          extent: extent,
          deliver_wait: deliver_open_q - job_count_t'(deliver_done),
          write_wait: write_open_q + job_count_t'(job_push && job.write) - job_count_t'(write_done)
      };

  // Every open extent owns a place in the report queue, so a report never waits. An extent whose
  // drain read failed gets no report and gives its place back at once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      extents_open_q <= '0;
    end else begin
      extents_open_q <= extents_open_q + OpenWidth'(extent_push && !extent_merge) -
          OpenWidth'(report_take) - OpenWidth'(extent_lost) - OpenWidth'(extent_dropped);
    end
  end

  // A merged extent reports with the one it joins
  assign open_full = extents_open_q >= OpenWidth'(ReportDepth);
  assign extent_ready = extent_room && (extent_merge || !open_full);

  // --------------------------------------------------------------------------
  // Expander, writer and drain
  // --------------------------------------------------------------------------
  logic expand_busy;
  logic write_busy;
  logic  drain_busy;
  logic  drain_started;
  conn_t started_conn;

  cw_tcprx_expand u_expand (
      .clk             (clk),
      .rst_n           (rst_n),
      .reassembly_base (reassembly_base),
      .reassembly_shift(reassembly_shift),
      .job_push        (job_push),
      .job_room        (job_room),
      .job             (job),
      .read_push       (read_push),
      .read_room       (read_room),
      .read_piece      (read_piece),
      .busy            (expand_busy)
  );

  cw_tcprx_write u_write (
      .clk        (clk),
      .rst_n      (rst_n),
      .piece_push (write_push),
      .piece_room (write_room),
      .piece      (write_piece),
      .beat_valid (dram_valid),
      .beat_ready (dram_ready),
      .beat       (dram_beat),
      .beat_first (dram_first),
      .beat_offset(dram_offset),
      .dma_wr     (dma_wr),
      .job_done   (write_done),
      .busy       (write_busy)
  );

  cw_tcprx_drain u_drain (
      .clk             (clk),
      .rst_n           (rst_n),
      .reassembly_base (reassembly_base),
      .reassembly_shift(reassembly_shift),
      .hold            (hold),
      .open_full       (open_full),
      .stop_wait       (stop_wait),
      .stop_push       (stop_push),
      .stop_conn       (commit_conn),
      .chunk_open      (chunk_open),
      .extent_push     (extent_push),
      .extent_room     (extent_room),
      .extent_merge    (extent_merge),
      .extent          (extent_entry),
      .deliver_done    (deliver_done),
      .write_done      (write_done),
      .dma_rd          (dma_rd),
      .chunk_want      (drain_want),
      .chunk_valid     (drain_valid),
      .chunk_ready     (drain_ready),
      .chunk           (drain_beat),
      .started         (drain_started),
      .started_conn    (started_conn),
      .report_valid    (report_push),
      .report_ready    (report_room),
      .report          (report_entry),
      .extent_lost     (extent_lost),
      .extent_dropped  (extent_dropped),
      .busy            (drain_busy)
  );

  // A connection stops once every reassembly write is done and no chunk of it is half sent. Its
  // extents and issued pieces are dropped at the stop, so other drains are not waited for.
  assign quiet = write_open_q == '0 && !(drain_started && started_conn == commit_conn);

  assign busy = expand_busy || write_busy || drain_busy || write_open_q != '0 ||
      deliver_open_q != '0;

endmodule
