rtl/common/lbg_pkg.sv
rtl/common/lbg_recip_seed_pkg.sv
rtl/common/lbg_ram_1r1w.sv
rtl/common/lbg_recip.sv
rtl/cfr/lbg_cfr_detect.sv
rtl/cfr/lbg_cfr_cpg.sv
rtl/cfr/lbg_cfr_stage.sv
rtl/cfr/lbg_cfr.sv
rtl/macro_models/fakeregfile_64x64.sv
dv/chk/lbg_cfr_chk.sv
dv/chk/lbg_cfr_win_chk.sv
dv/chk/lbg_cfr_binds.sv
dv/unit/cfr/tb_cfr.sv
