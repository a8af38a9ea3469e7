// Cicada-TOE shared definitions

package cw_pkg;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  // Set CW_SIZE_REDUCED for the sizes that layout runs at. The message
  // structs take their widths from these sizes, so one define sets them for
  // every unit rather than a parameter of cw_toe.
`ifdef CW_SIZE_REDUCED
  localparam int unsigned ConnCount = 8;
  localparam int unsigned SessCount = 4;
  localparam int unsigned TaskCount = 32;
`else
  localparam int unsigned ConnCount = 64;
  localparam int unsigned SessCount = 32;
  localparam int unsigned TaskCount = 256;
`endif
  localparam int unsigned ConnPerSess = 4;
  localparam int unsigned LunCount = 16;

  localparam int unsigned ConnWidth = $clog2(ConnCount);
  localparam int unsigned SessWidth = $clog2(SessCount);
  localparam int unsigned TaskWidth = $clog2(TaskCount);
  localparam int unsigned LunWidth = $clog2(LunCount);

  typedef logic [ConnWidth-1:0] conn_t;
  typedef logic [SessWidth-1:0] sess_t;
  typedef logic [TaskWidth-1:0] task_t;
  typedef logic [LunWidth-1:0] lun_index_t;

  localparam int unsigned SeqWidth = 32;
  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [31:0] sn_t;

  // Task buffers are at most 1 MiB, so offsets and lengths inside one fit 21 bits.
  localparam int unsigned OffsetWidth = 21;
  typedef logic [OffsetWidth-1:0] offset_t;
  localparam int unsigned PduLenWidth = 24;
  typedef logic [PduLenWidth-1:0] pdu_len_t;

  // MAC stream
  localparam int unsigned MacDataWidth = 64;
  localparam int unsigned MacKeepWidth = MacDataWidth / 8;
  typedef logic [MacDataWidth-1:0] mac_data_t;
  typedef logic [MacKeepWidth-1:0] mac_keep_t;

  // AXI4 master
  localparam int unsigned AxiAddrWidth = 40;
  localparam int unsigned AxiDataWidth = 128;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiIdWidth = 5;
  localparam int unsigned AxiLenWidth = 8;
  localparam int unsigned AxiMaxBeats = 16;
  localparam int unsigned AxiMaxOutstanding = 32;
  localparam int unsigned AxiBoundary = 4096;
  typedef logic [AxiAddrWidth-1:0] addr_t;
  typedef logic [AxiDataWidth-1:0] axi_data_t;
  typedef logic [AxiStrbWidth-1:0] axi_strb_t;
  typedef logic [AxiIdWidth-1:0] axi_id_t;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } axi_resp_e;

  localparam logic [2:0] AxiSize16 = 3'd4;
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  // APB
  localparam int unsigned ApbAddrWidth = 16;
  localparam int unsigned ApbDataWidth = 32;
  typedef logic [ApbAddrWidth-1:0] apb_addr_t;
  typedef logic [ApbDataWidth-1:0] apb_data_t;

  // Receive frame store, 32 KiB addressed in bytes
  localparam int unsigned FrameStoreBytes = 32768;
  localparam int unsigned FsAddrWidth = $clog2(FrameStoreBytes);
  typedef logic [FsAddrWidth-1:0] fs_addr_t;
  localparam int unsigned FrameLenWidth = 14;
  typedef logic [FrameLenWidth-1:0] frame_len_t;
  localparam int unsigned MaxFrameBytes = 9022;
  localparam int unsigned MinFrameBytes = 60;

  // DMA client requests
  localparam int unsigned DmaLenWidth = 16;
  typedef logic [DmaLenWidth-1:0] dma_len_t;
  localparam int unsigned DmaTagWidth = 8;
  typedef logic [DmaTagWidth-1:0] dma_tag_t;

  // Time base
  localparam int unsigned TimeWidth = 32;
  typedef logic [TimeWidth-1:0] time_us_t;
  localparam int unsigned ClockHz = 390_625_000;

  // iSCSI constants
  localparam int unsigned BhsBytes = 48;
  localparam int unsigned BhsWidth = BhsBytes * 8;
  localparam int unsigned DigestBytes = 4;
  localparam logic [31:0] ReservedTag = 32'hFFFF_FFFF;
  localparam int unsigned IscsiPort = 3260;

  // --------------------------------------------------------------------------
  // Units, for clock gates, events, errors and power status
  // --------------------------------------------------------------------------
  typedef enum logic [3:0] {
    UNIT_RXPARSE = 4'd0,
    UNIT_TCPRX   = 4'd1,
    UNIT_TCPTX   = 4'd2,
    UNIT_TIMER   = 4'd3,
    UNIT_CTX     = 4'd4,
    UNIT_PDURX   = 4'd5,
    UNIT_TASK    = 4'd6,
    UNIT_PDUTX   = 4'd7,
    UNIT_ERL     = 4'd8,
    UNIT_DMA     = 4'd9,
    UNIT_FW      = 4'd10
  } unit_e;
  localparam int unsigned UnitCount = 11;

  // --------------------------------------------------------------------------
  // TCP
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic cwr;
    logic ece;
    logic urg;
    logic ack;
    logic psh;
    logic rst;
    logic syn;
    logic fin;
  } tcp_flags_t;

  localparam int unsigned SackBlocks = 4;
  typedef struct packed {
    seq_t left;
    seq_t right;
  } sack_block_t;

  // Connection state seen by the receive and send contexts
  typedef enum logic [2:0] {
    TCP_CLOSED      = 3'd0,
    TCP_ESTABLISHED = 3'd1,
    TCP_CLOSE_WAIT  = 3'd2,
    TCP_FIN_WAIT_1  = 3'd3,
    TCP_FIN_WAIT_2  = 3'd4,
    TCP_CLOSING     = 3'd5,
    TCP_LAST_ACK    = 3'd6,
    TCP_DOWN        = 3'd7
  } tcp_state_e;

  // --------------------------------------------------------------------------
  // iSCSI opcodes (RFC 7143, section 11.2.1.2)
  // --------------------------------------------------------------------------
  typedef enum logic [5:0] {
    OP_NOP_OUT       = 6'h00,
    OP_SCSI_CMD      = 6'h01,
    OP_TMF_REQ       = 6'h02,
    OP_LOGIN_REQ     = 6'h03,
    OP_TEXT_REQ      = 6'h04,
    OP_DATA_OUT      = 6'h05,
    OP_LOGOUT_REQ    = 6'h06,
    OP_SNACK_REQ     = 6'h10,
    OP_NOP_IN        = 6'h20,
    OP_SCSI_RSP      = 6'h21,
    OP_TMF_RSP       = 6'h22,
    OP_LOGIN_RSP     = 6'h23,
    OP_TEXT_RSP      = 6'h24,
    OP_DATA_IN       = 6'h25,
    OP_LOGOUT_RSP    = 6'h26,
    OP_R2T           = 6'h31,
    OP_ASYNC_MSG     = 6'h32,
    OP_REJECT        = 6'h3F
  } iscsi_opcode_e;

  typedef enum logic [7:0] {
    REJECT_DATA_DIGEST     = 8'h02,
    REJECT_SNACK           = 8'h03,
    REJECT_PROTOCOL        = 8'h04,
    REJECT_NOT_SUPPORTED   = 8'h05,
    REJECT_IMMEDIATE       = 8'h06,
    REJECT_TASK_IN_PROG    = 8'h07,
    REJECT_INVALID_DATA_ACK = 8'h08,
    REJECT_INVALID_FIELD   = 8'h09,
    REJECT_LONG_OP         = 8'h0A,
    REJECT_DEPRECATED      = 8'h0B,
    REJECT_WAITING_LOGOUT  = 8'h0C
  } reject_reason_e;

  typedef enum logic [3:0] {
    SNACK_DATA_R2T = 4'd0,
    SNACK_STATUS   = 4'd1,
    SNACK_DATA_ACK = 4'd2,
    SNACK_RDATA    = 4'd3
  } snack_type_e;

  localparam logic [7:0] ScsiGood = 8'h00;
  localparam logic [7:0] ScsiCheckCondition = 8'h02;
  localparam logic [7:0] ScsiBusy = 8'h08;
  localparam logic [7:0] ScsiTaskSetFull = 8'h28;

  // SCSI operation codes on the fast path
  localparam logic [7:0] ScsiRead6 = 8'h08;
  localparam logic [7:0] ScsiRead10 = 8'h28;
  localparam logic [7:0] ScsiRead12 = 8'hA8;
  localparam logic [7:0] ScsiRead16 = 8'h88;
  localparam logic [7:0] ScsiWrite6 = 8'h0A;
  localparam logic [7:0] ScsiWrite10 = 8'h2A;
  localparam logic [7:0] ScsiWrite12 = 8'hAA;
  localparam logic [7:0] ScsiWrite16 = 8'h8A;

  // --------------------------------------------------------------------------
  // Context tables
  // --------------------------------------------------------------------------
  localparam int unsigned ConnCfgWidth = 768;
  localparam int unsigned TcpRxCtxWidth = 512;
  localparam int unsigned TcpTxCtxWidth = 1024;
  localparam int unsigned PduRxCtxWidth = 512;
  localparam int unsigned PduTxCtxWidth = 256;
  localparam int unsigned SessCfgWidth = 256;
  localparam int unsigned SessSeqWidth = 128;
  localparam int unsigned TaskCmdWidth = 256;
  localparam int unsigned TaskTxWidth = 128;

  typedef enum logic [3:0] {
    TABLE_CONN_CFG = 4'd0,
    TABLE_TCP_RX   = 4'd1,
    TABLE_TCP_TX   = 4'd2,
    TABLE_PDU_RX   = 4'd3,
    TABLE_PDU_TX   = 4'd4,
    TABLE_SESS_CFG = 4'd5,
    TABLE_SESS_SEQ = 4'd6,
    TABLE_TASK_CMD = 4'd7,
    TABLE_TASK_TX  = 4'd8
  } ctx_table_e;
  localparam int unsigned TableCount = 9;

  // Connection configuration, written by firmware before the connection is opened.
  // IPv4 addresses sit in bits [31:0] of the address fields.
  typedef struct packed {
    logic [ConnCfgWidth-712-1:0] reserved;
    // handover state from the firmware handshake
    seq_t       iss;
    seq_t       irs;
    logic [15:0] peer_window;
    logic [31:0] peer_ts_recent;
    sn_t        stat_sn;
    // iSCSI connection parameters
    logic [15:0] cid;
    pdu_len_t   initiator_max_recv_dsl;
    pdu_len_t   target_max_recv_dsl;
    offset_t    datain_segment_len;
    logic       header_digest;
    logic       data_digest;
    logic [7:0] tx_ring_shift;
    // TCP options agreed at the handshake
    logic [15:0] mss;
    logic [3:0] snd_wscale;
    logic [3:0] rcv_wscale;
    logic       ts_enabled;
    logic       sack_enabled;
    logic       keepalive_enabled;
    // IP and Ethernet
    logic       ipv6;
    logic       vlan_present;
    logic [15:0] vlan_tci;
    logic [7:0] hop_limit;
    logic [7:0] traffic_class;
    logic [19:0] flow_label;
    logic [47:0] local_mac;
    logic [47:0] remote_mac;
    logic [127:0] local_ip;
    logic [127:0] remote_ip;
    logic [15:0] local_port;
    logic [15:0] remote_port;
    sess_t      session;
    logic [1:0] conn_slot;
    logic       valid;
  } conn_cfg_t;

  // TCP receive context, owned by tcprx
  typedef struct packed {
    logic [TcpRxCtxWidth-475-1:0] reserved;
    time_us_t   delack_deadline;
    tcp_state_e state;
    seq_t       rcv_nxt;
    seq_t       deliver_ptr;
    seq_t       rcv_adv;
    logic [31:0] ts_recent;
    seq_t       last_ack_seq;
    logic [2:0] ooo_count;
    sack_block_t [SackBlocks-1:0] ooo_blocks;
    logic [1:0] unacked_segments;
    logic       delack_armed;
    logic       fin_received;
    logic       drain_active;
    logic [15:0] frames_accepted;
  } tcp_rx_ctx_t;

  // Probe, mark and close state of the send context
  typedef struct packed {
    // EVT_DROPPED of a drop is reported when its RST is queued
    logic       drop_report;
    // bytes from snd_una up to HighRxt of RFC 6675
    logic [17:0] rxt_len;
    logic       retx_pending;
    logic       mark_valid;
    logic [15:0] mark_slot;
    seq_t       mark_seq;
    time_us_t   last_rx_us;
    logic [3:0] persist_shift;
    logic       fin_acked;
    logic       peer_fin;
    logic       rst_pending;
    logic       probe_pending;
  } tcp_tx_ext_t;

  // TCP send and congestion context, owned by tcptx
  typedef struct packed {
    tcp_tx_ext_t ext;
    tcp_state_e state;
    seq_t       snd_una;
    seq_t       snd_nxt;
    seq_t       snd_max;
    seq_t       snd_wl1;
    seq_t       snd_wl2;
    logic [31:0] snd_wnd;
    logic [31:0] cwnd;
    logic [31:0] ssthresh;
    logic [31:0] bytes_acked;
    seq_t       recover;
    logic [2:0] dupacks;
    logic       in_recovery;
    logic [23:0] srtt_us;
    logic [23:0] rttvar_us;
    logic [23:0] rto_us;
    logic       rtt_active;
    seq_t       rtt_seq;
    time_us_t   rtt_stamp;
    logic [3:0] backoff;
    logic [3:0] retx_count;
    logic [3:0] keepalive_count;
    seq_t       last_ack_sent;
    logic [15:0] last_window_sent;
    logic [15:0] ip_id;
    // transmit ring position of snd_una and snd_nxt
    logic [15:0] una_slot;
    pdu_len_t   una_slot_offset;
    logic [15:0] nxt_slot;
    pdu_len_t   nxt_slot_offset;
    seq_t       stream_end;
    logic       fin_requested;
    logic       fin_sent;
    logic       rto_armed;
    logic       persist_armed;
    sack_block_t [SackBlocks-1:0] sack_board;
    logic [2:0] sack_count;
  } tcp_tx_ctx_t;

  // PDU receive parser phases
  typedef enum logic [2:0] {
    PARSE_BHS      = 3'd0,
    PARSE_AHS      = 3'd1,
    PARSE_HDIGEST  = 3'd2,
    PARSE_DATA     = 3'd3,
    PARSE_PAD      = 3'd4,
    PARSE_DDIGEST  = 3'd5,
    PARSE_STOPPED  = 3'd6
  } parse_phase_e;

  // Where a PDU's data segment goes
  typedef enum logic [2:0] {
    DEST_NONE      = 3'd0,
    DEST_TASK      = 3'd1,
    DEST_CONTROL   = 3'd2,
    DEST_DISCARD   = 3'd3,
    // the ping area of the connection, or a ping that task accepted and pdurx refused
    DEST_PING      = 3'd4,
    DEST_PING_SKIP = 3'd5
  } data_dest_e;

  // PDU receive context, owned by pdurx
  typedef struct packed {
    logic       format_error;
    logic       end_wanted;
    logic       header_digest;
    logic       data_digest;
    sess_t      session;
    logic [BhsWidth-1:0] bhs;
    parse_phase_e phase;
    logic [5:0] bhs_count;
    pdu_len_t   remaining;
    logic [31:0] crc;
    data_dest_e dest;
    task_t      task_index;
    logic       task_valid;
    offset_t    buffer_offset;
    logic [14:0] control_offset;
    logic       digest_error;
    logic [4:0] pad;
  } pdu_rx_ctx_t;

  // PDU transmit context, owned by pdutx
  typedef struct packed {
    logic [PduTxCtxWidth-154-1:0] reserved;
    sn_t        stat_sn;
    sn_t        exp_stat_sn;
    logic [15:0] ring_tail;
    logic [15:0] ring_acked;
    seq_t       stream_end;
    task_t      list_head;
    task_t      list_tail;
    logic       list_valid;
    logic       nop_pending;
    logic [7:0] reserved_flags;
  } pdu_tx_ctx_t;

  // Session configuration, written by firmware after login
  typedef struct packed {
    logic [SessCfgWidth-220-1:0] reserved;
    // DefaultTime2Wait plus DefaultTime2Retain, in seconds
    logic [15:0] retain_seconds;
    logic [47:0] isid;
    logic [15:0] tsih;
    logic [1:0] erl;
    logic       initial_r2t;
    logic       immediate_data;
    logic       data_pdu_in_order;
    logic       data_sequence_in_order;
    pdu_len_t   first_burst_len;
    pdu_len_t   max_burst_len;
    logic [15:0] max_outstanding_r2t;
    logic [8:0] quota;
    logic [ConnPerSess-1:0] conn_valid;
    conn_t [ConnPerSess-1:0] conn_index;
    sn_t        initial_cmd_sn;
    logic       valid;
  } sess_cfg_t;

  // Firmware write of a session configuration, ctx to task
  typedef struct packed {
    sess_t     session;
    sess_cfg_t cfg;
  } sess_setup_t;

  // Session sequence state, owned by task
  typedef struct packed {
    logic [SessSeqWidth-102-1:0] reserved;
    logic [15:0] tsih;
    sn_t        exp_cmd_sn;
    sn_t        max_cmd_sn;
    logic [8:0] entries_held;
    logic [8:0] window_reserved;
    logic       window_closed;
    logic       nop_reopen_due;
    logic       submit_blocked;
    logic       valid;
  } sess_seq_t;

  // Task states
  typedef enum logic [3:0] {
    TASK_FREE        = 4'd0,
    TASK_PROVISIONAL = 4'd1,
    TASK_ORDERING    = 4'd2,
    TASK_COLLECTING  = 4'd3,
    TASK_SUBMITTED   = 4'd4,
    TASK_FIRMWARE    = 4'd5,
    TASK_SENDING     = 4'd6,
    TASK_STATUS_SENT = 4'd7,
    TASK_RETAINED    = 4'd8,
    TASK_ORPHANED    = 4'd9,
    TASK_DRAINING    = 4'd10
  } task_state_e;

  typedef enum logic [1:0] {
    KIND_READ     = 2'd0,
    KIND_WRITE    = 2'd1,
    KIND_FIRMWARE = 2'd2,
    KIND_TOKEN    = 2'd3
  } task_kind_e;

  // Task command entry, owned by task
  typedef struct packed {
    logic [TaskCmdWidth-240-1:0] reserved;
    // ERL 2 task of a dropped connection, waiting for reassignment
    logic       waiting;
    task_state_e state;
    task_kind_e kind;
    sess_t      session;
    conn_t      conn;
    logic [31:0] itt;
    sn_t        cmd_sn;
    logic [23:0] edtl;
    logic [47:0] lba;
    logic [15:0] blocks;
    lun_index_t lun;
    offset_t    data_placed;
    offset_t    r2t_offset;
    logic [3:0] r2t_outstanding;
    logic [15:0] r2t_sn;
    logic [3:0] generation;
  } task_cmd_t;

  // Task transmit entry, owned by pdutx
  typedef struct packed {
    logic [15:0] data_sn_base;
    offset_t    rebase_offset;
    offset_t    segment_len;
    logic [15:0] next_data_sn;
    logic [7:0] scsi_status;
    sn_t        stat_sn;
    task_t      next_task;
    logic       in_list;
    logic       status_pending;
    logic       status_sent;
    logic       sense_valid;
    logic       final_sent;
    logic       ack_pending;
  } task_tx_t;

  // --------------------------------------------------------------------------
  // DRAM structures
  // --------------------------------------------------------------------------

  // Transmit ring slot, 64 bytes. The BHS is stored in wire order (byte 0 first).
  typedef struct packed {
    logic [31:0] data_digest;
    logic [15:0] reserved;
    logic [7:0] slot_len_pad;
    logic       data_digest_valid;
    logic       data_digest_on;
    logic       header_digest_on;
    logic       status_bearing;
    logic       last_of_task;
    logic [2:0] reserved_flags;
    pdu_len_t   data_len;
    addr_t      data_addr;
    logic [BhsWidth-1:0] bhs;
  } tx_slot_t;
  localparam int unsigned TxSlotBytes = 64;

  // Status ring entry, 64 bytes: a copy of a status-bearing PDU's slot
  typedef tx_slot_t status_entry_t;

  // Target Transfer Tag of an R2T, which finds its task without a lookup
  typedef struct packed {
    logic [19:0] reserved;
    logic [3:0]  generation;
    task_t       task_index;
  } ttt_t;

  // Backend command tag: the epoch is set by firmware after each reset.
  typedef struct packed {
    logic [15:0] epoch;
    logic [3:0] generation;
    logic [3:0] reserved;
    task_t      task_index;
  } backend_tag_t;

  typedef enum logic [7:0] {
    BE_OP_READ  = 8'h02,
    BE_OP_WRITE = 8'h01,
    BE_OP_FLUSH = 8'h00
  } backend_opcode_e;

  // Backend submission entry, 64 bytes
  typedef struct packed {
    logic [239:0] reserved;
    logic [31:0] byte_count;
    addr_t       buffer_addr;
    logic [23:0] reserved_addr;
    logic [15:0] blocks;
    logic [63:0] lba;
    logic [15:0] namespace_id;
    logic [7:0]  block_shift;
    logic [7:0]  session;
    backend_tag_t tag;
    logic [23:0] reserved_op;
    backend_opcode_e opcode;
  } backend_sqe_t;

  // Backend completion entry, 16 bytes
  typedef struct packed {
    logic [31:0] residual;
    logic [15:0] sq_head;
    logic [7:0]  sense_len;
    logic [7:0]  status;
    logic [31:0] reserved;
    backend_tag_t tag;
  } backend_cqe_t;

  // Exception record kinds
  typedef enum logic [7:0] {
    EXC_LOGIN       = 8'h01,
    EXC_TEXT        = 8'h02,
    EXC_TMF         = 8'h03,
    EXC_LOGOUT      = 8'h04,
    EXC_SCSI_CMD    = 8'h05,
    EXC_NOP_OUT     = 8'h06,
    EXC_UNMATCHED   = 8'h07,
    EXC_PROTOCOL    = 8'h08,
    EXC_CONN_EVENT  = 8'h09
  } exception_kind_e;

  // Exception record, 64 bytes, popped through the register window. The task field keeps 8 bits
  // at every size, so the flags stay at word 1 bits 23:0.
  typedef struct packed {
    logic [BhsWidth-1:0] bhs;
    logic [31:0] data_len;
    addr_t       data_addr;
    logic [23:0] reserved;
    logic [7:0]  task_index;
    logic [7:0]  session;
    logic [7:0]  conn;
    exception_kind_e kind;
  } exception_record_t;

  // Connection events reported to firmware
  typedef enum logic [3:0] {
    EVT_PEER_FIN       = 4'd1,
    EVT_PEER_RST       = 4'd2,
    EVT_RETX_LIMIT     = 4'd3,
    EVT_KEEPALIVE      = 4'd4,
    EVT_HEADER_DIGEST  = 4'd5,
    EVT_DROPPED        = 4'd6,
    EVT_AXI_ERROR      = 4'd7,
    EVT_CLOSED         = 4'd8,
    EVT_REASSIGN_READY = 4'd9
  } conn_event_e;

  // --------------------------------------------------------------------------
  // Messages between units
  // --------------------------------------------------------------------------

  // Configuration broadcast from fw to every unit
  typedef struct packed {
    logic        stop;
    logic        backend_ready;
    logic        backend_enable;
    logic        force_clock_on;
    logic [UnitCount-1:0] unit_clock_force;
    logic [15:0] epoch;
    logic [4:0]  ts_tick_shift;
    logic [15:0] tx_lead_bytes;
    logic [23:0] cycles_per_us_q8;
    logic [31:0] rto_min_us;
    logic [31:0] rto_max_us;
    logic [31:0] rto_initial_us;
    logic [31:0] delack_us;
    logic [31:0] persist_min_us;
    logic [31:0] persist_max_us;
    logic [31:0] keepalive_idle_ms;
    logic [31:0] keepalive_interval_ms;
    logic [7:0]  keepalive_probes;
    logic [7:0]  retx_limit;
    logic [15:0] default_quota;
    addr_t       task_buffer_base;
    logic [4:0]  task_buffer_shift;
    addr_t       sense_base;
    addr_t       reassembly_base;
    logic [4:0]  reassembly_shift;
    addr_t       tx_ring_base;
    addr_t       status_ring_base;
    addr_t       control_base;
    addr_t       backend_sq_base;
    logic [3:0]  backend_sq_shift;
    addr_t       backend_sq_doorbell;
    addr_t       backend_cq_base;
    logic [3:0]  backend_cq_shift;
    addr_t       fw_rx_ring_base;
    logic [3:0]  fw_rx_ring_shift;
    logic [LunCount-1:0] lun_valid;
    logic [LunCount-1:0][3:0] lun_block_shift;
    logic [LunCount-1:0][15:0] lun_namespace;
  } cw_cfg_t;

  // Segment descriptor, rxparse to tcprx, sent after the checksum verdict
  typedef struct packed {
    conn_t       conn;
    seq_t        seq;
    seq_t        ack;
    tcp_flags_t  flags;
    logic [15:0] window;
    logic        ts_present;
    logic [31:0] ts_val;
    logic [31:0] ts_ecr;
    logic [2:0]  sack_count;
    sack_block_t [SackBlocks-1:0] sack;
    fs_addr_t    payload_addr;
    frame_len_t  payload_len;
    logic [8:0]  frame_id;
    // Clear when the frame found the store full and was cut to its headers. Its payload_len
    // then counts the bytes that were cut, and rxparse has released the frame itself.
    logic        in_store;
  } rx_segment_t;

  // Frame store read, tcprx to rxparse, data returned realigned to lane 0
  typedef struct packed {
    fs_addr_t   addr;
    frame_len_t len;
  } fs_read_req_t;

  typedef struct packed {
    mac_data_t data;
    mac_keep_t keep;
    logic      last;
  } fs_read_data_t;

  typedef struct packed {
    logic [8:0] frame_id;
  } fs_release_t;

  // Unmatched frame to firmware, rxparse to fw
  typedef struct packed {
    mac_data_t  data;
    mac_keep_t  keep;
    logic       last;
    frame_len_t len;
  } fw_frame_beat_t;

  // In-order stream chunk, tcprx to pdurx, first byte in lane 0
  typedef struct packed {
    conn_t     conn;
    mac_data_t data;
    mac_keep_t keep;
    logic      first;
    logic      last;
  } rx_chunk_t;

  // ACK fields of an accepted segment, tcprx to tcptx
  typedef struct packed {
    conn_t       conn;
    seq_t        seq;
    seq_t        ack;
    logic [31:0] window_scaled;
    tcp_flags_t  flags;
    logic        ts_present;
    logic [31:0] ts_ecr;
    logic [2:0]  sack_count;
    sack_block_t [SackBlocks-1:0] sack;
    frame_len_t  payload_len;
  } ack_fields_t;

  // Per-connection event bits, tcprx to tcptx. The consumer never stalls them.
  typedef struct packed {
    conn_t conn;
    logic  ack_now;
    logic  force_ack;
    logic  window_update;
    logic  fin_received;
    logic  conn_down;
  } rx_event_t;

  // Timer commands and expiries
  typedef enum logic [1:0] {
    TIMER_RTO       = 2'd0,
    TIMER_DELACK    = 2'd1,
    TIMER_PERSIST   = 2'd2,
    TIMER_KEEPALIVE = 2'd3
  } timer_kind_e;

  typedef struct packed {
    conn_t       conn;
    timer_kind_e kind;
    logic        arm;
    time_us_t    delay_us;
  } timer_cmd_t;

  typedef struct packed {
    conn_t       conn;
    timer_kind_e kind;
  } timer_expiry_t;

  // Time base, timer to every unit that stamps or compares times
  typedef struct packed {
    time_us_t    now_us;
    logic [31:0] ts_now;
  } time_base_t;

  // PDU header request, pdurx to task, after the header digest has passed
  typedef enum logic [2:0] {
    HDR_COMMAND     = 3'd0,
    HDR_NON_SCSI    = 3'd1,
    HDR_DATA_OUT    = 3'd2,
    HDR_SNACK       = 3'd3,
    HDR_RDATA       = 3'd4
  } hdr_kind_e;

  typedef struct packed {
    hdr_kind_e   kind;
    conn_t       conn;
    sess_t       session;
    logic        immediate;
    sn_t         cmd_sn;
    logic [31:0] itt;
    logic [31:0] ttt;
    logic [BhsWidth-1:0] bhs;
  } hdr_req_t;

  typedef enum logic [2:0] {
    HDR_ACCEPT      = 3'd0,
    HDR_DISCARD     = 3'd1,
    HDR_TASK_SET_FULL = 3'd2,
    HDR_TO_FIRMWARE = 3'd3,
    HDR_PROTOCOL_ERROR = 3'd4,
    HDR_TOO_MANY_IMMEDIATE = 3'd5,
    HDR_HEADER_TO_FIRMWARE = 3'd6,
    HDR_PING        = 3'd7
  } hdr_verdict_e;

  typedef struct packed {
    conn_t        conn;
    hdr_verdict_e verdict;
    task_t        task_index;
    addr_t        data_addr;
    offset_t      data_limit;
  } hdr_rsp_t;

  // End of a PDU, pdurx to task, after its data digest and DRAM writes completed
  typedef struct packed {
    hdr_kind_e   kind;
    conn_t       conn;
    task_t       task_index;
    logic        task_valid;
    logic        commit;
    logic        final_flag;
    sn_t         exp_stat_sn;
    offset_t     offset;
    offset_t     length;
    sn_t         data_sn;
    logic        ping;
    logic [31:0] itt;
  } pdu_end_t;

  // Receive errors, pdurx to erl
  typedef enum logic [2:0] {
    RXERR_HEADER_DIGEST = 3'd0,
    RXERR_DATA_DIGEST   = 3'd1,
    RXERR_FORMAT        = 3'd2,
    RXERR_SNACK         = 3'd3,
    RXERR_UNEXPECTED    = 3'd4,
    RXERR_IMMEDIATE     = 3'd5
  } rx_error_kind_e;

  typedef struct packed {
    rx_error_kind_e kind;
    conn_t       conn;
    task_t       task_index;
    logic        task_valid;
    logic [BhsWidth-1:0] bhs;
  } rx_error_t;

  // Control area of a connection: login slot at 0, ping area at 16 KiB
  localparam int unsigned ControlAreaShift = 15;
  localparam int unsigned HeaderRecordBytes = 64;
  localparam int unsigned LoginDataOffset = HeaderRecordBytes;
  localparam int unsigned LoginDataBytes = 8192;
  localparam int unsigned PingAreaOffset = 16384;
  localparam int unsigned PingAreaBytes = 16384;

  // Queued ping echoes and Rejects of one connection that hold back its received bytes
  localparam int unsigned AnswerHoldItems = 4;

  // Rejected header, erl to pdutx, one for every TXW_REJECT on the erl work queue
  typedef struct packed {
    conn_t               conn;
    logic [BhsWidth-1:0] bhs;
  } reject_header_t;

  // Transmit work, task and erl to pdutx
  typedef enum logic [3:0] {
    TXW_DATA_IN       = 4'd0,
    TXW_R2T           = 4'd1,
    TXW_STATUS        = 4'd2,
    TXW_NOP_REPLY     = 4'd3,
    TXW_NOP_WINDOW    = 4'd4,
    TXW_NOP_EXPSTATSN = 4'd5,
    TXW_REJECT        = 4'd6,
    TXW_DATA_RESEND   = 4'd7,
    TXW_STATUS_RESEND = 4'd8,
    TXW_RECOVERY_R2T  = 4'd9,
    TXW_FIRMWARE      = 4'd10,
    TXW_STATUS_REPLAY = 4'd11,
    TXW_PING_ECHO     = 4'd12
  } tx_work_kind_e;

  typedef struct packed {
    tx_work_kind_e kind;
    conn_t       conn;
    task_t       task_index;
    logic [31:0] itt;
    sn_t         sn;
    offset_t     offset;
    offset_t     length;
    logic [7:0]  status;
    logic [7:0]  reason;
    logic [7:0]  sense_len;
    logic [31:0] residual;
    addr_t       data_addr;
  } tx_work_t;

  // Data-In replay request, sent to pdutx as a TXW_DATA_RESEND work item. The PDUs before
  // begin_sn are rebuilt from the task's rebase point with its old segment length and skipped,
  // unless offset_given names the byte offset of begin_sn. From begin_sn on, run_length PDUs are
  // sent (0 sends every PDU up to the last byte), with the connection's current segment length
  // when resegment is set. An R-Data replay (rdata) sends every PDU from begin_sn, becomes the
  // task's new rebase point and ends with a SCSI Response that carries snack_tag, status and
  // sense_len.
  typedef struct packed {
    conn_t       conn;
    task_t       task_index;
    logic [31:0] itt;
    addr_t       data_addr;
    offset_t     length;
    sn_t         begin_sn;
    logic        offset_given;
    offset_t     begin_offset;
    sn_t         run_length;
    logic        resegment;
    logic        rdata;
    logic [31:0] snack_tag;
    logic [7:0]  status;
    logic [7:0]  sense_len;
  } datain_replay_t;

  localparam int unsigned ReplayOffsetGivenBit = 0;
  localparam int unsigned ReplayResegmentBit = 1;
  // A TXW_DATA_IN that restarts a reassigned READ at sn counts its bursts from the rebase point
  localparam int unsigned DataInRestartBit = 2;
  // An R-Data replay carries its SNACK Tag in the residual field, because its run has no length
  localparam int unsigned ReplayRdataBit = 3;

  // Pack a replay request into its work item
  function automatic tx_work_t datain_replay_work(datain_replay_t replay);
    tx_work_t work;
    work = '0;
    work.kind = TXW_DATA_RESEND;
    work.conn = replay.conn;
    work.task_index = replay.task_index;
    work.itt = replay.itt;
    work.data_addr = replay.data_addr;
    work.length = replay.length;
    work.sn = replay.begin_sn;
    work.offset = replay.begin_offset;
    work.residual = replay.rdata ? replay.snack_tag : replay.run_length;
    work.status = replay.status;
    work.sense_len = replay.sense_len;
    work.reason[ReplayOffsetGivenBit] = replay.offset_given;
    work.reason[ReplayResegmentBit] = replay.resegment;
    work.reason[ReplayRdataBit] = replay.rdata;
    return work;
  endfunction

  // Fast completion notice, task to tcptx, so the payload fetch starts early
  typedef struct packed {
    conn_t   conn;
    task_t   task_index;
    addr_t   data_addr;
    offset_t length;
  } tx_prefetch_t;

  // Opens of a connection counted modulo four. pdutx and tcptx both count the CONN_OPEN
  // commands of each connection and stamp their hints and acknowledgements with the count, so
  // either side can tell a message of an earlier use of the connection from a current one.
  typedef logic [1:0] open_count_t;

  // Slot hint, pdutx to tcptx, posted as the slot write starts
  typedef struct packed {
    conn_t       conn;
    open_count_t open_count;
    logic [15:0] slot;
    seq_t        stream_end;
    tx_slot_t    contents;
  } tx_hint_t;

  // Acknowledged slots, tcptx to pdutx
  typedef struct packed {
    conn_t       conn;
    open_count_t open_count;
    logic [15:0] acked_slot;
  } tx_acked_t;

  // Task release and state changes, pdutx to task
  typedef enum logic [1:0] {
    TXDONE_CREDIT   = 2'd0,
    TXDONE_ACKED    = 2'd1,
    TXDONE_R2T_SENT = 2'd2,
    // The echo of a ping with data has left. It has no task, so task_index repeats the echo's own.
    TXDONE_PING     = 2'd3
  } tx_done_kind_e;

  typedef struct packed {
    tx_done_kind_e kind;
    task_t       task_index;
    sn_t         stat_sn;
  } tx_done_t;

  // Backend completion fetched by task, task to pdutx
  typedef struct packed {
    task_t       task_index;
    logic [7:0]  status;
    logic [7:0]  sense_len;
    logic [31:0] residual;
  } completion_t;

  // Requests that firmware handles, task to fw, released in CmdSN order
  typedef struct packed {
    exception_kind_e kind;
    conn_t       conn;
    sess_t       session;
    task_t       task_index;
    addr_t       record_addr;
    addr_t       data_addr;
    logic [31:0] data_len;
  } fw_request_t;

  // Immediate request without data, pdurx to fw with its header and no entry
  typedef struct packed {
    exception_kind_e kind;
    conn_t       conn;
    sess_t       session;
    logic [BhsWidth-1:0] bhs;
  } fw_header_t;

  // Firmware command completion, fw to task
  typedef struct packed {
    task_t       task_index;
    logic [7:0]  status;
    logic [7:0]  sense_len;
    logic [31:0] residual;
  } fw_completion_t;

  // Firmware PDU and raw frame submission, fw to pdutx and tcptx
  typedef struct packed {
    conn_t       conn;
    addr_t       addr;
    pdu_len_t    data_len;
    logic        fill_stat_sn;
    logic        advance_stat_sn;
    logic        fill_cmd_sn;
  } fw_pdu_t;

  typedef struct packed {
    addr_t       addr;
    frame_len_t  len;
  } raw_frame_t;

  // Connection commands from fw, and from erl to drop a connection
  typedef enum logic [2:0] {
    CONN_OPEN  = 3'd0,
    CONN_FIN   = 3'd1,
    CONN_DROP  = 3'd2,
    CONN_CLOSE = 3'd3,
    CONN_STOP  = 3'd4,
    CONN_UPDATE = 3'd5
  } conn_op_e;

  typedef struct packed {
    conn_op_e op;
    conn_t    conn;
  } conn_cmd_t;

  // Connection table maintenance, fw to rxparse
  typedef enum logic [1:0] {
    CTAB_INSERT = 2'd0,
    CTAB_DELETE = 2'd1
  } conn_table_op_e;

  typedef struct packed {
    conn_table_op_e op;
    conn_t    conn;
  } conn_table_cmd_t;

  typedef enum logic [1:0] {
    CTAB_OK       = 2'd0,
    CTAB_FULL     = 2'd1,
    CTAB_CLASH    = 2'd2,
    CTAB_NOT_FOUND = 2'd3
  } conn_table_status_e;

  typedef struct packed {
    conn_t              conn;
    conn_table_status_e status;
  } conn_table_rsp_t;

  // Connection events, several units to fw
  typedef struct packed {
    conn_t       conn;
    conn_event_e kind;
  } conn_event_t;

  // Recovery actions, erl to task
  typedef enum logic [2:0] {
    RECOVER_TASK_ABORT   = 3'd0,
    RECOVER_CONN_DOWN    = 3'd1,
    RECOVER_REASSIGN     = 3'd2,
    RECOVER_DIGEST_ERROR = 3'd3,
    RECOVER_CONN_QUIET   = 3'd4,
    RECOVER_SESSION_ABORT = 3'd5,
    RECOVER_CONN_OPEN    = 3'd6,
    RECOVER_STATUS_ACK   = 3'd7
  } recover_kind_e;

  typedef struct packed {
    recover_kind_e kind;
    conn_t       conn;
    conn_t       new_conn;
    task_t       task_index;
    offset_t     offset;
    offset_t     length;
    sn_t         sn;
  } recover_t;

  // Receive drop counters, several units to fw
  typedef enum logic [3:0] {
    DROP_MAC_ERROR    = 4'd0,
    DROP_IP_CHECKSUM  = 4'd1,
    DROP_TCP_CHECKSUM = 4'd2,
    DROP_RUNT         = 4'd3,
    DROP_OVERSIZE     = 4'd4,
    DROP_FRAGMENT     = 4'd5,
    DROP_STORE_FULL   = 4'd6,
    DROP_FW_RING_FULL = 4'd7,
    DROP_OUT_OF_WINDOW = 4'd8,
    DROP_PAWS         = 4'd9,
    DROP_OOO_LIMIT    = 4'd10,
    DROP_BAD_HEADER   = 4'd11
  } drop_reason_e;
  localparam int unsigned DropReasonCount = 12;

  // --------------------------------------------------------------------------
  // DMA clients
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    DMA_RD_TCPTX = 3'd0,
    DMA_RD_TCPRX = 3'd1,
    DMA_RD_TASK  = 3'd2,
    DMA_RD_PDUTX = 3'd3,
    DMA_RD_FW    = 3'd4
  } dma_read_client_e;
  localparam int unsigned DmaReadClients = 5;

  typedef enum logic [2:0] {
    DMA_WR_PDURX = 3'd0,
    DMA_WR_TCPRX = 3'd1,
    DMA_WR_TCPTX = 3'd2,
    DMA_WR_PDUTX = 3'd3,
    DMA_WR_TASK  = 3'd4,
    DMA_WR_FW    = 3'd5
  } dma_write_client_e;
  localparam int unsigned DmaWriteClients = 6;

  // DRAM regions, used to sort AXI errors
  typedef enum logic [3:0] {
    REGION_TASK_BUFFER = 4'd0,
    REGION_SENSE       = 4'd1,
    REGION_REASSEMBLY  = 4'd2,
    REGION_TX_RING     = 4'd3,
    REGION_STATUS_RING = 4'd4,
    REGION_CONTROL     = 4'd5,
    REGION_BACKEND_SQ  = 4'd6,
    REGION_BACKEND_DB  = 4'd7,
    REGION_BACKEND_CQ  = 4'd8,
    REGION_FW_RING     = 4'd9
  } dram_region_e;

  // A request names its connection (or task) so an error can stop the right one.
  typedef struct packed {
    addr_t        addr;
    dma_len_t     len;
    dma_tag_t     tag;
    dram_region_e region;
    conn_t        conn;
  } dma_req_t;

  typedef struct packed {
    axi_data_t data;
    logic      last;
    logic      error;
    dma_tag_t  tag;
  } dma_read_data_t;

  typedef struct packed {
    axi_data_t data;
    axi_strb_t strb;
    logic      last;
  } dma_write_data_t;

  typedef struct packed {
    dma_tag_t tag;
    logic     error;
  } dma_write_done_t;

  // AXI error report, dma to fw
  typedef struct packed {
    dram_region_e region;
    conn_t        conn;
    logic         write;
    addr_t        addr;
  } dma_error_t;

  // --------------------------------------------------------------------------
  // Indirect context access, fw to ctx
  // --------------------------------------------------------------------------
  localparam int unsigned CtxMaxWidth = 1024;
  localparam int unsigned CtxWordCount = CtxMaxWidth / 32;

  typedef struct packed {
    ctx_table_e table_id;
    logic [7:0] index;
    logic       write;
    logic [CtxMaxWidth-1:0] data;
  } ctx_access_req_t;

  typedef struct packed {
    logic [CtxMaxWidth-1:0] data;
  } ctx_access_rsp_t;

  // --------------------------------------------------------------------------
  // Register map (byte addresses on APB)
  // --------------------------------------------------------------------------
  localparam logic [31:0] BlockId = 32'h4357_0100;

  localparam apb_addr_t RegId               = 16'h0000;
  localparam apb_addr_t RegCtrl             = 16'h0004;
  localparam apb_addr_t RegStatus           = 16'h0008;
  localparam apb_addr_t RegIrqStatus        = 16'h000C;
  localparam apb_addr_t RegIrqMask          = 16'h0010;
  localparam apb_addr_t RegIrqModCount      = 16'h0014;
  localparam apb_addr_t RegIrqModTime       = 16'h0018;
  localparam apb_addr_t RegEpoch            = 16'h001C;
  localparam apb_addr_t RegPowerCtrl        = 16'h0020;
  localparam apb_addr_t RegPowerStatus      = 16'h0024;

  // Time base and TCP limits
  localparam apb_addr_t RegCyclesPerUs      = 16'h0040;
  localparam apb_addr_t RegTsTickShift      = 16'h0044;
  localparam apb_addr_t RegTxLeadBytes      = 16'h0048;
  localparam apb_addr_t RegRtoMin           = 16'h004C;
  localparam apb_addr_t RegRtoMax           = 16'h0050;
  localparam apb_addr_t RegRtoInitial       = 16'h0054;
  localparam apb_addr_t RegDelack           = 16'h0058;
  localparam apb_addr_t RegPersistMin       = 16'h005C;
  localparam apb_addr_t RegPersistMax       = 16'h0060;
  localparam apb_addr_t RegKeepaliveIdle    = 16'h0064;
  localparam apb_addr_t RegKeepaliveIntvl   = 16'h0068;
  localparam apb_addr_t RegKeepaliveProbes  = 16'h006C;
  localparam apb_addr_t RegRetxLimit        = 16'h0070;
  localparam apb_addr_t RegDefaultQuota     = 16'h0074;
  localparam apb_addr_t RegTimeNow          = 16'h0078;

  // DRAM regions (low word holds address bits 31:0, high word bits 39:32)
  localparam apb_addr_t RegTaskBufBaseLo    = 16'h0100;
  localparam apb_addr_t RegTaskBufBaseHi    = 16'h0104;
  localparam apb_addr_t RegTaskBufShift     = 16'h0108;
  localparam apb_addr_t RegSenseBaseLo      = 16'h0110;
  localparam apb_addr_t RegSenseBaseHi      = 16'h0114;
  localparam apb_addr_t RegReasmBaseLo      = 16'h0120;
  localparam apb_addr_t RegReasmBaseHi      = 16'h0124;
  localparam apb_addr_t RegReasmShift       = 16'h0128;
  localparam apb_addr_t RegTxRingBaseLo     = 16'h0130;
  localparam apb_addr_t RegTxRingBaseHi     = 16'h0134;
  localparam apb_addr_t RegStatusRingBaseLo = 16'h0140;
  localparam apb_addr_t RegStatusRingBaseHi = 16'h0144;
  localparam apb_addr_t RegControlBaseLo    = 16'h0150;
  localparam apb_addr_t RegControlBaseHi    = 16'h0154;

  // Backend rings
  localparam apb_addr_t RegBeSqBaseLo       = 16'h0200;
  localparam apb_addr_t RegBeSqBaseHi       = 16'h0204;
  localparam apb_addr_t RegBeSqShift        = 16'h0208;
  localparam apb_addr_t RegBeSqTail         = 16'h020C;
  localparam apb_addr_t RegBeSqDoorbellLo   = 16'h0210;
  localparam apb_addr_t RegBeSqDoorbellHi   = 16'h0214;
  localparam apb_addr_t RegBeCqBaseLo       = 16'h0220;
  localparam apb_addr_t RegBeCqBaseHi       = 16'h0224;
  localparam apb_addr_t RegBeCqShift        = 16'h0228;
  localparam apb_addr_t RegBeCqHead         = 16'h022C;
  localparam apb_addr_t RegBeCqDoorbell     = 16'h0230;
  localparam apb_addr_t RegBeStatus         = 16'h0234;

  // Firmware receive ring
  localparam apb_addr_t RegFwRxBaseLo       = 16'h0300;
  localparam apb_addr_t RegFwRxBaseHi       = 16'h0304;
  localparam apb_addr_t RegFwRxShift        = 16'h0308;
  localparam apb_addr_t RegFwRxHead         = 16'h030C;
  localparam apb_addr_t RegFwRxTail         = 16'h0310;

  // Exception queue: RegExqData is a 64-byte window onto the head record
  localparam apb_addr_t RegExqStatus        = 16'h0400;
  localparam apb_addr_t RegExqPop           = 16'h0404;
  localparam apb_addr_t RegExqData          = 16'h0440;

  // Connection events
  localparam apb_addr_t RegEvqStatus        = 16'h0480;
  localparam apb_addr_t RegEvqPop           = 16'h0484;

  // Firmware PDU submission
  localparam apb_addr_t RegFwPduAddrLo      = 16'h0500;
  localparam apb_addr_t RegFwPduAddrHi      = 16'h0504;
  localparam apb_addr_t RegFwPduLen         = 16'h0508;
  localparam apb_addr_t RegFwPduCtrl        = 16'h050C;
  localparam apb_addr_t RegFwPduStatus      = 16'h0510;

  // Raw frame transmit
  localparam apb_addr_t RegRawTxAddrLo      = 16'h0540;
  localparam apb_addr_t RegRawTxAddrHi      = 16'h0544;
  localparam apb_addr_t RegRawTxLen         = 16'h0548;
  localparam apb_addr_t RegRawTxCtrl        = 16'h054C;
  localparam apb_addr_t RegRawTxStatus      = 16'h0550;

  // Firmware command completion
  localparam apb_addr_t RegFwCmpTask        = 16'h0580;
  localparam apb_addr_t RegFwCmpStatus      = 16'h0584;
  localparam apb_addr_t RegFwCmpResidual    = 16'h0588;
  localparam apb_addr_t RegFwCmpGo          = 16'h058C;

  // Connection commands and connection table
  localparam apb_addr_t RegConnCmd          = 16'h0600;
  localparam apb_addr_t RegConnCmdStatus    = 16'h0604;
  localparam apb_addr_t RegConnTableCmd     = 16'h0608;
  localparam apb_addr_t RegConnTableStatus  = 16'h060C;

  // Indirect context access: RegCtxData holds 32 words, word 0 is bits 31:0
  localparam apb_addr_t RegCtxSelect        = 16'h0700;
  localparam apb_addr_t RegCtxCmd           = 16'h0704;
  localparam apb_addr_t RegCtxStatus        = 16'h0708;
  localparam apb_addr_t RegCtxData          = 16'h0780;

  // LUN table, one word per LUN: valid (31), block shift (19:16), namespace (15:0)
  localparam apb_addr_t RegLunTable         = 16'h0800;

  // Statistics counters, one word each, indexed by drop_reason_e and then the rest
  localparam apb_addr_t RegStatBase         = 16'h0900;
  localparam apb_addr_t RegStatRxFrames     = 16'h0980;
  localparam apb_addr_t RegStatTxFrames     = 16'h0984;
  localparam apb_addr_t RegStatRxPdus       = 16'h0988;
  localparam apb_addr_t RegStatTxPdus       = 16'h098C;
  localparam apb_addr_t RegStatRetransmits  = 16'h0990;
  localparam apb_addr_t RegStatDigestErrors = 16'h0994;

  // Control register bits
  localparam int unsigned CtrlStopBit = 0;
  localparam int unsigned CtrlBackendEnableBit = 1;
  localparam int unsigned CtrlForceClockBit = 2;
  localparam int unsigned CtrlBackendDrainedBit = 3;

  // Status register bits
  localparam int unsigned StatusInitDoneBit = 0;
  localparam int unsigned StatusIdleBit = 1;
  localparam int unsigned StatusBackendStoppedBit = 2;

  // Interrupt sources
  localparam int unsigned IrqException = 0;
  localparam int unsigned IrqConnEvent = 1;
  localparam int unsigned IrqFwRxFrame = 2;
  localparam int unsigned IrqAxiError = 3;
  localparam int unsigned IrqBackendStopped = 4;
  localparam int unsigned IrqFwPduDone = 5;
  localparam int unsigned IrqRawTxDone = 6;
  localparam int unsigned IrqCount = 7;

  // Reset defaults
  localparam logic [23:0] DefaultCyclesPerUsQ8 = 24'd100000;
  localparam logic [4:0] DefaultTsTickShift = 5'd10;
  localparam logic [15:0] DefaultTxLeadBytes = 16'd128;
  localparam logic [31:0] DefaultRtoMinUs = 32'd200_000;
  localparam logic [31:0] DefaultRtoMaxUs = 32'd60_000_000;
  localparam logic [31:0] DefaultRtoInitialUs = 32'd1_000_000;
  localparam logic [31:0] DefaultDelackUs = 32'd40_000;
  localparam logic [31:0] DefaultPersistMinUs = 32'd200_000;
  localparam logic [31:0] DefaultPersistMaxUs = 32'd60_000_000;
  localparam logic [31:0] DefaultKeepaliveIdleMs = 32'd7_200_000;
  localparam logic [31:0] DefaultKeepaliveIntvlMs = 32'd75_000;
  localparam logic [7:0] DefaultKeepaliveProbes = 8'd9;
  localparam logic [7:0] DefaultRetxLimit = 8'd15;
  localparam logic [15:0] DefaultQuota = 16'd8;
  localparam logic [4:0] DefaultTaskBufShift = 5'd20;
  localparam logic [4:0] DefaultReasmShift = 5'd16;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  // Serial number comparison, RFC 1982 style, for TCP and iSCSI sequence numbers
  function automatic logic seq_lt(seq_t a, seq_t b);
    seq_t difference;
    difference = a - b;
    return difference[SeqWidth-1];
  endfunction

  function automatic logic seq_le(seq_t a, seq_t b);
    return (a == b) || seq_lt(a, b);
  endfunction

  // Task buffer address of a task
  function automatic addr_t task_buffer_addr(addr_t base, logic [4:0] shift, task_t index);
    return base + (addr_t'(index) << shift);
  endfunction

endpackage
