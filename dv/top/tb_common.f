+incdir+dv/tb
dv/model/wc_tb_pkg.sv
dv/model/wc_model_pkg.sv
dv/tb/wc_clock_gen.sv
dv/tb/wc_osc.sv
dv/tb/wc_link.sv
dv/tb/wc_phy_tx.sv
dv/tb/wc_phy_mon.sv
dv/tb/wc_mac_bfm.sv
dv/tb/wc_node.sv
dv/tb/wc_axil_master.sv
dv/tb/wc_dut_harness.sv
