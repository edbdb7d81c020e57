// Checker binds of the observation model
bind lbg_obs_model lbg_obs_model_chk #(
    .XeDepth(XeDepth)
) u_obs_model_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .err_take              (u_error.err_take),
    .err_output_beat       (u_error.err_output_beat),
    .xe_push               (u_output.xe_push),
    .xe_count_q            (u_output.xe_count_q),
    .xe_level              (u_output.xe_level),
    .model_align_beat_ready(model_align_beat_ready),
    .model_quality_beat    (model_quality_beat)
);
