// Task unit internal types

package cw_task_pkg;
  import cw_pkg::*;

  // Reorder ring size
  localparam int unsigned RingSlots = 64;
  localparam int unsigned SlotWidth = $clog2(RingSlots);

  typedef logic [SlotWidth-1:0] slot_t;

  // Fields decoded from a request header
  typedef struct packed {
    logic            scsi;
    logic            fast;
    logic            read_dir;
    logic            write_dir;
    logic            nop_ping;
    logic            nop_reply;
    logic            login;
    exception_kind_e fw_kind;
    logic [23:0]     edtl;
    logic [23:0]     dsl;
    logic [47:0]     lba;
    logic [15:0]     blocks;
    lun_index_t      lun;
    offset_t         xfer_len;
  } cmd_info_t;

  // Session parameters a task keeps for its data transfer
  typedef struct packed {
    logic [1:0] erl;
    offset_t    unsol_end;
    offset_t    max_burst;
    logic [3:0] max_outstanding;
    logic [15:0] retain_seconds;
    // immediate data within ImmediateData and FirstBurstLength
    logic       immediate_ok;
    // DataPDUInOrder and DataSequenceInOrder both Yes
    logic       in_order;
  } task_params_t;

  // One R2T of a task, kept in the slot of its R2TSN modulo R2tSlots. A regular R2T counts the
  // bytes placed in its range down in left. A recovery R2T asks again for part of an older
  // range, whose count takes those bytes.
  localparam int unsigned R2tSlots = 16;

  typedef struct packed {
    logic    busy;
    logic    recovery;
    offset_t start;
    offset_t stop;
    offset_t left;
  } r2t_slot_t;

  // Window stage to task engine
  typedef enum logic [2:0] {
    ENG_HDR_REPLY = 3'd0,
    ENG_ALLOC     = 3'd1,
    ENG_LOOKUP    = 3'd2,
    ENG_DELIVER   = 3'd3,
    ENG_SUBMIT    = 3'd4,
    ENG_LOGIN     = 3'd5,
    ENG_PING      = 3'd6
  } eng_request_e;

  typedef struct packed {
    eng_request_e kind;
    task_t        task_index;
    conn_t        conn;
    sess_t        session;
    hdr_verdict_e verdict;
    logic         found;
    logic         check_generation;
    logic [3:0]   generation;
    logic         immediate;
    logic         rdata;
    sn_t          cmd_sn;
    logic [31:0]  itt;
    cmd_info_t    info;
    task_params_t params;
    logic         submit;
  } eng_request_t;

  // Ping area of a connection: busy from an accepted ping with data until ExpStatSN passes the
  // StatSN of its echo, which is known once the echo has left
  typedef struct packed {
    logic busy;
    logic echoed;
    sn_t  stat_sn;
  } ping_area_t;

  // Session window record, one RAM word per session
  typedef struct packed {
    logic [15:0]          tsih;
    sn_t                  exp;
    sn_t                  max;
    logic [6:0]           window;
    logic [8:0]           held;
    logic [8:0]           retained;
    logic [6:0]           lag;
    logic [8:0]           quota;
    logic [1:0]           erl;
    conn_t                last_conn;
    logic                 closed;
    logic [6:0]           unbacked;
    logic [RingSlots-1:0] occupied;
    logic [RingSlots-1:0] ready;
    logic [RingSlots-1:0] go;
    logic [RingSlots-1:0] direct;
  } sess_state_t;

  // Step classes of the session window, in the order of their arbiter
  typedef enum logic [2:0] {
    CLASS_EVENT   = 3'd0,
    CLASS_DELIVER = 3'd1,
    CLASS_SUBMIT  = 3'd2,
    CLASS_CREDIT  = 3'd3,
    CLASS_NOP     = 3'd4,
    CLASS_HEADER  = 3'd5,
    CLASS_SETUP   = 3'd6,
    CLASS_PING    = 3'd7
  } window_class_e;
  localparam int unsigned WindowClassCount = 8;

  // Session start or stop, taken from a firmware write of the session configuration
  typedef struct packed {
    sess_t       session;
    logic        valid;
    logic [15:0] tsih;
    sn_t         initial_cmd_sn;
    logic [8:0]  quota;
    logic [1:0]  erl;
    conn_t       conn;
  } sess_start_t;

  // Task engine to window stage
  typedef enum logic [2:0] {
    SESS_COMMIT  = 3'd0,
    SESS_RELEASE = 3'd1,
    SESS_GO      = 3'd2,
    SESS_FREE    = 3'd3,
    SESS_RETAIN  = 3'd4
  } sess_event_e;

  typedef struct packed {
    sess_event_e kind;
    conn_t       conn;
    logic        borrowed;
    sess_t       session;
    slot_t       slot;
    logic        immediate;
    logic        retained;
    logic        hashed;
    task_t       task_index;
  } sess_event_t;

  // Backend submission request, engine to submission
  typedef struct packed {
    task_t           task_index;
    logic [3:0]      generation;
    sess_t           session;
    backend_opcode_e opcode;
    logic [47:0]     lba;
    logic [15:0]     blocks;
    lun_index_t      lun;
    logic [31:0]     byte_count;
    // write the sense data of a CRC error instead, and complete with CHECK CONDITION
    logic            sense;
    conn_t           conn;
  } backend_request_t;

  // Fixed-format sense data of the iSCSI condition protocol service CRC error (ABORTED
  // COMMAND, ASC 0x47, ASCQ 0x05), behind its 2-byte SenseLength as pdutx sends it
  localparam logic [7:0] CrcErrorSenseLength = 8'd18;

  function automatic logic [511:0] crc_error_sense();
    logic [511:0] line;
    line = '0;
    line[8*1+:8] = CrcErrorSenseLength;
    line[8*2+:8] = 8'h70;
    line[8*4+:8] = 8'h0B;
    line[8*9+:8] = 8'h0A;
    line[8*14+:8] = 8'h47;
    line[8*15+:8] = 8'h05;
    return line;
  endfunction

  // Backend completion, completion fetch to engine
  typedef struct packed {
    task_t       task_index;
    logic [3:0]  generation;
    logic [7:0]  status;
    logic [7:0]  sense_len;
    logic [31:0] residual;
  } backend_done_t;

  // Event sources of the task engine, in the order of its arbiter
  typedef enum logic [3:0] {
    SOURCE_REQUEST = 4'd0,
    SOURCE_PDU_END = 4'd1,
    SOURCE_TX_DONE = 4'd2,
    SOURCE_BACKEND = 4'd3,
    SOURCE_FW_DONE = 4'd4,
    SOURCE_RECOVER = 4'd5,
    SOURCE_R2T     = 4'd6,
    SOURCE_SWEEP   = 4'd7,
    SOURCE_RETIRE  = 4'd8
  } engine_source_e;
  localparam int unsigned EngineSourceCount = 9;

  // Working task record, kept in the engine RAM and mirrored to task_cmd
  typedef struct packed {
    task_state_e  state;
    task_kind_e   kind;
    sess_t        session;
    conn_t        conn;
    logic [31:0]  itt;
    sn_t          cmd_sn;
    logic [23:0]  edtl;
    logic [47:0]  lba;
    logic [15:0]  blocks;
    lun_index_t   lun;
    offset_t      data_placed;
    offset_t      r2t_offset;
    logic [15:0]  r2t_sn;
    logic [3:0]   generation;
    cmd_info_t    info;
    task_params_t params;
    logic         immediate;
    logic         task_set_full;
    logic         in_ring;
    logic         backend_held;
    logic         ending;
    logic         digest_error;
    logic         retained;
    // R2T SNACK
    logic [15:0]  resend_sn;
    logic [4:0]   resend_left;
    logic [15:0]  data_acked;
    // end of the highest Data-Out range seen in stream order
    offset_t       data_next;
    // R2T window: R2TSNs from r2t_oldest to r2t_sn - 1, unsolicited bytes still to come
    logic [15:0]   r2t_oldest;
    offset_t       unsol_left;
    r2t_slot_t [R2tSlots-1:0] r2t_slots;
    // ERL 2: the connection went down and the task waits for reassignment
    logic         orphaned;
    sn_t          stat_sn;
    // last completion, kept for a reassignment
    logic [7:0]   done_status;
    logic [7:0]   done_sense_len;
    logic [31:0]  done_residual;
    offset_t      done_length;
    // ERL 2: the DataSN a reassigned READ restarted from, below which no Data SNACK is served
    logic [15:0]  rebase_sn;
  } task_rec_t;

  // A Login Request has no entry, so its answer carries the session instead
  function automatic task_t login_tag(sess_t session);
    return task_t'(session);
  endfunction

  // The tag holds nothing above the session
  // verilator lint_off UNUSEDSIGNAL
  function automatic sess_t login_session(task_t tag);
    return tag[SessWidth-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Target Transfer Tag layout: task index in the low TaskWidth bits, generation above it
  function automatic logic [31:0] make_ttt(task_t index, logic [3:0] generation);
    return 32'({generation, index});
  endfunction

  // Helpers that read a few fields of a record
  // verilator lint_off UNUSEDSIGNAL
  // R2Ts in the window of a task
  function automatic logic [15:0] window_count(task_rec_t record);
    return record.r2t_sn - record.r2t_oldest;
  endfunction

  // Immediate data of a WRITE, within its transfer
  function automatic offset_t immediate_end(cmd_info_t info);
    return info.dsl > 24'(info.xfer_len) ? info.xfer_len : offset_t'(info.dsl);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Build the context image of a record
  // The local fields of a record stay out of the context image
  // verilator lint_off UNUSEDSIGNAL
  function automatic task_cmd_t to_task_cmd(task_rec_t record);
    task_cmd_t image;
    image = '0;
    image.state = record.state;
    image.kind = record.kind;
    image.session = record.session;
    image.conn = record.conn;
    image.itt = record.itt;
    image.cmd_sn = record.cmd_sn;
    image.edtl = record.edtl;
    image.lba = record.lba;
    image.blocks = record.blocks;
    image.lun = record.lun;
    image.data_placed = record.data_placed;
    image.r2t_offset = record.r2t_offset;
    image.r2t_outstanding = window_count(record) > 16'd15 ? 4'd15 : 4'(window_count(record));
    image.r2t_sn = record.r2t_sn;
    image.generation = record.generation;
    image.waiting = record.orphaned;
    return image;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
