-f rtl/wc_gptp.f
+incdir+dv/system
+incdir+dv/tb
dv/system/sys_clocks.sv
dv/tb/wc_axil_master.sv
dv/system/sys_gmii_src.sv
dv/system/sys_xgmii_src.sv
dv/system/sys_gmii_mon.sv
dv/system/sys_xgmii_mon.sv
dv/system/sys_axis_sink.sv
dv/system/tb_system.sv
