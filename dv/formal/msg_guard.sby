[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL wc_pkg.sv wc_msg_pkg.sv wc_msg_builder.sv fv_guard.sv --top fv_guard
prep -top fv_guard
select -assert-min 1 t:$check r:FLAVOR=assert %i
flatten
techmap
opt -fast
setundef -anyseq

[files]
rtl/wc_pkg.sv
rtl/core/wc_msg_pkg.sv
rtl/core/wc_msg_builder.sv
dv/formal/fv_guard.sv
