rtl/common/lbg_pkg.sv
rtl/common/lbg_reset_sync.sv
rtl/common/lbg_ram_1rw.sv
rtl/common/lbg_ram_1r1w.sv
rtl/common/lbg_fifo.sv
rtl/common/lbg_skid.sv
-f rtl/lbg_sim_models.f
dv/chk/lbg_fifo_chk.sv
dv/chk/lbg_axis_chk.sv
dv/chk/lbg_ram_chk.sv
dv/chk/lbg_binds.sv
dv/unit/primitives/tb_fifo_agent.sv
dv/unit/primitives/tb_ram_1rw_agent.sv
dv/unit/primitives/tb_ram_1r1w_agent.sv
dv/unit/primitives/tb_skid_agent.sv
dv/unit/primitives/tb_primitives.sv
