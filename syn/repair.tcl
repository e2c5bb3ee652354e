# Hold at a unit's inputs is checked against the unit's own clock tree, so every input bit that
# reaches a flop or a macro pin needs about the tree's insertion delay in hold buffers. The units
# with wide inputs, and the skids of the hfh_arb merge above all, need more than the resizer's
# default cap of 20% of their instances, up to three buffers per instance.
rename repair_timing_helper orfs_repair_timing_helper

proc repair_timing_helper {args} {
  orfs_repair_timing_helper {*}$args -max_buffer_percent 300
}
