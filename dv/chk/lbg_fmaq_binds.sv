// Checker binds of the FMA and the quality monitor
bind lbg_fp32_fma lbg_fma_chk u_fma_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (req),
    .rsp  (rsp)
);

bind lbg_quality lbg_quality_chk u_quality_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .model_quality_beat  (model_quality_beat),
    .quality_adapt_done  (quality_adapt_done),
    .quality_adapt_result(quality_adapt_result)
);
