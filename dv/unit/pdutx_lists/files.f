dv/unit/pdutx_lists/waivers.vlt
rtl/pkg/cw_pkg.sv
-f rtl/lib/lib.f
rtl/pdutx/cw_pdutx_pkg.sv
rtl/pdutx/cw_pdutx_lists.sv
-f dv/sva/lib.f
dv/unit/pdutx_lists/tb_pdutx_lists.sv
