rtl/common/lbg_pkg.sv
rtl/capture/lbg_capture_pkg.sv
rtl/adapt/lbg_adapt_pkg.sv
rtl/adapt/lbg_error_lowpass_pkg.sv
-f rtl/lbg_sim_models.f
rtl/common/lbg_ram_1r1w.sv
rtl/common/lbg_fifo.sv
rtl/adapt/lbg_obs_equalizer.sv
rtl/adapt/lbg_obs_error.sv
rtl/adapt/lbg_obs_lowpass.sv
rtl/adapt/lbg_obs_output.sv
rtl/adapt/lbg_obs_model.sv
dv/chk/lbg_fifo_chk.sv
dv/chk/lbg_ram_chk.sv
dv/chk/lbg_binds.sv
dv/chk/lbg_obs_model_chk.sv
dv/chk/lbg_obs_model_binds.sv
dv/unit/obs_model/tb_obs_model.sv
