rtl/wc_pkg.sv
rtl/common/wc_sync2.sv
rtl/common/wc_rst_sync.sv
rtl/common/wc_ram_sp.sv
rtl/common/wc_ram_1r1w.sv
rtl/common/wc_gray_pkg.sv
rtl/common/wc_afifo_reset.sv
rtl/common/wc_hs_reg.sv
rtl/core/wc_msg_pkg.sv
rtl/core/wc_msg_ctx.sv
rtl/core/wc_msg_pending.sv
rtl/core/wc_msg_builder.sv
rtl/core/wc_msg_stream.sv
rtl/core/wc_msg_records.sv
rtl/core/wc_msg_slots.sv
rtl/core/wc_msg_timers.sv
rtl/core/wc_msg_events.sv
rtl/core/wc_msg.sv
dv/unit/msg/tb_msg.sv
