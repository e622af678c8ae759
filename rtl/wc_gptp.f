rtl/wc_pkg.sv
rtl/common/wc_sync2.sv
rtl/common/wc_rst_sync.sv
rtl/common/wc_ram_sp.sv
rtl/common/wc_ram_1r1w.sv
rtl/common/wc_gray_pkg.sv
rtl/common/wc_afifo_reset.sv
rtl/common/wc_afifo_fill.sv
rtl/common/wc_hs_reg.sv
rtl/core/wc_msg_pkg.sv
rtl/core/wc_pdelay_pkg.sv
rtl/core/wc_csr_pkg.sv
rtl/core/wc_sync_pkg.sv
rtl/core/wc_bmca_pkg.sv
rtl/port/wc_eth_pkg.sv
rtl/port/wc_port_tx_pkg.sv
rtl/core/wc_alu.sv
rtl/core/wc_alu_add.sv
rtl/core/wc_alu_div.sv
rtl/core/wc_alu_mul.sv
rtl/core/wc_bmca.sv
rtl/core/wc_csr_chan.sv
rtl/core/wc_csr_regs.sv
rtl/core/wc_bmca_path.sv
rtl/core/wc_bmca_request.sv
rtl/core/wc_bmca_work.sv
rtl/core/wc_bmca_announce.sv
rtl/core/wc_bmca_update.sv
rtl/core/wc_bmca_seq.sv
rtl/core/wc_csr.sv
rtl/core/wc_csr_cnt.sv
rtl/core/wc_lclk.sv
rtl/core/wc_msg.sv
rtl/core/wc_msg_builder.sv
rtl/core/wc_msg_ctx.sv
rtl/core/wc_msg_events.sv
rtl/core/wc_msg_pending.sv
rtl/core/wc_msg_records.sv
rtl/core/wc_msg_slots.sv
rtl/core/wc_msg_stream.sv
rtl/core/wc_msg_timers.sv
rtl/core/wc_pdelay_ports.sv
rtl/core/wc_pdelay.sv
rtl/core/wc_pdelay_alu_port.sv
rtl/core/wc_pdelay_calc_step.sv
rtl/core/wc_pdelay_lookup.sv
rtl/core/wc_pdelay_msg_step.sv
rtl/core/wc_rx_dispatch.sv
rtl/core/wc_rx_dispatch_drain.sv
rtl/core/wc_rx_dispatch_parse.sv
rtl/core/wc_sync.sv
rtl/core/wc_sync_fifo.sv
rtl/core/wc_sync_job.sv
rtl/core/wc_sync_context.sv
rtl/core/wc_sync_jobs.sv
rtl/core/wc_sync_arbiter.sv
rtl/core/wc_sync_sequencer.sv
rtl/core/wc_sync_domains.sv
rtl/core/wc_sync_control.sv
rtl/core/wc_vclk.sv
rtl/core/wc_servo_pkg.sv
rtl/core/wc_servo_ops.sv
rtl/core/wc_servo_seq.sv
rtl/core/wc_servo_regs.sv
rtl/core/wc_servo_status.sv
rtl/core/wc_servo_intake.sv
rtl/core/wc_servo.sv
rtl/core/wc_tio_pkg.sv
rtl/core/wc_tio_pulse.sv
rtl/core/wc_tio_fifo.sv
rtl/core/wc_tio_ops.sv
rtl/core/wc_tio_seq.sv
rtl/core/wc_tio.sv
rtl/port/wc_port_rx.sv
rtl/port/wc_port_rx_gmii.sv
rtl/port/wc_port_rx_xgmii.sv
rtl/port/wc_port_tx_slot.sv
rtl/port/wc_port_tx.sv
rtl/port/wc_port_tx_gmii.sv
rtl/port/wc_port_tx_xgmii.sv
rtl/wc_gptp.sv
