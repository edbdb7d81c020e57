// Checker binds of the normal-equation accumulator and the LUT compiler
bind lbg_neq_accum lbg_accum_chk u_accum_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .adapt_accum_clear   (adapt_accum_clear),
    .adapt_accum_xe      (adapt_accum_xe),
    .accum_adapt_xe_ready(accum_adapt_xe_ready),
    .solver_accum_rd     (solver_accum_rd),
    .accum_solver_rd     (accum_solver_rd),
    .accum_adapt_idle    (accum_adapt_idle),
    .accum_compiler_k_max(accum_compiler_k_max),
    .sweep_valid         (sweep_valid_q),
    .lead_valid          (lead_valid_q),
    .lead_slot           (lead_slot_q),
    .frame_valid         (frame_valid_q),
    .basis_load          (basis_load),
    .basis_operand       (basis_operand),
    .ring                (ring_q),
    .read_valid          (read_valid_q),
    .read_hit            (read_hit_q),
    .read_mac            (read_mac_q),
    .read_slot           (read_slot_q)
);

bind lbg_lut_compiler lbg_compiler_chk u_compiler_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .adapt_compiler_start(adapt_compiler_start),
    .solver_compiler_coef(solver_compiler_coef),
    .accum_compiler_k_max(accum_compiler_k_max),
    .compiler_fma_req    (compiler_fma_req),
    .fma_compiler_rsp    (fma_compiler_rsp),
    .compiler_store_req  (compiler_store_req),
    .store_compiler_rsp  (store_compiler_rsp),
    .compiler_adapt_busy (compiler_adapt_busy),
    .compiler_adapt_done (compiler_adapt_done),
    .compiler_adapt_error(compiler_adapt_error)
);
