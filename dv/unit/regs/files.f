rtl/common/lbg_pkg.sv
rtl/regs/lbg_reg_pkg.sv
rtl/regs/lbg_regs_chain.sv
rtl/regs/lbg_regs.sv
dv/chk/lbg_apb_chk.sv
dv/chk/lbg_cover_regs.sv
dv/chk/lbg_cover_binds.sv
dv/unit/regs/tb_regs.sv
