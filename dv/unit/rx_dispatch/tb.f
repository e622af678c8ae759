rtl/wc_pkg.sv
rtl/common/wc_sync2.sv
rtl/common/wc_rst_sync.sv
rtl/common/wc_ram_sp.sv
rtl/common/wc_ram_1r1w.sv
rtl/common/wc_gray_pkg.sv
rtl/common/wc_afifo_reset.sv
rtl/common/wc_hs_reg.sv
rtl/core/wc_rx_dispatch_drain.sv
rtl/core/wc_rx_dispatch_parse.sv
rtl/core/wc_rx_dispatch.sv
dv/unit/rx_dispatch/tb_rx_dispatch.sv
