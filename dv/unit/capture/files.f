rtl/common/lbg_pkg.sv
rtl/capture/lbg_capture_pkg.sv
rtl/common/lbg_ram_1rw.sv
-f rtl/lbg_sim_models.f
rtl/capture/lbg_capture_slot.sv
rtl/capture/lbg_capture_regs.sv
rtl/capture/lbg_capture.sv
dv/chk/lbg_ram_chk.sv
dv/chk/lbg_capture_chk.sv
dv/chk/lbg_capture_slot_chk.sv
dv/chk/lbg_cover_capture.sv
dv/chk/lbg_cover_binds.sv
dv/unit/capture/tb_capture.sv
