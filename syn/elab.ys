# The clock gate wrapper stands for the PDK's latch-based gate cell, its one intended latch.
blackbox tls_clock_gate*
hierarchy -check -top tls_switch
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert -noinit
