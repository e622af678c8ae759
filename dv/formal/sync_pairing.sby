[tasks]
taken_offered
one_port
after_report
ref
once
abandoned
all

[options]
~taken_offered: mode prove
~taken_offered: depth 4
taken_offered: mode bmc
taken_offered: depth 24

[engines]
~taken_offered: smtbmc bitwuzla
taken_offered: smtbmc yices

[script]
read_slang --ignore-assertions -D FORMAL wc_pkg.sv wc_sync_pkg.sv wc_sync_fifo.sv wc_sync_job.sv wc_sync_context.sv wc_sync_jobs.sv wc_sync_arbiter.sv wc_sync_sequencer.sv wc_sync_domains.sv wc_sync_control.sv wc_sync.sv fv_sync_dut.sv --top fv_sync_dut
read_slang -D FORMAL wc_pkg.sv wc_sync_pkg.sv fv_sync.sv --top fv_sync
prep -top fv_sync
taken_offered: chformal -assert -remove fv_sync/c:p_* fv_sync/c:l_* %u fv_sync/c:p_rx_taken_offered %d
one_port: chformal -assert -remove fv_sync/c:p_* fv_sync/c:l_* %u fv_sync/c:p_fup_one_port fv_sync/c:l_job_state fv_sync/c:l_records fv_sync/c:l_reported fv_sync/c:l_owner fv_sync/c:l_pair fv_sync/c:l_single fv_sync/c:l_context %u %u %u %u %u %u %u %d
after_report: chformal -assert -remove fv_sync/c:p_* fv_sync/c:l_* %u fv_sync/c:p_fup_after_report fv_sync/c:l_job_state fv_sync/c:l_records fv_sync/c:l_reported fv_sync/c:l_owner fv_sync/c:l_pair fv_sync/c:l_single fv_sync/c:l_context %u %u %u %u %u %u %u %d
ref: chformal -assert -remove fv_sync/c:p_* fv_sync/c:l_* %u fv_sync/c:p_fup_ref fv_sync/c:l_job_state fv_sync/c:l_records fv_sync/c:l_reported fv_sync/c:l_owner fv_sync/c:l_pair fv_sync/c:l_single fv_sync/c:l_context %u %u %u %u %u %u %u %d
once: chformal -assert -remove fv_sync/c:p_* fv_sync/c:l_* %u fv_sync/c:p_fup_once fv_sync/c:l_job_state fv_sync/c:l_records fv_sync/c:l_reported fv_sync/c:l_owner fv_sync/c:l_pair fv_sync/c:l_single fv_sync/c:l_context %u %u %u %u %u %u %u %d
abandoned: chformal -assert -remove fv_sync/c:p_* fv_sync/c:l_* %u fv_sync/c:p_fup_not_abandoned fv_sync/c:l_job_state fv_sync/c:l_records fv_sync/c:l_reported fv_sync/c:l_owner fv_sync/c:l_pair fv_sync/c:l_single fv_sync/c:l_context fv_sync/c:l_abandoned %u %u %u %u %u %u %u %u %d
all: chformal -assert -remove fv_sync/c:p_rx_taken_offered
select -assert-min 1 t:$check r:FLAVOR=assert %i

[files]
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
