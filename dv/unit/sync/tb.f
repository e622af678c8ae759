rtl/wc_pkg.sv
rtl/common/wc_sync2.sv
rtl/common/wc_rst_sync.sv
rtl/common/wc_ram_sp.sv
rtl/common/wc_ram_1r1w.sv
rtl/common/wc_gray_pkg.sv
rtl/common/wc_afifo_reset.sv
rtl/common/wc_hs_reg.sv
rtl/core/wc_sync_pkg.sv
rtl/core/wc_sync_fifo.sv
rtl/core/wc_sync_job.sv
rtl/core/wc_sync_context.sv
rtl/core/wc_sync_jobs.sv
rtl/core/wc_sync_arbiter.sv
rtl/core/wc_sync_sequencer.sv
rtl/core/wc_sync_domains.sv
rtl/core/wc_sync_control.sv
rtl/core/wc_sync.sv
dv/unit/sync/tb_sync_pkg.sv
dv/unit/sync/tb_sync_alu.sv
dv/unit/sync/tb_sync_pdelay.sv
dv/unit/sync/tb_sync_msg.sv
dv/unit/sync/tb_sync_gm.sv
dv/unit/sync/tb_sync.sv
