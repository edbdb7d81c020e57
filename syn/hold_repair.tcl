# Hold repair of the clock-tree and global-route steps, with a larger buffer allowance
#
# Every input's early edge is the clock edge, so a small unit with many ports needs delay
# buffers on most of its inputs, which can exceed the flow's default of 20 % new cells and stop
# the run. The allowance only limits how many buffers repair may add.
rename repair_timing_helper orfs_repair_timing_helper
proc repair_timing_helper { args } {
  orfs_repair_timing_helper {*}$args -max_buffer_percent 60
}
