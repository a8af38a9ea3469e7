// TCP transmit headers and MAC output

module cw_tcptx_mac
  import cw_pkg::*;
  import cw_tcptx_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic [31:0] ts_now,

    // Staged frames
    input  logic               meta_valid,
    output logic               meta_ready,
    input  frame_meta_t        meta,
    input  logic               sum_valid,
    output logic               sum_ready,
    input  frame_sum_t         sum,
    input  logic               stage_write,
    input  stage_addr_t        stage_write_address,
    input  mac_data_t          stage_write_data,
    output logic               release_valid,
    output logic        [12:0] release_beats,

    // Receive context read at departure
    cw_ctx_if.client tcp_rx,
    input  logic [ConnCount-1:0] force_pending,
    input  logic [ConnCount-1:0] halted,
    input  logic                 open_valid,
    input  conn_t                open_conn,
    output logic    rx_read_valid,
    output conn_t   rx_read_conn,
    output logic    depart_valid,
    output depart_t depart,
    input  logic    depart_space,

    // MAC transmit
    output mac_data_t m_axis_tx_tdata,
    output mac_keep_t m_axis_tx_tkeep,
    output logic      m_axis_tx_tlast,
    output logic      m_axis_tx_tuser,
    output logic      m_axis_tx_tvalid,
    input  logic      m_axis_tx_tready,

    output logic payload_sent,
    output logic idle
);

  logic spare_ready_1;

  localparam int unsigned HeaderBytes = 128;
  localparam int unsigned PrepLead = 12;
  localparam int unsigned MetaDepth = 4;
  localparam int unsigned SumDepth = MetaDepth + 2;
  localparam int unsigned ReadAheadDepth = 4;
  localparam logic [15:0] WindowLimit = 16'hFFFF;
  localparam logic [7:0] ProtocolTcp = 8'd6;
  // Hold the sum of 30 words, a TCP header with 40 bytes of options, without overflow
  localparam int unsigned SumWidth = 21;

  typedef logic [HeaderBytes-1:0][7:0] header_t;

  typedef enum logic [3:0] {
    PREP_IDLE,
    PREP_READ,
    PREP_WAIT,
    PREP_WINDOW,
    PREP_SCALE,
    PREP_BUILD,
    PREP_SUM,
    PREP_FOLD,
    PREP_READY
  } prep_e;

  typedef enum logic [1:0] {
    STREAM_IDLE,
    STREAM_HEADER,
    STREAM_PAYLOAD,
    STREAM_FLUSH
  } stream_e;

  // Ones' complement sum of 16-bit big-endian words
  function automatic logic [SumWidth-1:0] sum_words(logic [63:0][7:0] bytes, int unsigned first,
                                                    int unsigned count);
    logic [SumWidth-1:0] total;
    total = '0;
    for (int unsigned word = 0; word < count; word++) begin
      total = total + SumWidth'({bytes[first+2*word], bytes[first+2*word+1]});
    end
    return total;
  endfunction

  function automatic logic [15:0] fold(logic [23:0] total);
    logic [16:0] once;
    once = 17'(total[15:0]) + 17'(total[23:16]);
    return once[15:0] + 16'(once[16]);
  endfunction

  // ------------------------------------------------------------------------
  // Frame queue and staging buffer
  // ------------------------------------------------------------------------
  logic                                  queue_valid;
  frame_meta_t                           queue_head;
  logic                                  queue_pop;
  logic                                  read_enable;
  stage_addr_t                           read_address_q;
  mac_data_t                             read_data;
  logic        [$clog2(MetaDepth+1)-1:0] unused_meta_count;

  cw_fifo #(
      .Width($bits(frame_meta_t)),
      .Depth(MetaDepth)
  ) u_meta_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(meta_valid),
      .push_ready(meta_ready),
      .push_data (meta),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_head),
      .count     (unused_meta_count)
  );

  // Sums come in frame order, at most one for each record queued or in preparation
  logic                                sum_head_valid;
  frame_sum_t                          sum_head;
  logic                                sum_pop;
  logic                                sum_have_q;
  frame_sum_t                          frame_sum_q;
  logic       [$clog2(SumDepth+1)-1:0] unused_sum_count;

  cw_fifo #(
      .Width($bits(frame_sum_t)),
      .Depth(SumDepth)
  ) u_sum_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(sum_valid),
      .push_ready(sum_ready),
      .push_data (sum),
      .pop_valid (sum_head_valid),
      .pop_ready (sum_pop),
      .pop_data  (sum_head),
      .count     (unused_sum_count)
  );

  cw_sram_1r1w #(
      .Depth(StageDepth),
      .Width(MacDataWidth)
  ) u_stage (
      .clk          (clk),
      .write_enable (stage_write),
      .write_address(stage_write_address),
      .write_data   (stage_write_data),
      .read_enable  (read_enable),
      .read_address (read_address_q),
      .read_data    (read_data)
  );

  // ------------------------------------------------------------------------
  // Header preparation, started shortly before the frame leaves
  // ------------------------------------------------------------------------
  prep_e                       prep_q;
  frame_meta_t                 frame_q;
  // The receive context is read whole and only the ACK fields are used
  // verilator lint_off UNUSEDSIGNAL
  tcp_rx_ctx_t                 rx_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                        rx_request_q;
  seq_t                        window_raw_q;
  logic        [         15:0] window_q;
  logic        [         15:0] window_next;
  logic        [          2:0] sack_count_next;
  logic                        clears_force_next;
  logic        [          2:0] sack_count_q;
  header_t                     header_q;
  header_t                     header_next;
  logic        [          6:0] header_len_next;
  logic        [          6:0] ip_offset_next;
  logic        [          6:0] tcp_offset_next;
  logic        [          5:0] tcp_len_next;
  logic        [          6:0] header_len_q;
  logic        [          6:0] ip_offset_q;
  logic        [          6:0] tcp_offset_q;
  logic        [          5:0] tcp_len_q;
  logic        [ SumWidth-1:0] tcp_sum_q;
  logic        [ SumWidth-1:0] pseudo_sum_q;
  logic        [ SumWidth-1:0] pseudo_sum_next;
  logic        [ SumWidth-1:0] ip_sum_q;
  logic                        send_q;
  logic                        clears_force_q;
  logic                        stream_start;
  logic                        stream_near_end;
  logic        [ConnCount-1:0] sent_valid_q;
  logic        [         47:0] sent_entry;
  logic                        sent_write;
  logic        [ConnCount-1:0] edge_valid_q;
  seq_t                        edge_read;
  seq_t                        frame_end_q;
  seq_t                        edge_next_q;
  logic                        edge_write;

  assign queue_pop = prep_q == PREP_IDLE && queue_valid && stream_near_end;

  assign tcp_rx.req_valid = rx_request_q;
  assign tcp_rx.req_write = 1'b0;
  assign tcp_rx.req_index = frame_q.conn;
  assign tcp_rx.req_data = '0;
  assign rx_read_valid = tcp_rx.req_valid && tcp_rx.req_ready;
  assign rx_read_conn = frame_q.conn;

  // Last ACK and window sent per connection, in one register file macro, which costs far
  // less area than 3,072 flops and their read multiplexer
  cw_sram_1r1w #(
      .Depth(ConnCount),
      .Width(48),
      .Macro(1'b1)
  ) u_sent (
      .clk          (clk),
      .write_enable (sent_write),
      .write_address(frame_q.conn),
      .write_data   ({window_q, rx_q.rcv_nxt}),
      .read_enable  (queue_pop),
      .read_address (queue_head.conn),
      .read_data    (sent_entry)
  );

  assign sent_write = prep_q == PREP_BUILD && frame_q.kind != SEG_RAW && send_q;

  // Sequence edge of the data and FIN that have left each connection. Frames of a stopped
  // connection are dropped here, so the peer expects the RST of a drop at this edge, not at
  // snd_max. A frame reads the edge as it is taken from the queue, after the previous frame has
  // written it at its start.
  cw_sram_1r1w #(
      .Depth(ConnCount),
      .Width($bits(seq_t)),
      .Macro(1'b1)
  ) u_edge (
      .clk          (clk),
      .write_enable (edge_write),
      .write_address(frame_q.conn),
      .write_data   (edge_next_q),
      .read_enable  (queue_pop),
      .read_address (queue_head.conn),
      .read_data    (edge_read)
  );

  always_ff @(posedge clk) begin
    if (prep_q == PREP_WINDOW) begin
      frame_end_q <= frame_q.seq + seq_t'(frame_q.len) + seq_t'(frame_q.flags.fin);
    end
    if (prep_q == PREP_SCALE) begin
      edge_next_q <= edge_valid_q[frame_q.conn] && seq_lt(frame_end_q, edge_read) ? edge_read :
          frame_end_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_q <= PREP_IDLE;
      rx_request_q <= 1'b0;
      sent_valid_q <= '0;
      edge_valid_q <= '0;
    end else begin
      case (prep_q)
        PREP_IDLE: begin
          if (queue_pop) begin
            prep_q <= queue_head.kind == SEG_RAW ? PREP_READY : PREP_READ;
            rx_request_q <= queue_head.kind != SEG_RAW;
          end
        end
        PREP_READ: begin
          if (tcp_rx.req_ready) begin
            rx_request_q <= 1'b0;
            prep_q <= PREP_WAIT;
          end
        end
        PREP_WAIT: begin
          if (tcp_rx.rsp_valid) begin
            prep_q <= PREP_WINDOW;
          end
        end
        PREP_WINDOW: prep_q <= PREP_SCALE;
        PREP_SCALE: prep_q <= PREP_BUILD;
        PREP_BUILD: begin
          prep_q <= PREP_SUM;
        end
        PREP_SUM: begin
          if (sum_have_q) begin
            prep_q <= PREP_FOLD;
          end
        end
        PREP_FOLD: prep_q <= PREP_READY;
        PREP_READY: begin
          if (stream_start) begin
            prep_q <= PREP_IDLE;
          end
        end
        default: prep_q <= PREP_IDLE;
      endcase

      // A new use of the connection has sent nothing yet
      if (sent_write) begin
        sent_valid_q[frame_q.conn] <= 1'b1;
      end
      if (edge_write) begin
        edge_valid_q[frame_q.conn] <= 1'b1;
      end
      if (open_valid) begin
        sent_valid_q[open_conn] <= 1'b0;
        edge_valid_q[open_conn] <= 1'b0;
      end
    end
  end

  // Receive window, SACK blocks and whether a pure ACK is still owed
  always_ff @(posedge clk) begin
    if (queue_pop) begin
      frame_q <= queue_head;
    end
    if (prep_q == PREP_WAIT && tcp_rx.rsp_valid) begin
      rx_q <= tcp_rx.rsp_data;
    end
    if (prep_q == PREP_WINDOW) begin
      window_raw_q <= rx_q.rcv_adv - rx_q.rcv_nxt;
    end
    if (prep_q == PREP_SCALE) begin
      window_q <= window_next;
      sack_count_q <= sack_count_next;
      clears_force_q <= clears_force_next;
    end
  end

  always_comb begin
    seq_t       advertised;
    logic [2:0] room;
    advertised = window_raw_q >> frame_q.hdr.rcv_wscale;
    window_next = advertised[31:16] != '0 ? WindowLimit : advertised[15:0];
    room = frame_q.hdr.ts_enabled ? 3'd3 : 3'd4;
    if (frame_q.kind == SEG_ACK && frame_q.hdr.sack_enabled && rx_q.ooo_count != '0) begin
      sack_count_next = rx_q.ooo_count > room ? room : rx_q.ooo_count;
    end else begin
      sack_count_next = '0;
    end
    clears_force_next = frame_q.kind == SEG_ACK || !frame_q.hdr.sack_enabled ||
        rx_q.ooo_count == '0;
  end

  always_comb begin
    logic owed;
    owed = !sent_valid_q[frame_q.conn] || sent_entry[31:0] != rx_q.rcv_nxt ||
        sent_entry[47:32] != window_q || force_pending[frame_q.conn];
    send_q = frame_q.kind != SEG_ACK || owed;
  end

  // A RST goes out at the edge of what has left, unless nothing of this use has left
  seq_t rst_seq;

  assign rst_seq = frame_q.flags.rst && edge_valid_q[frame_q.conn] ? edge_read : frame_q.seq;

  logic [63:0][7:0] ip_bytes;
  logic [63:0][7:0] tcp_bytes;
  logic [15:0]      tcp_checksum;
  logic [15:0]      ip_checksum;

  // Build the Ethernet, IP and TCP headers
  always_comb begin
    begin
      header_t        h;
      logic    [ 6:0] eth_len;
      logic    [ 6:0] ip_len;
      logic    [ 5:0] tcp_len;
      logic    [ 6:0] t;
      logic    [15:0] total;
      h = '0;
      eth_len = frame_q.hdr.vlan_present ? 7'd18 : 7'd14;
      ip_len = frame_q.hdr.ipv6 ? 7'd40 : 7'd20;
      tcp_len = 6'd20 + (frame_q.hdr.ts_enabled ? 6'd12 : 6'd0) +
          (sack_count_q != '0 ? 6'd4 + 6'({sack_count_q, 3'b000}) : 6'd0);
      for (int unsigned b = 0; b < 6; b++) begin
        h[b]   = frame_q.hdr.remote_mac[8*(5-b)+:8];
        h[6+b] = frame_q.hdr.local_mac[8*(5-b)+:8];
      end
      if (frame_q.hdr.vlan_present) begin
        h[12] = 8'h81;
        h[13] = 8'h00;
        h[14] = frame_q.hdr.vlan_tci[15:8];
        h[15] = frame_q.hdr.vlan_tci[7:0];
      end
      h[eth_len-2] = frame_q.hdr.ipv6 ? 8'h86 : 8'h08;
      h[eth_len-1] = frame_q.hdr.ipv6 ? 8'hDD : 8'h00;

      // IP header, checksum filled after the sum
      t = eth_len;
      if (frame_q.hdr.ipv6) begin
        total = 16'(tcp_len) + 16'(frame_q.len);
        h[t] = {4'h6, frame_q.hdr.traffic_class[7:4]};
        h[t+7'd1] = {frame_q.hdr.traffic_class[3:0], frame_q.hdr.flow_label[19:16]};
        h[t+7'd2] = frame_q.hdr.flow_label[15:8];
        h[t+7'd3] = frame_q.hdr.flow_label[7:0];
        h[t+7'd4] = total[15:8];
        h[t+7'd5] = total[7:0];
        h[t+7'd6] = ProtocolTcp;
        h[t+7'd7] = frame_q.hdr.hop_limit;
        for (int unsigned b = 0; b < 16; b++) begin
          h[t+7'd8+7'(b)]  = frame_q.hdr.local_ip[8*(15-b)+:8];
          h[t+7'd24+7'(b)] = frame_q.hdr.remote_ip[8*(15-b)+:8];
        end
      end else begin
        total = 16'd20 + 16'(tcp_len) + 16'(frame_q.len);
        h[t] = 8'h45;
        h[t+7'd1] = frame_q.hdr.traffic_class;
        h[t+7'd2] = total[15:8];
        h[t+7'd3] = total[7:0];
        h[t+7'd4] = frame_q.ip_id[15:8];
        h[t+7'd5] = frame_q.ip_id[7:0];
        h[t+7'd6] = 8'h40;
        h[t+7'd8] = frame_q.hdr.hop_limit;
        h[t+7'd9] = ProtocolTcp;
        for (int unsigned b = 0; b < 4; b++) begin
          h[t+7'd12+7'(b)] = frame_q.hdr.local_ip[8*(3-b)+:8];
          h[t+7'd16+7'(b)] = frame_q.hdr.remote_ip[8*(3-b)+:8];
        end
      end

      // TCP header and options
      t = eth_len + ip_len;
      h[t] = frame_q.hdr.local_port[15:8];
      h[t+7'd1] = frame_q.hdr.local_port[7:0];
      h[t+7'd2] = frame_q.hdr.remote_port[15:8];
      h[t+7'd3] = frame_q.hdr.remote_port[7:0];
      for (int unsigned b = 0; b < 4; b++) begin
        h[t+7'd4+7'(b)] = rst_seq[8*(3-b)+:8];
        h[t+7'd8+7'(b)] = rx_q.rcv_nxt[8*(3-b)+:8];
      end
      h[t+7'd12] = {tcp_len[5:2], 4'h0};
      h[t+7'd13] = frame_q.flags;
      h[t+7'd14] = window_q[15:8];
      h[t+7'd15] = window_q[7:0];
      t = t + 7'd20;
      if (frame_q.hdr.ts_enabled) begin
        h[t] = 8'd1;
        h[t+7'd1] = 8'd1;
        h[t+7'd2] = 8'd8;
        h[t+7'd3] = 8'd10;
        for (int unsigned b = 0; b < 4; b++) begin
          h[t+7'd4+7'(b)] = ts_now[8*(3-b)+:8];
          h[t+7'd8+7'(b)] = rx_q.ts_recent[8*(3-b)+:8];
        end
        t = t + 7'd12;
      end
      if (sack_count_q != '0) begin
        h[t] = 8'd1;
        h[t+7'd1] = 8'd1;
        h[t+7'd2] = 8'd5;
        h[t+7'd3] = 8'd2 + {2'b00, sack_count_q, 3'b000};
        for (int unsigned block = 0; block < SackBlocks; block++) begin
          if (3'(block) < sack_count_q) begin
            for (int unsigned b = 0; b < 4; b++) begin
              h[t+7'd4+7'(8*block+b)] = rx_q.ooo_blocks[block].left[8*(3-b)+:8];
              h[t+7'd8+7'(8*block+b)] = rx_q.ooo_blocks[block].right[8*(3-b)+:8];
            end
          end
        end
      end
      header_next = h;
      header_len_next = eth_len + ip_len + 7'(tcp_len);
      ip_offset_next = eth_len;
      tcp_offset_next = eth_len + ip_len;
      tcp_len_next = tcp_len;
    end
  end

  always_ff @(posedge clk) begin
    if (prep_q == PREP_BUILD) begin
      header_q <= header_next;
      header_len_q <= header_len_next;
      ip_offset_q <= ip_offset_next;
      tcp_offset_q <= tcp_offset_next;
      tcp_len_q <= tcp_len_next;
    end else if (prep_q == PREP_FOLD) begin
      header_q[tcp_offset_q+7'd16] <= tcp_checksum[15:8];
      header_q[tcp_offset_q+7'd17] <= tcp_checksum[7:0];
      if (!frame_q.hdr.ipv6) begin
        header_q[ip_offset_q+7'd10] <= ip_checksum[15:8];
        header_q[ip_offset_q+7'd11] <= ip_checksum[7:0];
      end
    end
  end

  // Sum the IP header, the pseudo header and the TCP header

  always_comb begin
    for (int unsigned b = 0; b < 64; b++) begin
      ip_bytes[b]  = header_q[7'(b)+ip_offset_q];
      tcp_bytes[b] = header_q[7'(b)+tcp_offset_q];
    end
  end

  always_comb begin
    logic [SumWidth-1:0] pseudo;
    if (frame_q.hdr.ipv6) begin
      pseudo = sum_words(ip_bytes, 8, 16);
    end else begin
      pseudo = sum_words(ip_bytes, 12, 4);
    end
    pseudo_sum_next = pseudo + SumWidth'(ProtocolTcp) + SumWidth'(tcp_len_q) + SumWidth'(frame_q.len);
  end

  always_ff @(posedge clk) begin
    if (prep_q == PREP_SUM) begin
      tcp_sum_q <= sum_words(tcp_bytes, 0, 30);
      ip_sum_q <= sum_words(ip_bytes, 0, 10);
      pseudo_sum_q <= pseudo_sum_next;
    end
  end

  assign tcp_checksum = ~fold(24'(tcp_sum_q) + 24'(pseudo_sum_q) + 24'(frame_sum_q.payload_sum));

  // Take the sum of the frame in preparation as soon as it is staged
  assign sum_pop = sum_head_valid && !sum_have_q && prep_q != PREP_IDLE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_have_q <= 1'b0;
    end else if (sum_pop) begin
      sum_have_q <= 1'b1;
    end else if (stream_start) begin
      sum_have_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_pop) begin
      frame_sum_q <= sum_head;
    end
  end
  assign ip_checksum = ~fold(24'(ip_sum_q));

  // ------------------------------------------------------------------------
  // Streaming: header chunks, staged payload, then padding to the minimum
  // ------------------------------------------------------------------------
  stream_e                                    stream_q;
  // The leaving frame keeps its whole record though few fields are read
  // verilator lint_off UNUSEDSIGNAL
  frame_meta_t                                out_frame_q;
  // verilator lint_on UNUSEDSIGNAL
  header_t                                    out_header_q;
  logic        [                         6:0] header_sent_q;
  logic        [                         6:0] out_header_len_q;
  logic        [                        12:0] beats_q;
  logic        [                        12:0] beats_read_q;
  logic        [                        12:0] beats_fed_q;
  logic        [                        13:0] frame_len_q;
  logic        [                        13:0] bytes_out_q;
  logic        [                         3:0] pad_count_q;
  logic                                       ahead_push_q;
  logic                                       ahead_valid;
  mac_data_t                                  ahead_data;
  logic                                       ahead_pop;
  logic        [$clog2(ReadAheadDepth+1)-1:0] ahead_count;
  logic                                       pack_valid;
  logic                                       pack_ready;
  mac_data_t                                  pack_data;
  logic        [                         3:0] pack_count;
  logic                                       pack_last;
  logic                                       out_valid;
  mac_data_t                                  out_data;
  logic        [                         3:0] out_count;
  logic                                       out_take;
  logic                                       out_last;
  logic                                       frame_done;
  logic                                       suppress;
  logic        [                        13:0] payload_left;
  logic                                       out_clears_force_q;
  seq_t                                       out_ack_q;
  logic        [                        15:0] out_window_q;
  logic        [                        13:0] start_length;
  logic                                       pad_frame;
  logic                                       halted_frame;

  // A pure ACK that is no longer owed is dropped here, and so is every frame of a stopped
  // connection apart from the RST of a drop, never in the cycle another frame ends. A frame
  // whose payload read got an AXI error response is dropped too, before its first beat, because
  // a cut-through MAC would put the error bytes on the wire even with tuser set. It waits for an
  // idle stream instead of the end of a frame, to keep m_axis_tx_tready off the raw_sent path.
  logic error_drop;

  assign halted_frame = frame_q.kind != SEG_RAW && !frame_q.flags.rst && halted[frame_q.conn];
  assign error_drop = prep_q == PREP_READY && sum_have_q && frame_sum_q.error &&
      stream_q == STREAM_IDLE;
  assign suppress = error_drop || (prep_q == PREP_READY && sum_have_q && !frame_done &&
                                   ((!send_q && frame_q.kind == SEG_ACK) || halted_frame));
  assign stream_start = suppress || (prep_q == PREP_READY && sum_have_q && send_q &&
                                     !halted_frame && !frame_sum_q.error && depart_space &&
                                     (stream_q == STREAM_IDLE || frame_done));
  assign stream_near_end = stream_q == STREAM_IDLE ||
      (stream_q == STREAM_PAYLOAD && beats_q - beats_fed_q <= 13'(PrepLead)) ||
      stream_q == STREAM_FLUSH;

  assign edge_write = stream_start && !suppress && frame_q.kind != SEG_RAW &&
      (frame_q.len != '0 || frame_q.flags.fin);

  assign start_length = (frame_q.kind == SEG_RAW ? 14'd0 : 14'(header_len_q)) + 14'(frame_q.len);
  assign pad_frame = frame_q.kind != SEG_RAW && start_length < 14'(MinFrameBytes);

  // Read the staged beats ahead of the packer, from the first header beat on
  assign read_enable = (stream_q == STREAM_HEADER || stream_q == STREAM_PAYLOAD) &&
      beats_read_q != beats_q &&
      (ahead_count + 3'(ahead_push_q)) < 3'(ReadAheadDepth - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_push_q <= 1'b0;
    end else begin
      ahead_push_q <= read_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (stream_start && !suppress) begin
      read_address_q <= frame_q.start;
    end else if (read_enable) begin
      read_address_q <= read_address_q + 1'b1;
    end
  end

  cw_fifo #(
      .Width(MacDataWidth),
      .Depth(ReadAheadDepth)
  ) u_ahead (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ahead_push_q),
      .push_ready(spare_ready_1),
      .push_data (read_data),
      .pop_valid (ahead_valid),
      .pop_ready (ahead_pop),
      .pop_data  (ahead_data),
      .count     (ahead_count)
  );

  // Feed the packer, with the padding of a short frame appended to its final chunk
  assign payload_left = 14'(out_frame_q.len) - {beats_fed_q[10:0], 3'b000};

  always_comb begin
    pack_valid = 1'b0;
    pack_data  = '0;
    pack_count = '0;
    pack_last  = 1'b0;
    ahead_pop  = 1'b0;
    case (stream_q)
      STREAM_HEADER: begin
        pack_valid = 1'b1;
        for (int unsigned b = 0; b < 8; b++) begin
          pack_data[8*b+:8] = out_header_q[header_sent_q+7'(b)];
        end
        pack_count = (out_header_len_q - header_sent_q) >= 7'd8 ? 4'd8 :
            4'(out_header_len_q - header_sent_q);
        pack_last = beats_q == '0 && header_sent_q + 7'd8 >= out_header_len_q;
      end
      STREAM_PAYLOAD: begin
        if (beats_fed_q != beats_q) begin
          pack_valid = ahead_valid;
          for (int unsigned b = 0; b < 8; b++) begin
            pack_data[8*b+:8] = 14'(b) < payload_left ? ahead_data[8*b+:8] : 8'h00;
          end
          pack_count = payload_left >= 14'd8 ? 4'd8 : payload_left[3:0] + pad_count_q;
          pack_last  = beats_fed_q + 1'b1 == beats_q;
          ahead_pop  = ahead_valid && pack_ready;
        end
      end
      STREAM_IDLE, STREAM_FLUSH: ;
      default: ;
    endcase
  end

  cw_tcptx_macpack u_packer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pack_valid),
      .in_ready (pack_ready),
      .in_data  (pack_data),
      .in_count (pack_count),
      .in_last  (pack_last),
      .out_valid(out_valid),
      .out_ready(m_axis_tx_tready),
      .out_data (out_data),
      .out_count(out_count)
  );

  assign out_take   = out_valid && m_axis_tx_tready;
  assign out_last   = bytes_out_q + 14'(out_count) == frame_len_q;
  assign frame_done = stream_q != STREAM_IDLE && out_take && out_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_q <= STREAM_IDLE;
    end else if (stream_q == STREAM_IDLE || frame_done) begin
      stream_q <= STREAM_IDLE;
      if (stream_start && !suppress) begin
        stream_q <= frame_q.kind == SEG_RAW ? STREAM_PAYLOAD : STREAM_HEADER;
      end
    end else begin
      case (stream_q)
        STREAM_HEADER: begin
          if (pack_ready && header_sent_q + 7'd8 >= out_header_len_q) begin
            stream_q <= beats_q == '0 ? STREAM_FLUSH : STREAM_PAYLOAD;
          end
        end
        STREAM_PAYLOAD: begin
          if (beats_fed_q == beats_q) begin
            stream_q <= STREAM_FLUSH;
          end
        end
        STREAM_IDLE, STREAM_FLUSH: ;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (stream_start && !suppress) begin
      out_frame_q <= frame_q;
      out_header_q <= header_q;
      header_sent_q <= '0;
      beats_q <= 13'((15'(frame_q.len) + 15'd7) >> 3);
      beats_read_q <= '0;
      beats_fed_q <= '0;
      bytes_out_q <= '0;
      frame_len_q <= pad_frame ? 14'(MinFrameBytes) : start_length;

      // A header always holds at least 54 bytes, so padding never exceeds a chunk
      if (frame_q.kind == SEG_RAW) begin
        out_header_len_q <= 7'd0;
        pad_count_q <= '0;
      end else if (frame_q.len == '0) begin
        out_header_len_q <= pad_frame ? 7'(MinFrameBytes) : header_len_q;
        pad_count_q <= '0;
      end else begin
        out_header_len_q <= header_len_q;
        pad_count_q <= pad_frame ? 4'(14'(MinFrameBytes) - start_length) : '0;
      end
    end else begin
      if (stream_q == STREAM_HEADER && pack_ready) begin
        header_sent_q <= header_sent_q + 7'd8;
      end
      if (read_enable) begin
        beats_read_q <= beats_read_q + 1'b1;
      end
      if (ahead_pop) begin
        beats_fed_q <= beats_fed_q + 1'b1;
      end
      if (out_take) begin
        bytes_out_q <= bytes_out_q + 14'(out_count);
      end
    end
  end

  assign m_axis_tx_tvalid = out_valid;
  assign m_axis_tx_tdata = out_data;
  assign m_axis_tx_tkeep = mac_keep_t'((9'h1 << out_count) - 1'b1);
  assign m_axis_tx_tlast = out_last;
  assign m_axis_tx_tuser = 1'b0;

  // Report the frame as gone and free its staging space. A dropped raw frame has no
  // departure, so it is counted as a raw frame sent.
  assign release_valid = frame_done || suppress;
  assign payload_sent = (frame_done && out_frame_q.len != '0) || (suppress && frame_q.len != '0);
  assign release_beats = suppress ? 13'((15'(frame_q.len) + 15'd7) >> 3) : beats_q;
  assign depart_valid = (frame_done && out_frame_q.kind != SEG_RAW) ||
      (suppress && frame_q.kind != SEG_RAW);
  assign depart.conn = suppress ? frame_q.conn : out_frame_q.conn;
  assign depart.clears_force = suppress ? clears_force_q : out_clears_force_q;
  assign depart.sent = !suppress;
  assign depart.ack = out_ack_q;
  assign depart.window = out_window_q;

  always_ff @(posedge clk) begin
    if (stream_start && !suppress) begin
      out_ack_q <= rx_q.rcv_nxt;
      out_window_q <= window_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stream_start && !suppress) begin
      out_clears_force_q <= clears_force_q;
    end
  end

  assign idle = prep_q == PREP_IDLE && stream_q == STREAM_IDLE && !queue_valid;

  (* unused *) logic unused;
  assign unused = ^{spare_ready_1, unused_meta_count, unused_sum_count};

endmodule
