# Hold repair of the clock-tree and global-route steps, with a larger buffer allowance
#
# Every input's early edge is the clock edge, so a unit needs delay buffers on most of its
# inputs. In a small unit with wide ports, such as the store arbiter, they come near its own
# cell count, far past the flow's default allowance of 20 % new cells, which would stop the run.
# The allowance, at the most the resizer takes, only limits how many buffers repair may add.
rename repair_timing_helper orfs_repair_timing_helper
proc repair_timing_helper { args } {
  orfs_repair_timing_helper {*}$args -max_buffer_percent 100
}
