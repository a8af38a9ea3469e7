`verilator_config

// The unit uses only some of its package's constants
lint_off -rule UNUSEDPARAM -file "*rtl/pdutx/cw_pdutx_pkg.sv"
