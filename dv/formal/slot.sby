[options]
mode bmc
depth 37

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions -D FORMAL wc_pkg.sv wc_sync2.sv wc_rst_sync.sv wc_ram_sp.sv wc_ram_1r1w.sv wc_gray_pkg.sv wc_afifo_reset.sv wc_afifo_fill.sv wc_hs_reg.sv wc_eth_pkg.sv wc_port_tx_pkg.sv wc_port_tx_gmii.sv wc_port_tx_xgmii.sv wc_port_tx_slot.sv wc_port_tx.sv fv_slot_dut.sv --top fv_slot_dut
read_slang -D FORMAL wc_pkg.sv fv_slot_line.sv fv_slot_frame.sv fv_slot.sv --top fv_slot
prep -top fv_slot
chformal -assert -remove */*p_sequence_*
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
rtl/common/wc_afifo_fill.sv
rtl/common/wc_hs_reg.sv
rtl/port/wc_eth_pkg.sv
rtl/port/wc_port_tx_pkg.sv
rtl/port/wc_port_tx_gmii.sv
rtl/port/wc_port_tx_xgmii.sv
rtl/port/wc_port_tx_slot.sv
rtl/port/wc_port_tx.sv
dv/formal/fv_slot_dut.sv
dv/formal/fv_slot_line.sv
dv/formal/fv_slot_frame.sv
dv/formal/fv_slot.sv
