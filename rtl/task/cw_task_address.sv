// Task buffer and login slot addresses

module cw_task_address
  import cw_pkg::*;
(
    input  logic    free_clk,
    // Each stage reads only its own configuration fields
    // verilator lint_off UNUSEDSIGNAL
    input  cw_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  task_t   stage_task,
    input  conn_t   stage_conn,
    output addr_t   buffer_addr,
    output addr_t   record_addr,
    output offset_t record_offset,
    output addr_t   login_record_addr,
    output addr_t   login_data_addr,
    output addr_t   ping_data_addr
);

  // The addresses are formed in the update stage from the registered task index and connection,
  // because the issue cycle has no time left for a shift and a 40-bit add behind the source
  // arbiter. The bases are registered as they come from the configuration port and the sums a
  // cycle later, both on the free-running clock, so they settle two cycles behind the
  // configuration whether or not the unit's clock runs.
  addr_t         buffer_base_q;
  logic    [4:0] buffer_shift_q;
  offset_t       record_offset_q;
  addr_t         record_base_q;
  addr_t         control_base_q;
  addr_t         login_data_base_q;
  addr_t         ping_data_base_q;
  addr_t         login_offset;

  always_ff @(posedge free_clk) begin
    buffer_base_q <= cfg.task_buffer_base;
    buffer_shift_q <= cfg.task_buffer_shift;
    control_base_q <= cfg.control_base;
  end

  // Add the record and login offsets to the registered bases
  always_ff @(posedge free_clk) begin
    record_offset_q <= (offset_t'(1) << buffer_shift_q) - offset_t'(HeaderRecordBytes);
    record_base_q <= buffer_base_q + (addr_t'(1) << buffer_shift_q) - addr_t'(HeaderRecordBytes);
    login_data_base_q <= control_base_q + addr_t'(LoginDataOffset);
    ping_data_base_q <= control_base_q + addr_t'(PingAreaOffset);
  end

  // Header record in the last bytes of the buffer
  assign buffer_addr = task_buffer_addr(buffer_base_q, buffer_shift_q, stage_task);
  assign record_offset = record_offset_q;
  assign record_addr = task_buffer_addr(record_base_q, buffer_shift_q, stage_task);

  // Login slot at the start of the connection's control area
  assign login_offset = addr_t'(stage_conn) << ControlAreaShift;
  assign login_record_addr = control_base_q + login_offset;
  assign login_data_addr = login_data_base_q + login_offset;

  // Ping area in the upper half of the control area
  assign ping_data_addr = ping_data_base_q + login_offset;

endmodule
