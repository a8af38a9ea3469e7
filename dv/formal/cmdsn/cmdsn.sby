[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 20
cover: vcd off

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -DCW_SIZE_REDUCED --top cw_task_window_formal cw_pkg.sv cw_task_pkg.sv cw_sram_1r1w.sv cw_sram_1p.sv cw_arbiter.sv cw_task_itt_free.sv cw_task_pick.sv cw_task_window.sv cw_task_window_formal.sv
prep -top cw_task_window_formal

[files]
../../../rtl/pkg/cw_pkg.sv
../../../rtl/task/cw_task_pkg.sv
../../../rtl/lib/cw_sram_1r1w.sv
../../../rtl/lib/cw_sram_1p.sv
../../../rtl/lib/cw_arbiter.sv
cw_task_itt_free.sv
../../../rtl/task/cw_task_pick.sv
../../../rtl/task/cw_task_window.sv
cw_task_window_formal.sv
