-f dv/unit/pdelay/rtl.f
rtl/core/wc_rx_dispatch_drain.sv
rtl/core/wc_rx_dispatch_parse.sv
rtl/core/wc_rx_dispatch.sv
dv/unit/pdelay/tb_pdelay_dispatch.sv
