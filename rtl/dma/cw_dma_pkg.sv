// DMA engine definitions

package cw_dma_pkg;
  import cw_pkg::*;

  // Each outstanding burst has its own ID, so a response selects its slot directly
  localparam int unsigned ReadSlots = 8;

  // tcprx keeps at most four 256-byte pieces in flight and fw one 48-byte header, which can cross a
  // 4 KiB page. They share the eight read IDs of one client: tcprx 8-11, fw 12-13.
  localparam int unsigned TcprxReadSlots = 4;
  localparam int unsigned FwReadSlots = 2;
  localparam int unsigned FwReadIdBase = 12;
  localparam int unsigned WriteSlots = 4;
  localparam int unsigned WriteSlotWidth = $clog2(WriteSlots);
  localparam int unsigned WriteClientWidth = AxiIdWidth - WriteSlotWidth;

  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned BurstLenWidth = $clog2(AxiMaxBeats);

  // A request of 65535 bytes at byte 15 of a beat spans 4097 beats
  localparam int unsigned RequestBeatWidth = 13;

  localparam int unsigned WriteBufferDepth = 2 * AxiMaxBeats;
  localparam int unsigned ReadOutputDepth = 4;

  typedef logic [BurstLenWidth-1:0] burst_len_t;

  // Read slots and first AXI ID of each read client
  function automatic int unsigned read_slots(int unsigned client);
    case (client)
      unsigned'(int'(DMA_RD_TCPRX)): return TcprxReadSlots;
      unsigned'(int'(DMA_RD_FW)): return FwReadSlots;
      default: return ReadSlots;
    endcase
  endfunction

  function automatic int unsigned read_id_base(int unsigned client);
    return client == unsigned'(int'(DMA_RD_FW)) ? FwReadIdBase : client * ReadSlots;
  endfunction

  // One AXI burst cut from a client request
  typedef struct packed {
    addr_t        addr;
    burst_len_t   len;
    logic         last;
    dma_tag_t     tag;
    dram_region_e region;
    conn_t        conn;
  } dma_burst_t;

  // Beat held for the W channel
  typedef struct packed {
    axi_data_t data;
    axi_strb_t strb;
  } write_beat_t;

  // Beat held in a read buffer
  typedef struct packed {
    axi_data_t data;
    logic      error;
  } read_beat_t;

endpackage
