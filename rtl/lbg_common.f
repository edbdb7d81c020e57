// Synthesizable sources shared by both builds, in compile order
rtl/common/lbg_pkg.sv
rtl/regs/lbg_reg_pkg.sv
rtl/common/lbg_recip_seed_pkg.sv
rtl/hb/lbg_hb_coeffs_pkg.sv
rtl/capture/lbg_capture_pkg.sv
rtl/common/lbg_reset_sync.sv
rtl/common/lbg_ram_1rw.sv
rtl/common/lbg_ram_1r1w.sv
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
rtl/capture/lbg_capture.sv
rtl/regs/lbg_regs_chain.sv
rtl/regs/lbg_regs.sv
rtl/chain/lbg_chain.sv
