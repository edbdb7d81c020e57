rtl/common/lbg_pkg.sv
rtl/capture/lbg_capture_pkg.sv
rtl/adapt/lbg_adapt_pkg.sv
rtl/adapt/lbg_fp32_fma_sum.sv
rtl/adapt/lbg_fp32_fma_round.sv
rtl/adapt/lbg_fp32_fma.sv
dv/chk/lbg_fma_chk.sv
dv/chk/lbg_fmaq_binds.sv
dv/unit/fma/tb_fma.sv
