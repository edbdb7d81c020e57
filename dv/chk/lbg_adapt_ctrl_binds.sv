// Checker binds of the adaptation control and of its writes into the beam stores
bind lbg_adapt lbg_adapt_ctrl_chk u_adapt_ctrl_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_regs_view      (ctrl_regs_view),
    .ctrl_regs_trial     (ctrl_regs_trial),
    .loop_enable         (cfg_ctrl_loop.enable),
    .loop_abort          (cfg_ctrl_abort),
    .take                (take),
    .ctrl_regs_status    (ctrl_regs_status),
    .ctrl_capture_busy   (ctrl_capture_busy),
    .ctrl_capture_release(ctrl_capture_release),
    .ctrl_capture_decline(ctrl_capture_decline),
    .adapt_store_req     (adapt_store_req),
    .store_adapt_rsp     (store_adapt_rsp),
    .solver_fma_req      (solver_fma_req),
    .compiler_fma_req    (compiler_fma_req),
    .solver_busy         (solver_adapt_busy),
    .compiler_busy       (compiler_adapt_busy),
    .solver_start        (ctrl_solver_start),
    .compiler_start      (ctrl_compiler_start),
    .chain_enable        (regs_adapt_chain_enable),
    .job_active          (u_ctrl.job_active_q && u_ctrl.job_loop_q),
    .job_chain           (u_ctrl.job_chain),
    .job_beam            (u_ctrl.job_beam),
    .iter_counting       (u_ctrl.iter_counting),
    .iter_count          (u_ctrl.iter_count_q),
    .iteration_timeout   (cfg_ctrl_loop.iteration_timeout),
    .trial_timeout       (cfg_ctrl_loop.trial_timeout)
);

bind lbg_beam_store lbg_adapt_write_chk #(
    .slot_state_t(slot_state_e)
) u_adapt_write_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .adapt_write (adapt_ram_grant && (adapt_state_q == AdaptWrite)),
    .adapt_req   (adapt_req_q),
    .slot_state_q(slot_state_q),
    .slot_locked (slot_locked)
);
