rtl/common/lbg_pkg.sv
rtl/common/lbg_ram_1r1w.sv
-f rtl/lbg_sim_models.f
rtl/common/lbg_magnitude.sv
rtl/gmp/lbg_gmp_branch.sv
rtl/gmp/lbg_gmp_actuator.sv
dv/chk/lbg_fifo_chk.sv
dv/chk/lbg_axis_chk.sv
dv/chk/lbg_ram_chk.sv
dv/chk/lbg_gmp_chk.sv
dv/chk/lbg_binds.sv
dv/chk/lbg_cover_gmp.sv
dv/chk/lbg_cover_binds.sv
dv/unit/gmp/tb_gmp.sv
