[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -U SYNTHESIS -DCW_SIZE_REDUCED --top cw_timer_formal cw_pkg.sv cw_cfg_if.sv cw_level_if.sv cw_msg_if.sv cw_sram_1r1w.sv cw_timer_base.sv cw_timer.sv cw_timer_formal.sv
prep -top cw_timer_formal

[files]
../../../rtl/pkg/cw_pkg.sv
../../../rtl/if/cw_cfg_if.sv
../../../rtl/if/cw_level_if.sv
../../../rtl/if/cw_msg_if.sv
../../../rtl/lib/cw_sram_1r1w.sv
../../../rtl/timer/cw_timer_base.sv
../../../rtl/timer/cw_timer.sv
cw_timer_formal.sv
