rtl/wc_pkg.sv
rtl/common/wc_sync2.sv
rtl/common/wc_rst_sync.sv
rtl/common/wc_afifo_reset.sv
rtl/common/wc_hs_reg.sv
dv/unit/common/tb_hs_reg.sv
