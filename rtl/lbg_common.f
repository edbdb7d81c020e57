// Synthesizable sources shared by both builds, in compile order
rtl/common/lbg_pkg.sv
rtl/regs/lbg_reg_pkg.sv
rtl/common/lbg_recip_seed_pkg.sv
rtl/hb/lbg_hb_coeffs_pkg.sv
rtl/capture/lbg_capture_pkg.sv
rtl/adapt/lbg_adapt_pkg.sv
rtl/adapt/lbg_adapt_ctrl_pkg.sv
rtl/adapt/lbg_farrow_coeffs_pkg.sv
rtl/adapt/lbg_error_lowpass_pkg.sv
rtl/adapt/lbg_neq_pkg.sv
rtl/adapt/lbg_solver_pkg.sv
rtl/adapt/lbg_solver_seed_pkg.sv
rtl/common/lbg_reset_sync.sv
rtl/common/lbg_ram_1rw.sv
rtl/common/lbg_ram_1r1w.sv
rtl/common/lbg_ram_2r1w.sv
rtl/common/lbg_fifo.sv
rtl/common/lbg_skid.sv
rtl/common/lbg_magnitude.sv
rtl/common/lbg_recip.sv
rtl/hb/lbg_hb_interp.sv
rtl/cfr/lbg_cfr_detect.sv
rtl/cfr/lbg_cfr_cpg.sv
rtl/cfr/lbg_cfr_stage.sv
rtl/cfr/lbg_cfr.sv
rtl/gmp/lbg_gmp_branch.sv
rtl/gmp/lbg_gmp_actuator.sv
rtl/beam/lbg_beam_store.sv
rtl/beam/lbg_beam_switcher.sv
rtl/capture/lbg_capture_slot.sv
rtl/capture/lbg_capture_regs.sv
rtl/capture/lbg_capture.sv
rtl/adapt/lbg_fp32_fma_sum.sv
rtl/adapt/lbg_fp32_fma_round.sv
rtl/adapt/lbg_fp32_fma.sv
rtl/adapt/lbg_farrow.sv
rtl/adapt/lbg_align_mac.sv
rtl/adapt/lbg_align_corr.sv
rtl/adapt/lbg_align_select.sv
rtl/adapt/lbg_align_gain.sv
rtl/adapt/lbg_align.sv
rtl/adapt/lbg_adapt_reader.sv
rtl/adapt/lbg_obs_equalizer.sv
rtl/adapt/lbg_obs_error.sv
rtl/adapt/lbg_obs_lowpass.sv
rtl/adapt/lbg_obs_output.sv
rtl/adapt/lbg_obs_model.sv
rtl/adapt/lbg_quality.sv
rtl/adapt/lbg_neq_basis.sv
rtl/adapt/lbg_neq_mac.sv
rtl/adapt/lbg_neq_accum.sv
rtl/adapt/lbg_lut_compiler.sv
rtl/adapt/lbg_solver_conv.sv
rtl/adapt/lbg_solver_decode.sv
rtl/adapt/lbg_solver_issue.sv
rtl/adapt/lbg_solver_seq.sv
rtl/adapt/lbg_solver.sv
rtl/adapt/lbg_adapt_regs.sv
rtl/adapt/lbg_adapt_ctrl_regs.sv
rtl/adapt/lbg_adapt_store_arb.sv
rtl/adapt/lbg_adapt_ctrl_bg.sv
rtl/adapt/lbg_adapt_ctrl_table.sv
rtl/adapt/lbg_adapt_ctrl.sv
rtl/adapt/lbg_adapt.sv
rtl/regs/lbg_regs_chain.sv
rtl/regs/lbg_regs.sv
rtl/chain/lbg_chain_credit.sv
rtl/chain/lbg_chain.sv
