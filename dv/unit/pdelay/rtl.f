rtl/wc_pkg.sv
rtl/common/wc_sync2.sv
rtl/common/wc_rst_sync.sv
rtl/common/wc_ram_sp.sv
rtl/common/wc_ram_1r1w.sv
rtl/common/wc_gray_pkg.sv
rtl/common/wc_afifo_reset.sv
rtl/common/wc_hs_reg.sv
rtl/core/wc_pdelay_pkg.sv
rtl/core/wc_pdelay_alu_port.sv
rtl/core/wc_pdelay_lookup.sv
rtl/core/wc_pdelay_msg_step.sv
rtl/core/wc_pdelay_calc_step.sv
rtl/core/wc_pdelay_ports.sv
rtl/core/wc_pdelay.sv
