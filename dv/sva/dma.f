dv/sva/cw_dma_checker.sv
dv/sva/cw_dma_read_client_checker.sv
