rtl/wc_pkg.sv
rtl/common/wc_sync2.sv
rtl/common/wc_rst_sync.sv
rtl/common/wc_ram_sp.sv
rtl/common/wc_ram_1r1w.sv
rtl/common/wc_gray_pkg.sv
rtl/common/wc_afifo_reset.sv
rtl/common/wc_hs_reg.sv
rtl/core/wc_bmca_pkg.sv
rtl/core/wc_bmca_request.sv
rtl/core/wc_bmca_work.sv
rtl/core/wc_bmca_announce.sv
rtl/core/wc_bmca_update.sv
rtl/core/wc_bmca_seq.sv
rtl/core/wc_bmca_path.sv
rtl/core/wc_bmca.sv
+incdir+dv/unit/bmca
dv/unit/bmca/tb_bmca.sv
