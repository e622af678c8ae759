rtl/wc_pkg.sv
rtl/common/wc_sync2.sv
rtl/common/wc_rst_sync.sv
rtl/common/wc_ram_sp.sv
rtl/common/wc_ram_1r1w.sv
rtl/common/wc_gray_pkg.sv
rtl/common/wc_afifo_reset.sv
rtl/common/wc_afifo_fill.sv
rtl/common/wc_hs_reg.sv
