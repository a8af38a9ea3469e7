// PDU receive local types

package cw_pdurx_pkg;
  import cw_pkg::*;

  // CRC32C register value after a message and its own digest, seeded with all ones
  localparam logic [31:0] CrcSeed = 32'hFFFF_FFFF;
  localparam logic [31:0] CrcResidue = 32'hB798_B438;

  localparam int unsigned ControlRecordBytes = HeaderRecordBytes;
  localparam int unsigned ControlOffsetWidth = ControlAreaShift;
  typedef logic [ControlOffsetWidth-1:0] control_offset_t;

  // BHS byte positions (RFC 7143, section 11)
  localparam int unsigned BhsOpcodeByte = 0;
  localparam int unsigned BhsFlagsByte = 1;
  localparam int unsigned BhsAhsByte = 4;
  localparam int unsigned BhsLengthByte = 5;
  localparam int unsigned BhsIttByte = 16;
  localparam int unsigned BhsTttByte = 20;
  localparam int unsigned BhsCmdSnByte = 24;
  localparam int unsigned BhsExpStatSnByte = 28;
  localparam int unsigned BhsDataSnByte = 36;
  localparam int unsigned BhsBufferOffsetByte = 40;

  // Parser context as stored by pdurx. Same layout as pdu_rx_ctx_t, with the
  // connection settings kept in the bits the package leaves reserved.
  typedef struct packed {
    logic                format_error;
    logic                end_wanted;
    logic                header_digest;
    logic                data_digest;
    sess_t               session;
    logic [BhsWidth-1:0] bhs;
    parse_phase_e        phase;
    logic [5:0]          bhs_count;
    pdu_len_t            remaining;
    logic [31:0]         crc;
    data_dest_e          dest;
    task_t               task_index;
    logic                task_valid;
    offset_t             buffer_offset;
    control_offset_t     control_offset;
    logic                digest_error;
    logic [4:0]          pad;
  } rx_context_t;

  // Parser state that travels with the current connection
  typedef struct packed {
    conn_t           conn;
    parse_phase_e    phase;
    pdu_len_t        remaining;
    logic [7:0]      ahs_words;
    pdu_len_t        data_length;
    logic            header_digest;
    logic            data_digest;
    sess_t           session;
    data_dest_e      dest;
    task_t           task_index;
    logic            task_valid;
    offset_t         buffer_offset;
    control_offset_t control_offset;
    logic            format_error;
    logic            end_wanted;
  } parse_state_t;

  // One run of bytes of a single phase, parse stage to check stage
  typedef struct packed {
    conn_t        conn;
    mac_data_t    data;
    mac_keep_t    keep;
    logic [2:0]   first_lane;
    logic [3:0]   count;
    parse_phase_e phase;
    logic [5:0]   bhs_position;
    logic         load;
    logic         header_done;
    logic         park;
    logic         check_header;
    logic         pdu_done;
    logic         check_data;
    logic         chunk_end;
    logic         place;
    data_dest_e   dest;
    task_t        task_index;
    logic         task_valid;
    offset_t      offset;
    logic         flush;
    logic         stop;
    logic         format_error;
    logic         end_wanted;
  } sub_beat_t;

  // Bytes to place and events to order behind them, check stage to place stage
  typedef struct packed {
    conn_t      conn;
    mac_data_t  data;
    logic [2:0] first_lane;
    logic [3:0] count;
    logic       place;
    data_dest_e dest;
    task_t      task_index;
    offset_t    offset;
    logic       flush;
    logic       stop;
    logic       end_valid;
    pdu_end_t   end_message;
  } place_item_t;

  // Resolved header, check stage to parse stage
  typedef struct packed {
    logic            stop;
    data_dest_e      dest;
    task_t           task_index;
    logic            task_valid;
    offset_t         buffer_offset;
    control_offset_t control_offset;
    logic            format_error;
    logic            end_wanted;
  } resolve_t;

  // Park places of a connection for immediate requests without data that wait for fw, as
  // RFC 7143 section 4.2.2.1 asks a target to take one Task Management and one other request
  localparam int unsigned ParkPlaces = 2;

  typedef enum logic {
    PARK_MANAGEMENT,
    PARK_OTHER
  } park_place_e;

  typedef struct packed {
    sess_t               session;
    logic [BhsWidth-1:0] bhs;
  } park_record_t;

  // Read a big-endian field of a BHS held in wire order
  function automatic logic [31:0] bhs_word(logic [BhsWidth-1:0] bhs, int unsigned first_byte);
    return {
      bhs[8*first_byte+:8],
      bhs[8*(first_byte+1)+:8],
      bhs[8*(first_byte+2)+:8],
      bhs[8*(first_byte+3)+:8]
    };
  endfunction

  function automatic logic [7:0] bhs_byte(logic [BhsWidth-1:0] bhs, int unsigned index);
    return bhs[8*index+:8];
  endfunction

  function automatic pdu_len_t bhs_data_length(logic [BhsWidth-1:0] bhs);
    return {
      bhs_byte(bhs, BhsLengthByte),
      bhs_byte(bhs, BhsLengthByte + 1),
      bhs_byte(bhs, BhsLengthByte + 2)
    };
  endfunction

  function automatic hdr_kind_e opcode_kind(logic [5:0] opcode);
    if (opcode == OP_SCSI_CMD) begin
      return HDR_COMMAND;
    end
    if (opcode == OP_DATA_OUT) begin
      return HDR_DATA_OUT;
    end
    if (opcode == OP_SNACK_REQ) begin
      return HDR_SNACK;
    end
    return HDR_NON_SCSI;
  endfunction

endpackage
