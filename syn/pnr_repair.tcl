# Clock tree and timing repair limits of the unit layouts

# HOLD BUFFER CAP
# The unit's input budgets start at the ideal clock on the port, while its own flops and
# macros sit at the end of a clock tree of five to seven levels, so thousands of input
# paths miss hold after clock tree synthesis, by up to 470 ps in tls_credit. They need more
# buffers than the resizer's default cap of 20 percent of the instances, so the cap is set
# to its maximum.

# HOLD BUFFER CELL
# The platform keeps every fractional-drive cell off the resizer's list, and with them the
# kit's hold buffer HB4xp67, which delays about three times as much as BUFx2 in 1.4 times
# its area. Repaired with BUFx2 alone, tls_cfg took 10,688 hold buffers at clock tree
# synthesis and left 14,859 violations after the first pass of detailed routing; with the
# hold buffer it takes 3,979. It is allowed while timing is repaired and barred again after
# it, so no other step picks it.
rename repair_timing_helper tls_repair_timing_helper
proc repair_timing_helper { args } {
  set hold_cells [get_lib_cells */HB4xp67_ASAP7_75t_R]
  if { [llength $hold_cells] == 0 } {
    utl::error FLW 952 "The hold buffer HB4xp67_ASAP7_75t_R is not in the libraries."
  }
  unset_dont_use $hold_cells
  tls_repair_timing_helper -max_buffer_percent 100 {*}$args
  set_dont_use $hold_cells
}

# LEGALIZER REACH
# A leaf buffer of the macro clock can land in the middle of a macro cluster, more than the
# legalizer's default reach of about 27 um from a free site, so it may move up to 200 um.
rename detailed_placement tls_detailed_placement
proc detailed_placement { args } {
  tls_detailed_placement -max_displacement {200 200} {*}$args
}
