rtl/fw/cw_fw_pkg.sv
rtl/fw/cw_fw_config.sv
rtl/fw/cw_fw_submit.sv
rtl/fw/cw_fw_rxring.sv
rtl/fw/cw_fw_irq.sv
rtl/fw/cw_fw_stats.sv
rtl/fw/cw_fw_fetch.sv
rtl/fw/cw_fw.sv
