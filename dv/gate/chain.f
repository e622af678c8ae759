rtl/wc_pkg.sv
-f dv/top/tb_common.f
dv/top/tb_wc_chain.sv
