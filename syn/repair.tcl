# Hold at a unit's inputs is checked against the unit's own clock tree, so every input bit that
# reaches a flop or a macro pin needs about the tree's insertion delay in hold buffers. The units
# with wide inputs need more than the resizer's default cap of 20% of their instances.
rename repair_timing_helper orfs_repair_timing_helper

proc repair_timing_helper {args} {
  orfs_repair_timing_helper {*}$args -max_buffer_percent 100
}
