[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 30

[engines]
prove: abc pdr
reach: smtbmc bitwuzla

[script]
read_slang -DFORMAL -DLBG_FORMAL --top lbg_beam_store_formal lbg_pkg.sv lbg_ram_1rw.sv fakeram7_256x256.sv lbg_beam_store.sv lbg_beam_store_chk.sv lbg_beam_store_formal.sv
prep -top lbg_beam_store_formal

[files]
../../rtl/common/lbg_pkg.sv
../../rtl/common/lbg_ram_1rw.sv
../../rtl/macro_models/fakeram7_256x256.sv
../../rtl/beam/lbg_beam_store.sv
../chk/lbg_beam_store_chk.sv
lbg_beam_store_formal.sv
