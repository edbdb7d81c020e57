rtl/common/lbg_pkg.sv
rtl/capture/lbg_capture_pkg.sv
rtl/adapt/lbg_adapt_pkg.sv
rtl/adapt/lbg_neq_pkg.sv
rtl/common/lbg_ram_1r1w.sv
-f rtl/lbg_sim_models.f
rtl/common/lbg_magnitude.sv
rtl/adapt/lbg_neq_basis.sv
rtl/adapt/lbg_neq_mac.sv
rtl/adapt/lbg_neq_accum.sv
dv/chk/lbg_ram_chk.sv
dv/chk/lbg_binds.sv
dv/chk/lbg_accum_chk.sv
dv/chk/lbg_acc_binds.sv
dv/chk/lbg_cover_accum.sv
dv/chk/lbg_cover_binds.sv
dv/unit/accum/tb_accum.sv
