# Clock tree and timing repair limits of the unit layouts

# HOLD BUFFER CAP
# The unit's input budgets start at the ideal clock on the port, while its own flops and
# macros sit at the end of a five-level clock tree, so thousands of input paths miss hold
# by up to 200 to 280 ps after clock tree synthesis. They need more buffers than the
# resizer's default cap of 20 percent of the instances, so the cap is set to its maximum.
rename repair_timing_helper tls_repair_timing_helper
proc repair_timing_helper { args } {
  tls_repair_timing_helper -max_buffer_percent 100 {*}$args
}

# LEGALIZER REACH
# A leaf buffer of the macro clock can land in the middle of a macro cluster, more than the
# legalizer's default reach of about 27 um from a free site, so it may move up to 200 um.
rename detailed_placement tls_detailed_placement
proc detailed_placement { args } {
  tls_detailed_placement -max_displacement {200 200} {*}$args
}
