--timescale 1ns/1fs
+define+WC_GATE_CHAIN
+define+WC_GATE_INST=1
+incdir+dv/gate
-f rtl/wc_gptp.f
-f dv/top/tb_common.f
dv/gate/wc_gate_xcheck.sv
dv/top/tb_wc_chain.sv
