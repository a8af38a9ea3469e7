// TCP receive definitions

package cw_tcprx_pkg;
  import cw_pkg::*;

  // Receive context with the delayed-ACK deadline carved from the reserved bits.
  // Keep the layout bit for bit equal to tcp_rx_ctx_t until the shared package
  // carries delack_deadline itself.
  localparam int unsigned RxCtxFieldBits = 443 + 32;

  typedef struct packed {
    logic [TcpRxCtxWidth-RxCtxFieldBits-1:0] reserved;
    time_us_t delack_deadline;
    tcp_state_e state;
    seq_t rcv_nxt;
    seq_t deliver_ptr;
    seq_t rcv_adv;
    logic [31:0] ts_recent;
    seq_t last_ack_seq;
    logic [2:0] ooo_count;
    sack_block_t [SackBlocks-1:0] ooo_blocks;
    logic [1:0] unacked_segments;
    logic delack_armed;
    logic fin_received;
    logic drain_active;
    logic [15:0] frames_accepted;
  } rx_ctx_t;

  // Receive context fields that the decision stages read before the commit
  typedef struct packed {
    tcp_state_e  state;
    seq_t        rcv_nxt;
    logic [2:0]  ooo_count;
    logic [1:0]  unacked_segments;
    logic        delack_armed;
    logic        drain_active;
  } ctx_flags_t;

  // Fields of the send context that tcprx reads
  typedef struct packed {
    seq_t snd_max;
    seq_t last_ack_sent;
  } tx_view_t;

  // Fields of the connection configuration that tcprx reads
  typedef struct packed {
    seq_t        irs;
    logic [31:0] peer_ts_recent;
    logic [15:0] mss;
    logic [3:0]  snd_wscale;
    logic        ts_enabled;
    logic        sack_enabled;
  } cfg_view_t;

  // Segment fields that the decision stages read
  typedef struct packed {
    conn_t       conn;
    seq_t        seq;
    seq_t        ack;
    tcp_flags_t  flags;
    logic        ts_present;
    logic [31:0] ts_val;
    fs_addr_t    payload_addr;
    frame_len_t  payload_len;
    logic [8:0]  frame_id;
    logic        in_store;
  } segment_view_t;

  // Segment fields that only the ACK fields carry. They wait beside the
  // pipeline and rejoin the item at its commit.
  typedef struct packed {
    logic [15:0]                  window;
    frame_len_t                   sent_len;
    logic [31:0]                  ts_ecr;
    logic [2:0]                   sack_count;
    sack_block_t [SackBlocks-1:0] sack;
  } ack_side_t;

  // One unit of work: a segment, a connection command or a drain report. A
  // report carries the new delivery pointer in segment.seq.
  typedef struct packed {
    logic          command;
    logic          report;
    conn_op_e      op;
    segment_view_t segment;
  } item_t;

  // Byte ranges of one segment that go to the frame store reader
  localparam int unsigned RangeCount = SackBlocks + 1;

  typedef struct packed {
    logic       valid;
    seq_t       seq;
    fs_addr_t   addr;
    frame_len_t len;
  } range_t;

  // A delivery (one range to rx_chunk) or a reassembly write (ranges to DRAM)
  typedef struct packed {
    conn_t                   conn;
    logic [8:0]              frame;
    logic                    write;
    range_t [RangeCount-1:0] ranges;
  } job_t;

  // One frame store read, to pdurx or to DRAM
  typedef struct packed {
    conn_t      conn;
    logic [8:0] frame;
    fs_addr_t   addr;
    frame_len_t len;
    logic       to_dram;
    addr_t      dram_addr;
    logic       release_frame;
  } read_piece_t;

  // One reassembly write request
  typedef struct packed {
    addr_t      addr;
    frame_len_t len;
    conn_t      conn;
    logic       job_last;
  } write_piece_t;

  // Stream bytes that the drain must deliver, in sequence order per connection
  typedef struct packed {
    conn_t conn;
    seq_t  start;
    seq_t  stop;
  } extent_t;

  // Older jobs that an extent waits for before its drain starts. Jobs of each
  // kind finish in order, so a count of the ones still open is enough.
  localparam int JobCountWidth = 9;
  typedef logic [JobCountWidth-1:0] job_count_t;

  typedef struct packed {
    extent_t    extent;
    job_count_t deliver_wait;
    job_count_t write_wait;
  } extent_entry_t;

  // Report queue depth, which also bounds the extents open at once
  localparam int unsigned ReportDepth = 8;

  // Drain queue depth. Eight held connections can each keep a waiting extent, and a deeper
  // queue would gain nothing, because no more than ReportDepth extents are open.
  localparam int unsigned ExtentDepth = 8;

  // Drain report, back into the pipeline when an extent has been delivered
  typedef struct packed {
    conn_t conn;
    seq_t  deliver_ptr;
  } report_t;

  // Block update of one segment, from the block network to the commit stage
  typedef struct packed {
    logic                         in_order;
    logic                         has_bytes;
    logic                         any_touch;
    logic                         overflow;
    seq_t                         end_seq;
    seq_t                         merged_right;
    logic [2:0]                   count;
    sack_block_t [SackBlocks-1:0] blocks;
    logic [RangeCount-1:0]        gap_valid;
    seq_t [RangeCount-1:0]        gap_start;
    seq_t [RangeCount-1:0]        gap_stop;
  } block_update_t;

  // Everything the commit stage sends for one item
  typedef struct packed {
    conn_t        conn;
    rx_ctx_t      rx_context;
    logic         write_context;
    logic         send_ack_fields;
    ack_fields_t  ack;
    logic         send_event;
    rx_event_t    rx_event;
    logic         send_drop;
    drop_reason_e drop;
    logic         send_timer;
    timer_cmd_t   timer;
    logic         send_conn_event;
    conn_event_e  conn_event;
    logic         release_frame;
    logic [8:0]   frame_id;
    logic         send_job;
    job_t         job;
    logic         send_extent;
    extent_t      extent;
    logic         needs_quiet;
    logic         command;
    logic         report;
  } result_t;

endpackage
