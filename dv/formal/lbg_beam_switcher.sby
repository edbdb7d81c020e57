[tasks]
queue
lut
reach

[options]
queue: mode prove
lut: mode bmc
lut: depth 80
reach: mode cover
reach: depth 60

[engines]
queue: abc pdr
lut: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
read_slang -DFORMAL -DLBG_SMALL --top lbg_beam_switcher_formal lbg_pkg.sv lbg_beam_switcher.sv lbg_beam_formal.sv lbg_beam_switcher_formal.sv
queue: chformal -remove */*f_armed_in_time */*f_written_in_time */*f_read_filled_half */*f_write_never_hits_read
lut: chformal -remove */*f_queue_bound */*f_ready_low_when_full */*f_ready_low_when_disabled */*f_push_only_ready */*f_no_pop_when_empty
prep -top lbg_beam_switcher_formal

[files]
../../rtl/common/lbg_pkg.sv
../../rtl/beam/lbg_beam_switcher.sv
../chk/lbg_beam_formal.sv
lbg_beam_switcher_formal.sv
