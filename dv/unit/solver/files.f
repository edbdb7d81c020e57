rtl/common/lbg_pkg.sv
rtl/capture/lbg_capture_pkg.sv
rtl/adapt/lbg_adapt_pkg.sv
rtl/adapt/lbg_solver_pkg.sv
rtl/adapt/lbg_solver_seed_pkg.sv
rtl/common/lbg_ram_1rw.sv
rtl/common/lbg_ram_1r1w.sv
rtl/common/lbg_ram_2r1w.sv
rtl/common/lbg_fifo.sv
-f rtl/lbg_sim_models.f
rtl/adapt/lbg_fp32_fma_sum.sv
rtl/adapt/lbg_fp32_fma_round.sv
rtl/adapt/lbg_fp32_fma.sv
rtl/adapt/lbg_solver_conv.sv
rtl/adapt/lbg_solver_decode.sv
rtl/adapt/lbg_solver_seq.sv
rtl/adapt/lbg_solver_issue.sv
rtl/adapt/lbg_solver.sv
dv/chk/lbg_ram_chk.sv
dv/chk/lbg_ram_2r1w_chk.sv
dv/chk/lbg_fifo_chk.sv
dv/chk/lbg_axis_chk.sv
dv/chk/lbg_binds.sv
dv/chk/lbg_fma_chk.sv
dv/chk/lbg_fmaq_binds.sv
dv/chk/lbg_solver_chk.sv
dv/chk/lbg_solver_binds.sv
dv/chk/lbg_cover_solver.sv
dv/chk/lbg_cover_binds.sv
dv/unit/solver/tb_solver_issue_bench.sv
dv/unit/solver/tb_solver.sv
