// PDU receive firmware request park

module cw_pdurx_park
  import cw_pkg::*;
  import cw_pdurx_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         park_valid,
    input  conn_t                        park_conn,
    input  park_record_t                 park_record,
    input  logic                         drop_valid,
    input  conn_t                        drop_conn,
    output logic         [ConnCount-1:0] parked,
    output logic                         firmware_valid,
    output fw_header_t                   firmware,
    input  logic                         firmware_ready,
    output logic                         return_valid,
    output logic                         return_cancel,
    output conn_t                        return_conn,
    output park_record_t                 return_record,
    input  logic                         return_taken,
    output logic                         busy
);

  typedef enum logic [1:0] {
    PARK_PICK,
    PARK_OFFER,
    PARK_RETURN
  } park_state_e;

  park_state_e                 state_q;
  conn_t                       current_q;
  logic        [ConnCount-1:0] parked_q;

  // Pick a parked connection in turn
  logic                        pick_valid;
  conn_t                       pick;
  // verilator lint_off UNUSEDSIGNAL
  logic        [ConnCount-1:0] pick_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic                        pick_read;
  logic                        current_dropped;

  cw_arbiter #(
      .Count(ConnCount)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (parked_q),
      .advance    (pick_read),
      .grant      (pick_grant),
      .grant_index(pick),
      .grant_valid(pick_valid)
  );

  // A connection dropped in the cycle it is picked is skipped once its parked bit has cleared
  logic current_parked;

  assign pick_read = state_q == PARK_PICK && pick_valid;
  assign current_parked = parked_q[current_q];
  assign current_dropped = drop_valid && drop_conn == current_q;

  // Records, one per connection
  park_record_t stored;

  cw_sram_1r1w #(
      .Depth(ConnCount),
      .Width($bits(park_record_t)),
      .Macro(1'b1),
      .Hold (1'b1)
  ) u_records (
      .clk          (clk),
      .write_enable (park_valid),
      .write_address(park_conn),
      .write_data   (park_record),
      .read_enable  (pick_read),
      .read_address (pick),
      .read_data    (stored)
  );

  // Offer the record to fw, then hand it back to the check stage. A stop of the connection
  // withdraws the offer, because a stopped connection's requests end.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= PARK_PICK;
    end else begin
      case (state_q)
        PARK_PICK: begin
          if (pick_read) begin
            state_q <= PARK_OFFER;
          end
        end
        PARK_OFFER: begin
          if (current_dropped || !current_parked) begin
            state_q <= PARK_PICK;
          end else if (firmware_ready) begin
            state_q <= PARK_RETURN;
          end
        end
        PARK_RETURN: begin
          if (current_dropped || return_taken) begin
            state_q <= PARK_PICK;
          end
        end
        default: state_q <= PARK_PICK;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pick_read) begin
      current_q <= pick;
    end
  end

  // Mark parked connections
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parked_q <= '0;
    end else begin
      if (park_valid) begin
        parked_q[park_conn] <= 1'b1;
      end
      if (drop_valid) begin
        parked_q[drop_conn] <= 1'b0;
      end
      if (return_taken) begin
        parked_q[current_q] <= 1'b0;
      end
    end
  end

  // Build the header for fw
  always_comb begin
    firmware         = '0;
    firmware.conn    = current_q;
    firmware.session = stored.session;
    firmware.bhs     = stored.bhs;
    unique case (stored.bhs[8*BhsOpcodeByte+:6])
      6'(OP_TMF_REQ): firmware.kind = EXC_TMF;
      6'(OP_LOGOUT_REQ): firmware.kind = EXC_LOGOUT;
      default: firmware.kind = EXC_TEXT;
    endcase
  end

  assign firmware_valid = state_q == PARK_OFFER && current_parked;
  assign return_valid   = state_q == PARK_RETURN;
  assign return_cancel  = current_dropped;
  assign return_conn    = current_q;
  assign return_record  = stored;
  assign parked         = parked_q;
  assign busy           = parked_q != '0 || state_q != PARK_PICK;

endmodule
