-f dv/unit/pdelay/rtl.f
dv/unit/pdelay/tb_pdelay.sv
