dv/unit/pdutx_fwread/waivers.vlt
rtl/pkg/cw_pkg.sv
-f rtl/lib/lib.f
rtl/pdutx/cw_pdutx_pkg.sv
rtl/pdutx/cw_pdutx_fwread.sv
-f dv/sva/lib.f
dv/unit/pdutx_fwread/tb_pdutx_fwread.sv
