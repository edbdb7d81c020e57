rtl/common/lbg_pkg.sv
rtl/capture/lbg_capture_pkg.sv
rtl/adapt/lbg_adapt_pkg.sv
rtl/adapt/lbg_quality.sv
dv/chk/lbg_quality_chk.sv
dv/chk/lbg_fma_chk.sv
dv/chk/lbg_fmaq_binds.sv
dv/unit/quality/tb_quality.sv
