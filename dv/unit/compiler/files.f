rtl/common/lbg_pkg.sv
rtl/capture/lbg_capture_pkg.sv
rtl/adapt/lbg_adapt_pkg.sv
rtl/adapt/lbg_fp32_fma_sum.sv
rtl/adapt/lbg_fp32_fma_round.sv
rtl/adapt/lbg_fp32_fma.sv
rtl/adapt/lbg_lut_compiler.sv
dv/chk/lbg_fma_chk.sv
dv/chk/lbg_fmaq_binds.sv
dv/chk/lbg_compiler_chk.sv
dv/chk/lbg_acc_binds.sv
dv/chk/lbg_cover_compiler.sv
dv/chk/lbg_cover_binds.sv
dv/unit/compiler/tb_compiler.sv
