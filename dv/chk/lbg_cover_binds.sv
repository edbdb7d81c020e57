// Binds of the test plan's cover points. A unit testbench compiles this file with the cover
// modules of its own units, and the binds of units it lacks are ignored.

bind lbg_beam_store lbg_cover_store u_cover_store (
    .clk            (clk),
    .rst_n          (rst_n),
    .slot_state_q   (slot_state_q),
    .slot_state_d   (slot_state_d),
    .answered_op    (adapt_req_q.op),
    .store_adapt_rsp(store_adapt_rsp),
    .window_op      (win_state_op_now() && win_reg_ok),
    .window_force   (win_offset == ForceOffset),
    .force_accept   (win_force_accept)
);

bind lbg_beam_switcher lbg_cover_switcher u_cover_switcher (
    .clk          (clk),
    .rst_n        (rst_n),
    .switch_beat  (switch_beat),
    .switch_tx_off(pending_tx_off_q),
    .switch_half  (pending_half_q),
    .late         (late_q),
    .invalid_beam (invalid_q),
    .queue_full   (queue_level_q == QueueFull)
);

bind lbg_chain lbg_cover_chain u_cover_chain (
    .clk          (clk),
    .rst_n        (rst_n),
    .switch_beat  (u_switcher.switch_beat),
    .switch_tx_off(u_switcher.pending_tx_off_q),
    .switch_beam  (u_switcher.pending_beam_q),
    .table_op     (u_store.adapt_state_op && u_store.adapt_op_ok),
    .table_op_code(u_store.adapt_req_q.op),
    .table_beam   (u_store.adapt_req_q.beam)
);

bind lbg_capture lbg_cover_capture u_cover_capture (
    .clk               (clk),
    .rst_n             (rst_n),
    .request           (request),
    .decline           (decline),
    .queued            (queued_q),
    .slot_reject       (slot_reject),
    .slot_reject_reason(slot_reject_reason),
    .slot_obs_take     ({g_slot[1].u_slot.obs_take, g_slot[0].u_slot.obs_take}),
    .obs_valid         (g_slot[0].u_slot.capture_slot_obs.valid)
);

bind lbg_top lbg_cover_top u_cover_top (
    .clk              (clk),
    .rst_n            (rst_n),
    .m_axis_dac_tvalid(m_axis_dac_tvalid),
    .m_axis_dac_tready(m_axis_dac_tready),
    .slot_state       (u_capture.slot_state),
    .slot_rec         (u_capture.slot_rec)
);

bind lbg_adapt_ctrl lbg_cover_ctrl u_cover_ctrl (
    .clk            (clk),
    .rst_n          (rst_n),
    .classify       (job_state_q == JobClassify),
    .loop_enable    (regs_ctrl_cfg.enable),
    .beam_enable    (regs_ctrl_cfg.beam_enable[jc][jb]),
    .beam_collecting(job_beam_state == lbg_adapt_ctrl_pkg::BeamCollecting),
    .opened         (job_table_open && (job_purpose_q == PurposeOpen)),
    .measuring      (job_state_q == JobMeasure),
    .measure_done   (job_quality_done_q && (job_accum_done_q || !accumulate_q)),
    .killed         (job_kill_q),
    .event_next     (event_next),
    .event_q        (event_q),
    .solver_abort   (ctrl_solver_abort),
    .compiler_abort (ctrl_compiler_abort),
    .judge          (job_table_judge),
    .judge_last     (judge_last_q),
    .trial_captures (table_job_trial.captures),
    .op_drop        (job_state_q == JobWait && job_killed && job_op_q.valid),
    .op_purpose     (3'(job_purpose_q)),
    .decide_killed  (job_state_q == JobDecide && job_killed && !job_rejected),
    .decide_trial   (job_trial_q && job_ref_valid && judge_last_q),
    .trial_accept   (job_accept)
);

bind lbg_regs lbg_cover_regs u_cover_regs (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pready (pready),
    .pslverr(pslverr)
);

bind lbg_neq_accum lbg_cover_accum u_cover_accum (
    .clk      (clk),
    .rst_n    (rst_n),
    .saturated(accum_solver_saturated)
);

bind lbg_solver lbg_cover_solver u_cover_solver (
    .clk       (clk),
    .rst_n     (rst_n),
    .pivot_fail(solver_adapt_done && solver_adapt_pivot_fail),
    .nonfinite (solver_adapt_nonfinite)
);

bind lbg_lut_compiler lbg_cover_compiler u_cover_compiler (
    .clk      (clk),
    .rst_n    (rst_n),
    .saturated(compiler_adapt_done && (compiler_adapt_sat_count != '0)),
    .held     (compiler_adapt_done && !compiler_adapt_error && (hold_q != '1))
);

bind lbg_gmp_actuator lbg_cover_gmp u_cover_gmp (
    .clk      (clk),
    .rst_n    (rst_n),
    .saturated(act_chain_sat_count != '0)
);
