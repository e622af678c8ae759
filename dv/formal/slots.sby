[tasks]
one_in_flight
load_free
load_held
clear_in_flight
drop_cleared
loads_together
withdrawn_stable
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 40

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
read_slang --ignore-assertions -D FORMAL wc_pkg.sv wc_msg_pkg.sv wc_msg_slots.sv fv_slots_dut.sv --top fv_slots_dut
read_slang -D FORMAL wc_pkg.sv wc_msg_pkg.sv fv_slots.sv --top fv_slots
prep -top fv_slots
one_in_flight: chformal -assert -remove */p_* */*.p_* %u */*p_one_in_flight %d
load_free: chformal -assert -remove */p_* */*.p_* %u */*p_load_free %d
load_held: chformal -assert -remove */p_* */*.p_* %u */*p_load_held %d
clear_in_flight: chformal -assert -remove */p_* */*.p_* %u */*p_clear_in_flight %d
drop_cleared: chformal -assert -remove */p_* */*.p_* %u */*p_drop_cleared %d
loads_together: chformal -assert -remove */p_* */*.p_* %u */*p_loads_together %d
withdrawn_stable: chformal -assert -remove */p_* */*.p_* %u */*p_withdrawn_stable %d
select -assert-min 1 t:$check r:FLAVOR=assert %i
flatten
memory_map
opt -fast
techmap
opt -fast
setundef -anyseq

[files]
rtl/wc_pkg.sv
rtl/core/wc_msg_pkg.sv
rtl/core/wc_msg_slots.sv
dv/formal/fv_slots_dut.sv
dv/formal/fv_slots.sv
