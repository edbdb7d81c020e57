rtl/common/lbg_pkg.sv
rtl/capture/lbg_capture_pkg.sv
rtl/adapt/lbg_adapt_pkg.sv
rtl/common/lbg_recip_seed_pkg.sv
rtl/adapt/lbg_farrow_coeffs_pkg.sv
-f rtl/lbg_sim_models.f
rtl/common/lbg_ram_1r1w.sv
rtl/common/lbg_fifo.sv
rtl/common/lbg_recip.sv
rtl/adapt/lbg_farrow.sv
rtl/adapt/lbg_align_mac.sv
rtl/adapt/lbg_align_corr.sv
rtl/adapt/lbg_align_select.sv
rtl/adapt/lbg_align_gain.sv
rtl/adapt/lbg_align.sv
dv/chk/lbg_fifo_chk.sv
dv/chk/lbg_align_chk.sv
dv/chk/lbg_align_binds.sv
dv/unit/align/tb_align.sv
