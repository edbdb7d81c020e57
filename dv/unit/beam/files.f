rtl/common/lbg_pkg.sv
rtl/common/lbg_ram_1rw.sv
-f rtl/lbg_sim_models.f
rtl/beam/lbg_beam_store.sv
rtl/beam/lbg_beam_switcher.sv
dv/chk/lbg_beam_formal.sv
dv/chk/lbg_beam_chk.sv
dv/chk/lbg_beam_store_chk.sv
dv/chk/lbg_beam_switch_chk.sv
dv/chk/lbg_beam_binds.sv
dv/chk/lbg_cover_store.sv
dv/chk/lbg_cover_switcher.sv
dv/chk/lbg_cover_binds.sv
dv/unit/beam/tb_beam.sv
