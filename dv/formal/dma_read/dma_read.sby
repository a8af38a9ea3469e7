[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 11
cover: mode cover
cover: depth 20
cover: vcd off

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS --top cw_dma_read_client_formal cw_pkg.sv cw_dma_pkg_reduced.sv cw_sram_1r1w_narrow.sv cw_fifo.sv cw_dma_splitter_free.sv cw_dma_read_client.sv cw_dma_read_client_formal.sv
prep -top cw_dma_read_client_formal

[files]
../../../rtl/pkg/cw_pkg.sv
cw_dma_pkg_reduced.sv
cw_sram_1r1w_narrow.sv
../../../rtl/lib/cw_fifo.sv
cw_dma_splitter_free.sv
../../../rtl/dma/cw_dma_read_client.sv
cw_dma_read_client_formal.sv
