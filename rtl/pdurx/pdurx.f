rtl/pdurx/cw_pdurx_pkg.sv
rtl/pdurx/cw_pdurx_context.sv
rtl/pdurx/cw_pdurx_parse.sv
rtl/pdurx/cw_pdurx_check.sv
rtl/pdurx/cw_pdurx_park.sv
rtl/pdurx/cw_pdurx_place.sv
rtl/pdurx/cw_pdurx.sv
