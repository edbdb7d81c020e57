rtl/common/lbg_pkg.sv
rtl/capture/lbg_capture_pkg.sv
rtl/adapt/lbg_adapt_pkg.sv
rtl/adapt/lbg_error_lowpass_pkg.sv
rtl/common/lbg_ram_1r1w.sv
rtl/common/lbg_fifo.sv
rtl/common/lbg_skid.sv
-f rtl/lbg_sim_models.f
rtl/adapt/lbg_adapt_reader.sv
rtl/adapt/lbg_obs_equalizer.sv
rtl/adapt/lbg_obs_error.sv
rtl/adapt/lbg_obs_lowpass.sv
rtl/adapt/lbg_obs_output.sv
rtl/adapt/lbg_obs_model.sv
dv/chk/lbg_fifo_chk.sv
dv/chk/lbg_axis_chk.sv
dv/chk/lbg_adapt_reader_chk.sv
dv/unit/adapt_reader/tb_adapt_reader.sv
