[tasks]
sched
preload
switch
select
reach

[options]
sched: mode prove
preload: mode prove
switch: mode bmc
switch: depth 28
select: mode bmc
select: depth 50
reach: mode cover
reach: depth 50

[engines]
sched: abc pdr
preload: abc pdr
switch: abc bmc3
select: abc bmc3
reach: smtbmc yices

[script]
read_slang -DFORMAL --top lbg_beam_switch_formal lbg_pkg.sv lbg_beam_switcher.sv lbg_beam_switch_chk.sv lbg_beam_switch_formal.sv
hierarchy -top lbg_beam_switch_formal
proc
memory_map
sched: chformal -remove */*f_exec_in_order */*f_switch_on_due_beat */*f_lane_select */*f_read_one_beam */*f_preload_write_schedule */*f_word_of_preload
preload: chformal -assert2assume */*f_take_when_due */*f_preload_request */*f_invalid_flag */*f_status */*f_ready */*f_pending_is_oldest
preload: chformal -remove */*f_exec_in_order */*f_switch_on_due_beat */*f_lane_select */*f_read_one_beam
switch: chformal -assert2assume */*f_take_when_due */*f_preload_request */*f_invalid_flag */*f_status */*f_ready */*f_pending_is_oldest */*f_preload_write_schedule */*f_word_of_preload
select: chformal -assert2assume */*f_take_when_due */*f_preload_request */*f_invalid_flag */*f_status */*f_ready */*f_pending_is_oldest */*f_preload_write_schedule */*f_word_of_preload
switch: chformal -remove */*f_lane_select */*f_read_one_beam
select: chformal -remove */*f_exec_in_order */*f_switch_on_due_beat
prep -top lbg_beam_switch_formal

[files]
../../rtl/common/lbg_pkg.sv
../../rtl/beam/lbg_beam_switcher.sv
../chk/lbg_beam_switch_chk.sv
lbg_beam_switch_formal.sv
