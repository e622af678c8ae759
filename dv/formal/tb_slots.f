rtl/wc_pkg.sv
rtl/common/wc_sync2.sv
rtl/common/wc_rst_sync.sv
rtl/common/wc_ram_sp.sv
rtl/common/wc_ram_1r1w.sv
rtl/common/wc_gray_pkg.sv
rtl/common/wc_afifo_reset.sv
rtl/common/wc_afifo_fill.sv
rtl/common/wc_hs_reg.sv
rtl/port/wc_eth_pkg.sv
rtl/port/wc_port_tx_pkg.sv
rtl/port/wc_port_tx_gmii.sv
rtl/port/wc_port_tx_xgmii.sv
rtl/port/wc_port_tx_slot.sv
rtl/port/wc_port_tx.sv
rtl/core/wc_msg_pkg.sv
rtl/core/wc_msg_slots.sv
dv/formal/fv_slot_dut.sv
dv/formal/fv_slots_dut.sv
dv/formal/fv_slot_line.sv
dv/formal/fv_slot_frame.sv
dv/formal/fv_slots.sv
dv/formal/fv_slot_sva.sv
dv/formal/fv_slots_sva.sv
dv/formal/tb_fv_slots.sv
