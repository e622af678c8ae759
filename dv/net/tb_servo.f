-f dv/net/tb.f
dv/net/wc_net_servo_probe.sv
dv/net/wc_net_vclk_probe.sv
