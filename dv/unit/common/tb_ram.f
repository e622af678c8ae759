-f rtl/macro_models.f
rtl/common/wc_ram_sp.sv
rtl/common/wc_ram_1r1w.sv
dv/unit/common/tb_ram.sv
