rtl/common/lbg_pkg.sv
rtl/hb/lbg_hb_coeffs_pkg.sv
rtl/hb/lbg_hb_interp.sv
dv/chk/lbg_hb_interp_chk.sv
dv/chk/lbg_binds.sv
dv/unit/hb/tb_hb.sv
