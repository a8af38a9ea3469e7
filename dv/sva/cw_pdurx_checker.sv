// PDU receive checker

module cw_pdurx_checker
  import cw_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  busy,
    input addr_t                 task_buffer_base,
    input logic            [4:0] task_buffer_shift,
    input logic                  chunk_valid,
    input logic                  chunk_ready,
    input rx_chunk_t             chunk,
    input logic                  request_valid,
    input logic                  request_ready,
    input hdr_req_t              request,
    input logic                  response_valid,
    input logic                  response_ready,
    input hdr_rsp_t              response,
    input logic                  end_valid,
    input logic                  end_ready,
    input pdu_end_t              end_message,
    input logic                  error_valid,
    input logic                  error_ready,
    input rx_error_t             error,
    input logic                  stopped_valid,
    input logic                  stopped_ready,
    input conn_t                 stopped_conn,
    input logic                  context_valid,
    input logic                  context_ready,
    input logic                  context_write,
    input conn_t                 context_index,
    input pdu_rx_ctx_t           context_data,
    input logic                  config_valid,
    input logic                  config_ready,
    input conn_t                 config_index,
    input logic                  dma_request_valid,
    input logic                  dma_request_ready,
    input dma_req_t              dma_request,
    input logic                  dma_data_valid,
    input logic                  dma_data_ready,
    input dma_write_data_t       dma_data,
    input logic            [7:0] dma_credit,
    input logic                  header_waiting,
    input conn_t                 header_conn,
    input hdr_kind_e             header_kind,
    input logic                  parse_running,
    input parse_phase_e          parse_phase,
    input pdu_len_t              parse_remaining,
    input logic            [2:0] skid_count,
    input logic                  firmware_valid
);

  localparam int unsigned MaxGroupBytes = 256;

  // Check that every producer holds its message until it is taken
  assert property (@(posedge clk) disable iff (!rst_n) request_valid && !request_ready |=>
      request_valid && $stable(
      request
  ))
  else $error("cw_pdurx: hdr_req changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) end_valid && !end_ready |=>
      end_valid && $stable(
      end_message
  ))
  else $error("cw_pdurx: pdu_end changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) error_valid && !error_ready |=>
      error_valid && $stable(
      error
  ))
  else $error("cw_pdurx: rx_error changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) stopped_valid && !stopped_ready |=>
      stopped_valid && $stable(
      stopped_conn
  ))
  else $error("cw_pdurx: stopped changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) context_valid && !context_ready |=>
      context_valid && $stable(
      {context_write, context_index, context_data}
  ))
  else $error("cw_pdurx: context request changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) config_valid && !config_ready |=>
      config_valid && $stable(
      config_index
  ))
  else $error("cw_pdurx: configuration read changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) dma_request_valid && !dma_request_ready |=>
      dma_request_valid && $stable(
      dma_request
  ))
  else $error("cw_pdurx: write request changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) dma_data_valid && !dma_data_ready |=>
      dma_data_valid && $stable(
      dma_data
  ))
  else $error("cw_pdurx: write data changed before it was taken");

  // Check the write stream against its requests
  assert property (@(posedge clk) disable iff (!rst_n) dma_data_valid |-> dma_credit != '0)
  else $error("cw_pdurx: write data ahead of its request");

  assert property (@(posedge clk) disable iff (!rst_n) dma_data_valid |-> dma_data.strb != '0)
  else $error("cw_pdurx: write beat without strobes");

  assert property (@(posedge clk) disable iff (!rst_n) dma_request_valid |->
      dma_request.len != '0 && dma_request.len <= dma_len_t'(MaxGroupBytes) &&
      (dma_request.addr >> 8) == ((dma_request.addr + addr_t'(dma_request.len) - 1'b1) >> 8))
  else $error("cw_pdurx: write request crosses a 256-byte line");

  assert property (@(posedge clk) disable iff (!rst_n) dma_request_valid |->
      dma_request.region inside {REGION_TASK_BUFFER, REGION_CONTROL})
  else $error("cw_pdurx: write request in a foreign region");

  // Check the neighbours' side of the contracts
  assert property (@(posedge clk) disable iff (!rst_n) chunk_valid |->
      chunk.keep != '0 && (chunk.keep & (chunk.keep + 1'b1)) == '0 && (chunk.last || &chunk.keep))
  else $error("cw_pdurx: chunk beat with a bad keep");

  assert property (@(posedge clk) disable iff (!rst_n) response_valid && response_ready |->
      response.conn == header_conn)
  else $error("cw_pdurx: hdr_rsp for another connection");

  assert property (@(posedge clk) disable iff (!rst_n) response_valid && response_ready &&
      header_kind != HDR_NON_SCSI && response.verdict inside {HDR_ACCEPT, HDR_TO_FIRMWARE} |->
      response.data_addr == task_buffer_addr(
      task_buffer_base, task_buffer_shift, response.task_index
  ))
  else $error("cw_pdurx: hdr_rsp address is not the task buffer");

  // Check the parser's own state
  assert property (@(posedge clk) disable iff (!rst_n) request_valid |-> header_waiting)
  else $error("cw_pdurx: hdr_req while the parser is not waiting for its header");

  assert property (@(posedge clk) disable iff (!rst_n) parse_running &&
      parse_phase != PARSE_STOPPED |-> parse_remaining != '0)
  else $error("cw_pdurx: parser in a phase with no bytes left");

  assert property (@(posedge clk) disable iff (!rst_n) firmware_valid |-> busy)
  else $error("cw_pdurx: fw_header offered while the unit is idle");

  assert property (@(posedge clk) disable iff (!rst_n) skid_count <= 3'd4)
  else $error("cw_pdurx: beat skid overflow");

  assert property (@(posedge clk) disable iff (!rst_n) request_valid || end_valid || error_valid ||
      stopped_valid || dma_request_valid || dma_data_valid || context_valid |-> busy)
  else $error("cw_pdurx: output pending while busy is low");

  // Check that no control is unknown out of reset
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        busy,
        chunk_ready,
        request_valid,
        response_ready,
        end_valid,
        error_valid,
        stopped_valid,
        context_valid,
        config_valid,
        dma_request_valid,
        dma_data_valid
      }
  ))
  else $error("cw_pdurx: unknown control");

endmodule

bind cw_pdurx cw_pdurx_checker u_cw_pdurx_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .busy             (busy),
    .task_buffer_base (cfg.cfg.task_buffer_base),
    .task_buffer_shift(cfg.cfg.task_buffer_shift),
    .chunk_valid      (rx_chunk.valid),
    .chunk_ready      (rx_chunk.ready),
    .chunk            (rx_chunk.data),
    .request_valid    (hdr_req.valid),
    .request_ready    (hdr_req.ready),
    .request          (hdr_req.data),
    .response_valid   (hdr_rsp.valid),
    .response_ready   (hdr_rsp.ready),
    .response         (hdr_rsp.data),
    .end_valid        (pdu_end.valid),
    .end_ready        (pdu_end.ready),
    .end_message      (pdu_end.data),
    .error_valid      (rx_error.valid),
    .error_ready      (rx_error.ready),
    .error            (rx_error.data),
    .stopped_valid    (stopped.valid),
    .stopped_ready    (stopped.ready),
    .stopped_conn     (stopped.data),
    .context_valid    (pdu_rx.req_valid),
    .context_ready    (pdu_rx.req_ready),
    .context_write    (pdu_rx.req_write),
    .context_index    (pdu_rx.req_index),
    .context_data     (pdu_rx.req_data),
    .config_valid     (conn_cfg.req_valid),
    .config_ready     (conn_cfg.req_ready),
    .config_index     (conn_cfg.req_index),
    .dma_request_valid(dma_wr.req_valid),
    .dma_request_ready(dma_wr.req_ready),
    .dma_request      (dma_wr.req),
    .dma_data_valid   (dma_wr.data_valid),
    .dma_data_ready   (dma_wr.data_ready),
    .dma_data         (dma_wr.data),
    .dma_credit       (u_place.credit_q),
    .header_waiting   (u_parse.mode_q == 2'd2 || u_parse.waiting_q[u_check.header_conn_q]),
    .header_conn      (u_check.header_conn_q),
    .header_kind      (u_check.header_kind),
    .parse_running    (u_parse.mode_q == 2'd1),
    .parse_phase      (u_parse.state_q.phase),
    .parse_remaining  (u_parse.state_q.remaining),
    .skid_count       (u_place.skid_count_q),
    .firmware_valid   (fw_header.valid)
);
