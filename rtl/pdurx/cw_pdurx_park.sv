// PDU receive firmware request park

module cw_pdurx_park
  import cw_pkg::*;
  import cw_pdurx_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         park_valid,
    input  conn_t                                        park_conn,
    input  park_place_e                                  park_place,
    input  park_record_t                                 park_record,
    input  logic                                         drop_valid,
    input  conn_t                                        drop_conn,
    output logic         [ParkPlaces-1:0][ConnCount-1:0] parked,
    output logic                                         firmware_valid,
    output fw_header_t                                   firmware,
    input  logic                                         firmware_ready,
    output logic                                         busy
);

  typedef enum logic {
    PARK_PICK,
    PARK_OFFER
  } park_state_e;

  park_state_e                                 state_q;
  conn_t                                       current_q;
  park_place_e                                 current_place_q;
  logic        [ParkPlaces-1:0][ConnCount-1:0] parked_q;
  logic        [ ConnCount-1:0]                older_q;

  // Pick a connection with a parked request in turn
  logic                                        pick_valid;
  conn_t                                       pick;
  logic        [ ConnCount-1:0]                pick_grant;
  logic                                        pick_read;

  cw_arbiter #(
      .Count(ConnCount)
  ) u_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (parked_q[PARK_MANAGEMENT] | parked_q[PARK_OTHER]),
      .advance    (pick_read),
      .grant      (pick_grant),
      .grant_index(pick),
      .grant_valid(pick_valid)
  );

  assign pick_read = state_q == PARK_PICK && pick_valid;

  // Offer the older of two requests first, so fw sees a connection's requests in arrival order
  logic        pick_management;
  logic        pick_other;
  logic        pick_older;
  park_place_e pick_place;

  assign pick_management = |(pick_grant & parked_q[PARK_MANAGEMENT]);
  assign pick_other = |(pick_grant & parked_q[PARK_OTHER]);
  assign pick_older = |(pick_grant & older_q);
  assign pick_place = (pick_management && pick_other) ? park_place_e'(pick_older) :
      park_place_e'(pick_other);

  // Records, one place per connection and kind
  park_record_t stored;

  cw_sram_1r1w #(
      .Depth(ParkPlaces * ConnCount),
      .Width($bits(park_record_t)),
      .Macro(1'b1),
      .Hold (1'b1)
  ) u_records (
      .clk          (clk),
      .write_enable (park_valid),
      .write_address({park_conn, park_place}),
      .write_data   (park_record),
      .read_enable  (pick_read),
      .read_address ({pick, pick_place}),
      .read_data    (stored)
  );

  // Offer the record to fw. A stop of the connection withdraws the offer, because a stopped
  // connection's requests end.
  logic current_parked;
  logic current_dropped;
  logic taken;

  assign current_parked = parked_q[current_place_q][current_q];
  assign current_dropped = drop_valid && drop_conn == current_q;
  assign taken = firmware_valid && firmware_ready;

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
          if (current_dropped || !current_parked || firmware_ready) begin
            state_q <= PARK_PICK;
          end
        end
        default: state_q <= PARK_PICK;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pick_read) begin
      current_q       <= pick;
      current_place_q <= pick_place;
    end
  end

  // Mark parked places
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parked_q <= '0;
      older_q  <= '0;
    end else begin
      if (park_valid) begin
        parked_q[park_place][park_conn] <= 1'b1;
        older_q[park_conn] <= parked_q[~park_place][park_conn] ? ~park_place : park_place;
      end
      if (taken) begin
        parked_q[current_place_q][current_q] <= 1'b0;
      end
      if (drop_valid) begin
        parked_q[PARK_MANAGEMENT][drop_conn] <= 1'b0;
        parked_q[PARK_OTHER][drop_conn] <= 1'b0;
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
  assign parked         = parked_q;
  assign busy           = parked_q != '0 || state_q != PARK_PICK;

endmodule
