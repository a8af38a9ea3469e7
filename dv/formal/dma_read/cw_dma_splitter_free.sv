// Pass-through splitter for the read return proof

module cw_dma_splitter
  import cw_pkg::*;
  import cw_dma_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       accept,
    input  logic       req_valid,
    output logic       req_ready,
    input  dma_req_t   req,
    output logic       burst_valid,
    output dma_burst_t burst,
    input  logic       burst_take,
    output logic       busy
);

  // Offer the harness request as one burst, with its length and last flag in the low length bits.
  // Only the fields that steer the return path are kept, to keep the proof small.
  assign burst_valid = req_valid;
  assign req_ready = burst_take;
  assign burst.addr = '0;
  assign burst.len = burst_len_t'(req.len);
  assign burst.last = req.len[BurstLenWidth];
  assign burst.tag = dma_tag_t'(req.tag[1:0]);
  assign burst.region = req.region;
  assign burst.conn = '0;
  assign busy = req_valid;

  logic unused;
  assign unused = ^{clk, rst_n, accept, req};

endmodule
