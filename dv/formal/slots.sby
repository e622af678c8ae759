[tasks]
protocol
cover

[options]
protocol: mode bmc
protocol: depth 40
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions -D FORMAL wc_pkg.sv wc_sync2.sv wc_rst_sync.sv wc_ram_sp.sv wc_ram_1r1w.sv wc_gray_pkg.sv wc_afifo_reset.sv wc_afifo.sv wc_afifo_fill.sv wc_hs_reg.sv wc_eth_pkg.sv wc_port_tx_pkg.sv wc_port_tx_gmii.sv wc_port_tx_xgmii.sv wc_port_tx_slot.sv wc_port_tx.sv wc_msg_pkg.sv wc_msg_slots.sv fv_slot_dut.sv fv_slots_dut.sv --top fv_slots_dut
read_slang -D FORMAL wc_pkg.sv wc_msg_pkg.sv fv_slot_line.sv fv_slot_frame.sv fv_slots.sv --top fv_slots
prep -top fv_slots
select -assert-min 1 t:$check r:FLAVOR=assert %i
flatten
memory_map
opt -fast
techmap
opt -fast
setundef -anyseq

[files]
rtl/wc_pkg.sv
rtl/common/wc_sync2.sv
rtl/common/wc_rst_sync.sv
rtl/common/wc_ram_sp.sv
rtl/common/wc_ram_1r1w.sv
rtl/common/wc_gray_pkg.sv
rtl/common/wc_afifo_reset.sv
rtl/common/wc_afifo.sv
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
