// Reduced DMA package for the read return proof

package cw_dma_pkg;
  import cw_pkg::*;

  localparam int unsigned ReadSlots = 2;
  localparam int unsigned ReadSlotWidth = $clog2(ReadSlots);
  localparam int unsigned BurstLenWidth = 1;
  localparam int unsigned ReadBufferDepth = ReadSlots * (1 << BurstLenWidth);
  localparam int unsigned ReadOutputDepth = 4;

  typedef logic [BurstLenWidth-1:0] burst_len_t;

  typedef struct packed {
    addr_t        addr;
    burst_len_t   len;
    logic         last;
    dma_tag_t     tag;
    dram_region_e region;
    conn_t        conn;
  } dma_burst_t;

  typedef struct packed {
    axi_data_t data;
    logic      error;
  } read_beat_t;

endpackage
