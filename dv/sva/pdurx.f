dv/sva/cw_pdurx_checker.sv
dv/sva/cw_pdurx_check_checker.sv
