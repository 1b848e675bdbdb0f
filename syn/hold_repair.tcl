# Hold repair with the library's hold buffers and no cap on the number of buffers
#
# The ports' minimum input delay is taken from the ideal clock edge, while the flops inside see
# the propagated clock, so every port that feeds a flop directly needs about 350 ps of extra
# delay at the slow corner. The platform marks the HB*xp67 hold buffers as don't use with its
# other weak cells, and with plain buffers a port needs about fifteen of them, which crowds the
# routing at the pins. We allow the hold buffers for the hold repair alone, so the setup repair
# and every other step still see the platform's list. The resizer stops at 20% more instances by
# default, which leaves such a block with hold violations, so it gets a larger limit here.
set ::esn_hold_buffers [get_lib_cells HB*xp67_ASAP7_75t_*]

if {[info procs orfs_repair_timing_helper] eq ""} {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper {args} {
    if {"-setup" in $args} {
      orfs_repair_timing_helper -max_buffer_percent 100 {*}$args
      return
    }
    orfs_repair_timing_helper -max_buffer_percent 100 -setup {*}$args
    unset_dont_use $::esn_hold_buffers
    orfs_repair_timing_helper -max_buffer_percent 100 -hold {*}$args
    set_dont_use $::esn_hold_buffers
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
