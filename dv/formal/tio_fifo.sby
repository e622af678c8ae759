[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions -D FORMAL wc_pkg.sv wc_ram_1r1w.sv wc_tio_fifo.sv fv_tio_fifo_dut.sv --top fv_tio_fifo_dut
read_slang -D FORMAL wc_pkg.sv fv_tio_fifo.sv --top fv_tio_fifo
prep -top fv_tio_fifo
select -assert-min 1 t:$check r:FLAVOR=assert %i
flatten
memory_map
opt -fast
techmap
opt -fast
setundef -anyseq

[files]
rtl/wc_pkg.sv
rtl/common/wc_ram_1r1w.sv
rtl/core/wc_tio_fifo.sv
dv/formal/fv_tio_fifo_dut.sv
dv/formal/fv_tio_fifo.sv
