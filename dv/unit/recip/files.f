rtl/common/lbg_pkg.sv
rtl/common/lbg_recip_seed_pkg.sv
rtl/common/lbg_magnitude.sv
rtl/common/lbg_recip.sv
dv/unit/recip/tb_recip.sv
