# Hold repair with no cap on the number of buffers
#
# The ports' minimum input delay is taken from the ideal clock edge, while the flops inside see
# the propagated clock, so every port that feeds a flop directly needs several hold buffers at
# the fast corner. The resizer stops at 20% more instances by default, which leaves such a
# block with hold violations, so the flow's repair gets a larger limit here.
if {[info procs orfs_repair_timing_helper] eq ""} {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper {args} {
    orfs_repair_timing_helper -max_buffer_percent 100 {*}$args
  }
}

# Detailed placement may move a cell across the whole core
#
# The hold buffers of a port cluster next to its pin, and the default window of 500 sites by
# 100 rows leaves some of them without a legal site although the core has room.
if {[info procs orfs_detailed_placement] eq ""} {
  rename detailed_placement orfs_detailed_placement
  proc detailed_placement {args} {
    if {"-max_displacement" ni $args} {
      lappend args -max_displacement {3000 600}
    }
    orfs_detailed_placement {*}$args
  }
}
