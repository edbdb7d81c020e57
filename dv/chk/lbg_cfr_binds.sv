// Checker binds of the CFR
bind lbg_cfr_stage lbg_cfr_chk u_cfr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (cfr_stage_clear),
    .in_valid      (cfr_stage_valid),
    .out_valid     (stage_cfr_valid),
    .request       (request),
    .grant         (grant),
    .cpg_free      (cpg_free),
    .cpg_busy      (cpg_busy),
    .walk_valid    (detect_valid_q29),
    .walk_enable   (detect_enable_q29),
    .drop_count    (stage_cfr_drop_count),
    .pulse_write_en(cfr_stage_pulse_write_en),
    .pulse_read_en (cfr_stage_pulse_read_en)
);

bind lbg_cfr lbg_cfr_win_chk u_cfr_win_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_valid     (chain_cfr_win_req.valid),
    .rsp_valid     (cfr_chain_win_rsp.valid),
    .enable        (regs_cfr_enable),
    .quiet         (quiet),
    .pulse_write_en(pulse_write_en_q)
);
