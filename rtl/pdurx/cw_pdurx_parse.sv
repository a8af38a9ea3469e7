// PDU receive parse stage

module cw_pdurx_parse
  import cw_pkg::*;
  import cw_pdurx_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         advance,
    input  logic                         head_valid,
    // The first flag is used where chunks enter, not here
    // verilator lint_off UNUSEDSIGNAL
    input  rx_chunk_t                    head,
    // verilator lint_on UNUSEDSIGNAL
    output logic                         head_pop,
    input  logic         [ConnCount-1:0] conn_stopped,
    input  logic                         context_valid,
    input  logic                         context_continue,
    // The stored BHS count and pad are for firmware inspection only
    // verilator lint_off UNUSEDSIGNAL
    input  rx_context_t                  context_data,
    // verilator lint_on UNUSEDSIGNAL
    output logic                         context_pop,
    input  logic                         stop_valid,
    input  conn_t                        stop_conn,
    output logic                         stop_taken,
    input  logic                         resolve_valid,
    input  resolve_t                     resolve,
    output logic                         resolve_taken,
    output logic                         sub_valid,
    output sub_beat_t                    sub_beat,
    output logic         [         31:0] load_crc,
    output logic         [ BhsWidth-1:0] load_bhs,
    output parse_state_t                 state,
    output logic                         active,
    output conn_t                        active_conn,
    output logic         [ConnCount-1:0] waiting,
    input  logic                         release_valid,
    input  conn_t                        release_conn
);

  localparam int unsigned LaneCount = MacKeepWidth;
  localparam pdu_len_t BhsLength = pdu_len_t'(BhsBytes);
  localparam pdu_len_t DigestLength = pdu_len_t'(DigestBytes);

  typedef enum logic [1:0] {
    MODE_IDLE,
    MODE_RUN,
    MODE_WAIT
  } mode_e;

  mode_e                       mode_q;
  logic         [         2:0] lane_q;
  logic                        load_pending_q;
  logic                        parked_q;
  logic         [ConnCount-1:0] waiting_q;
  parse_state_t                state_q;
  logic                        sub_valid_q;
  sub_beat_t                   sub_beat_q;
  logic         [        31:0] load_crc_q;
  logic         [BhsWidth-1:0] load_bhs_q;

  // Select the context of this beat
  logic                        loading;
  logic                        load_now;
  parse_state_t                loaded;
  parse_state_t                current;

  assign loading  = mode_q == MODE_IDLE;
  assign load_now = loading && !context_continue;

  always_comb begin
    loaded                = state_q;
    loaded.conn           = head.conn;
    loaded.phase          = context_data.phase;
    loaded.remaining      = context_data.remaining;
    loaded.ahs_words      = bhs_byte(context_data.bhs, BhsAhsByte);
    loaded.data_length    = bhs_data_length(context_data.bhs);
    loaded.header_digest  = context_data.header_digest;
    loaded.data_digest    = context_data.data_digest;
    loaded.session        = context_data.session;
    loaded.dest           = context_data.dest;
    loaded.task_index     = context_data.task_index;
    loaded.task_valid     = context_data.task_valid;
    loaded.buffer_offset  = context_data.buffer_offset;
    loaded.control_offset = context_data.control_offset;
    loaded.format_error   = context_data.format_error;
    loaded.end_wanted     = context_data.end_wanted;
  end

  assign current = load_now ? loaded : state_q;

  // Choose this cycle's work: a resolved header, a stop, or a beat
  logic take_resolve;
  logic take_stop;
  logic take_beat;

  // A stop or a new chunk of a connection whose header is still at task waits for the answer,
  // while chunks and stops of other connections go on
  logic stop_in_wait;

  assign stop_in_wait = mode_q == MODE_WAIT && state_q.conn == stop_conn;
  assign take_resolve = mode_q == MODE_WAIT && resolve_valid;
  assign take_stop = !take_resolve && stop_valid && !waiting_q[stop_conn] && !stop_in_wait;
  assign take_beat = mode_q != MODE_WAIT && !take_stop && head_valid &&
      (mode_q == MODE_RUN || (context_valid && !waiting_q[head.conn]));

  // Measure the bytes left in the head beat
  logic [3:0] lane_count;
  logic [3:0] available;

  always_comb begin
    lane_count = '0;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (head.keep[lane]) begin
        lane_count = 4'(lane + 1);
      end
    end
  end

  assign available = lane_count - {1'b0, lane_q};

  // Cut the beat at the end of the current phase
  logic       dropping;
  logic       phase_fits;
  logic [3:0] take;
  logic       phase_end;
  logic       beat_done;
  logic       chunk_done;
  logic [5:0] bhs_position;

  assign dropping = current.phase == PARSE_STOPPED || conn_stopped[head.conn];
  assign phase_fits = current.remaining[PduLenWidth-1:4] == '0 &&
      current.remaining[3:0] <= available;
  assign take = (dropping || !phase_fits) ? available : current.remaining[3:0];
  assign phase_end = !dropping && phase_fits;
  assign beat_done = take == available;
  assign chunk_done = beat_done && head.last;
  assign bhs_position = 6'(BhsBytes) - current.remaining[5:0];

  // Capture the AHS and data segment lengths as the BHS passes
  logic [3:0][7:0] length_bytes;
  logic [3:0] length_hit;

  always_comb begin
    logic [5:0] distance;
    logic [2:0] lane;
    for (int unsigned index = 0; index < 4; index++) begin
      distance = 6'(BhsAhsByte + index) - bhs_position;
      lane = lane_q + distance[2:0];
      length_hit[index] = current.phase == PARSE_BHS && bhs_position <= 6'(BhsAhsByte + index) &&
          distance < {2'b00, take};
      length_bytes[index] = head.data[{lane, 3'b000}+:8];
    end
  end

  // Step the phase
  parse_state_t       beat_state;
  logic               header_done;
  logic               pdu_done;
  logic         [1:0] pad_length;

  assign pad_length = 2'(-current.data_length[1:0]);

  always_comb begin
    beat_state = current;
    header_done = 1'b0;
    pdu_done = 1'b0;
    if (length_hit[0]) begin
      beat_state.ahs_words = length_bytes[0];
    end
    for (int unsigned index = 1; index < 4; index++) begin
      if (length_hit[index]) begin
        beat_state.data_length[8*(3-index)+:8] = length_bytes[index];
      end
    end
    beat_state.remaining = current.remaining - pdu_len_t'(take);
    if (current.phase == PARSE_DATA) begin
      beat_state.buffer_offset  = current.buffer_offset + offset_t'(take);
      beat_state.control_offset = current.control_offset + control_offset_t'(take);
    end
    if (phase_end) begin
      case (current.phase)
        PARSE_BHS: begin
          if (current.ahs_words != '0) begin
            beat_state.phase = PARSE_AHS;
            beat_state.remaining = pdu_len_t'({current.ahs_words, 2'b00});
          end else if (current.header_digest) begin
            beat_state.phase = PARSE_HDIGEST;
            beat_state.remaining = DigestLength;
          end else begin
            header_done = 1'b1;
          end
        end
        PARSE_AHS: begin
          if (current.header_digest) begin
            beat_state.phase = PARSE_HDIGEST;
            beat_state.remaining = DigestLength;
          end else begin
            header_done = 1'b1;
          end
        end
        PARSE_HDIGEST: header_done = 1'b1;
        PARSE_DATA: begin
          if (pad_length != '0) begin
            beat_state.phase = PARSE_PAD;
            beat_state.remaining = pdu_len_t'(pad_length);
          end else if (current.data_digest) begin
            beat_state.phase = PARSE_DDIGEST;
            beat_state.remaining = DigestLength;
          end else begin
            pdu_done = 1'b1;
          end
        end
        PARSE_PAD: begin
          if (current.data_digest) begin
            beat_state.phase = PARSE_DDIGEST;
            beat_state.remaining = DigestLength;
          end else begin
            pdu_done = 1'b1;
          end
        end
        PARSE_DDIGEST: pdu_done = 1'b1;
        PARSE_STOPPED: ;
        default: ;
      endcase
    end
    if (dropping) begin
      beat_state = current;
      beat_state.phase = PARSE_STOPPED;
    end
    if (pdu_done) begin
      beat_state.phase          = PARSE_BHS;
      beat_state.remaining      = BhsLength;
      beat_state.dest           = DEST_NONE;
      beat_state.task_valid     = 1'b0;
      beat_state.buffer_offset  = '0;
      beat_state.control_offset = '0;
      beat_state.format_error   = 1'b0;
      beat_state.end_wanted     = 1'b0;
    end
  end

  // Apply a resolved header
  parse_state_t resolve_state;
  logic         resolve_pdu_done;

  assign resolve_pdu_done = !resolve.stop && state_q.data_length == '0;

  always_comb begin
    resolve_state                = state_q;
    resolve_state.dest           = resolve.dest;
    resolve_state.task_index     = resolve.task_index;
    resolve_state.task_valid     = resolve.task_valid;
    resolve_state.buffer_offset  = resolve.buffer_offset;
    resolve_state.control_offset = resolve.control_offset;
    resolve_state.format_error   = resolve.format_error;
    resolve_state.end_wanted     = resolve.end_wanted;
    if (resolve.stop) begin
      resolve_state.phase = PARSE_STOPPED;
    end else if (state_q.data_length != '0) begin
      resolve_state.phase     = PARSE_DATA;
      resolve_state.remaining = state_q.data_length;
    end else begin
      resolve_state.phase          = PARSE_BHS;
      resolve_state.remaining      = BhsLength;
      resolve_state.dest           = DEST_NONE;
      resolve_state.task_valid     = 1'b0;
      resolve_state.buffer_offset  = '0;
      resolve_state.control_offset = '0;
      resolve_state.format_error   = 1'b0;
      resolve_state.end_wanted     = 1'b0;
    end
  end

  // Build the run of bytes for the check stage
  sub_beat_t beat_run;
  sub_beat_t resolve_run;
  sub_beat_t stop_run;
  logic      beat_emit;
  logic      beat_place;
  mac_keep_t take_mask;

  assign take_mask = mac_keep_t'((9'h1 << take) - 9'h1) << lane_q;
  assign beat_place = current.phase == PARSE_DATA &&
      current.dest inside {DEST_TASK, DEST_CONTROL, DEST_PING};
  assign beat_emit = !dropping || chunk_done;

  always_comb begin
    beat_run           = '0;
    beat_run.conn      = head.conn;
    beat_run.data      = head.data;
    beat_run.load      = load_pending_q || load_now;
    beat_run.chunk_end = chunk_done;
    if (!dropping) begin
      beat_run.keep = take_mask;
      beat_run.first_lane = lane_q;
      beat_run.count = take;
      beat_run.phase = current.phase;
      beat_run.bhs_position = bhs_position;
      beat_run.header_done = header_done;
      beat_run.park = header_done && chunk_done;
      beat_run.check_header = header_done && current.header_digest;
      beat_run.pdu_done = pdu_done;
      beat_run.check_data = pdu_done && current.data_digest;
      beat_run.place = beat_place;
      beat_run.dest = current.dest;
      beat_run.task_index = current.task_index;
      beat_run.task_valid = current.task_valid;
      beat_run.offset = current.dest inside {DEST_CONTROL, DEST_PING} ?
          offset_t'(current.control_offset) :
          current.buffer_offset;
      beat_run.flush = beat_place && (phase_end || chunk_done);
      beat_run.format_error = current.format_error;
      beat_run.end_wanted = current.end_wanted;
    end
  end

  always_comb begin
    resolve_run              = '0;
    resolve_run.conn         = state_q.conn;
    resolve_run.phase        = state_q.phase;
    resolve_run.load         = load_pending_q;
    resolve_run.pdu_done     = resolve_pdu_done;
    resolve_run.dest         = resolve.dest;
    resolve_run.task_index   = resolve.task_index;
    resolve_run.task_valid   = resolve.task_valid;
    resolve_run.format_error = resolve.format_error;
    resolve_run.end_wanted   = resolve.end_wanted;
  end

  always_comb begin
    stop_run      = '0;
    stop_run.conn = stop_conn;
    stop_run.stop = 1'b1;
  end

  // Advance the parser
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_q         <= MODE_IDLE;
      lane_q         <= '0;
      load_pending_q <= 1'b0;
      parked_q       <= 1'b0;
      state_q        <= '0;
      sub_valid_q    <= 1'b0;
    end else if (release_valid && parked_q && state_q.conn == release_conn) begin
      // Apply the answer to the parked state as well when no other chunk was read since, so a
      // chunk that continues the connection needs no context read. The release holds this stage.
      state_q  <= resolve_state;
      parked_q <= 1'b0;
    end else if (advance) begin
      sub_valid_q <= 1'b0;
      if (take_resolve) begin
        state_q     <= resolve_state;
        mode_q      <= MODE_RUN;
        sub_valid_q <= resolve_pdu_done;
        if (resolve_pdu_done) begin
          load_pending_q <= 1'b0;
        end
      end else if (take_stop) begin
        sub_valid_q <= 1'b1;
        if (mode_q == MODE_RUN && state_q.conn == stop_conn) begin
          state_q.phase <= PARSE_STOPPED;
        end
      end else if (take_beat) begin
        state_q        <= beat_state;
        lane_q         <= beat_done ? 3'd0 : lane_q + take[2:0];
        sub_valid_q    <= beat_emit;
        load_pending_q <= (load_pending_q || load_now) && !beat_emit;
        if (loading) begin
          parked_q <= 1'b0;
        end
        if (header_done && chunk_done) begin
          mode_q   <= MODE_IDLE;
          parked_q <= 1'b1;
        end else if (header_done) begin
          mode_q <= MODE_WAIT;
        end else if (chunk_done) begin
          mode_q <= MODE_IDLE;
        end else begin
          mode_q <= MODE_RUN;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      if (take_resolve) begin
        sub_beat_q <= resolve_run;
      end else if (take_stop) begin
        sub_beat_q <= stop_run;
      end else begin
        sub_beat_q <= beat_run;
      end
      if (take_beat && load_now) begin
        load_crc_q <= context_data.crc;
        load_bhs_q <= context_data.bhs;
      end
    end
  end

  // Park a header that ends its chunk, so other connections go on while task answers it
  logic park;

  assign park = advance && take_beat && header_done && chunk_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      if (release_valid) begin
        waiting_q[release_conn] <= 1'b0;
      end
      if (park) begin
        waiting_q[head.conn] <= 1'b1;
      end
    end
  end
  assign head_pop      = advance && take_beat && beat_done;
  assign context_pop   = advance && take_beat && loading;
  assign stop_taken    = advance && take_stop;
  assign resolve_taken = advance && take_resolve;
  assign sub_valid     = sub_valid_q;
  assign sub_beat      = sub_beat_q;
  assign load_crc      = load_crc_q;
  assign load_bhs      = load_bhs_q;
  assign state         = state_q;
  assign active        = mode_q != MODE_IDLE;
  assign active_conn   = state_q.conn;
  assign waiting       = waiting_q;


endmodule
