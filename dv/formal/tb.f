rtl/wc_pkg.sv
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
dv/formal/fv_sync_dut.sv
dv/formal/fv_sync.sv
dv/formal/fv_sync_sva.sv
dv/formal/tb_fv_sync.sv
