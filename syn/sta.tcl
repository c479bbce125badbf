# INPUTS
foreach name {TLS_NETLIST TLS_SDC TLS_WC_LIBS TLS_BC_LIBS TLS_REPORT_DIR} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    puts "Error: $name is not set"
    exit 1
  }
}
set report_dir $::env(TLS_REPORT_DIR)

# DESIGN
# Setup is timed at the slow corner and hold at the fast one, with ideal clocks and no wire load.
define_corners wc bc
foreach lib $::env(TLS_WC_LIBS) {
  read_liberty -corner wc $lib
}
foreach lib $::env(TLS_BC_LIBS) {
  read_liberty -corner bc $lib
}
read_verilog $::env(TLS_NETLIST)
link_design tls_switch
read_sdc $::env(TLS_SDC)

# The reset nets have no buffer tree until placement, so their recovery and
# removal checks are left to the layout flow. Every data pin is timed here.
set sta_recovery_removal_checks_enabled 0

# Paths through a port are reported apart from those inside the core.
group_path -name input -from [all_inputs]
group_path -name output -to [all_outputs]

# CONSTRAINT CHECKS
check_setup -verbose > $report_dir/check_setup.txt

# SUMMARY
set summary [open $report_dir/summary.txt w]
puts $summary "worst_setup_slack_wc [format %.1f [worst_slack -max -corner wc]]"
puts $summary "total_negative_setup_slack_wc [format %.1f [total_negative_slack -max -corner wc]]"
puts $summary "worst_hold_slack_bc [format %.1f [worst_slack -min -corner bc]]"
puts $summary "total_negative_hold_slack_bc [format %.1f [total_negative_slack -min -corner bc]]"
close $summary

# WORST PATHS
# One path per endpoint, with the number of cells between launch and capture.
proc instance_of {pin} {
  if {[$pin is_top_level_port]} {
    return ""
  }
  return [get_full_name [$pin instance]]
}

proc path_table {file corner delay count} {
  set out [open $file w]
  puts $out "slack_ps\tlevels\tstartpoint\tendpoint"
  foreach path_end [find_timing_paths -path_delay $delay -corner $corner \
                      -group_path_count $count -endpoint_path_count 1 -sort_by_slack] {
    set start [get_property $path_end startpoint]
    set end [get_property $path_end endpoint]
    set ends [list [instance_of $start] [instance_of $end]]
    set instances {}
    foreach point [get_property $path_end points] {
      set instance [instance_of [get_property $point pin]]
      if {$instance ne "" && [lsearch -exact $ends $instance] < 0 &&
          [lsearch -exact $instances $instance] < 0} {
        lappend instances $instance
      }
    }
    puts $out [format "%.1f\t%d\t%s\t%s" [get_property $path_end slack] [llength $instances] \
                 [get_full_name $start] [get_full_name $end]]
  }
  close $out
}

path_table $report_dir/setup_paths_wc.tsv wc max 300
path_table $report_dir/hold_paths_bc.tsv bc min 50

# WORST SLACK PER UNIT
# Each unit's worst setup endpoint, by the instance names of the flat netlist.
set units [open $report_dir/unit_slack_wc.tsv w]
puts $units "unit\tslack_ps\tendpoint"
foreach {unit pattern} {
  upsize   g_dn_edge*.u_upsize.*
  ingress  g_port*.u_ingress.*
  credit   g_port*.u_credit.*
  order    g_order*.*
  xbar     u_xbar.*
  downsize g_dn_edge*.u_downsize.*
  cfg      u_cfg.*
  msg      u_msg.*
  pm       u_pm.*
} {
  set cells [get_cells -quiet $pattern]
  if {[llength $cells] == 0} {
    puts $units "$unit\tnone\tno instance matches $pattern"
    continue
  }
  set pins [get_pins -quiet -of_objects $cells -filter "direction == input"]
  set worst [find_timing_paths -path_delay max -corner wc -to $pins -group_path_count 1 \
               -endpoint_path_count 1 -sort_by_slack]
  if {[llength $worst] == 0} {
    puts $units "$unit\tnone\tno constrained endpoint"
    continue
  }
  set path_end [lindex $worst 0]
  puts $units [format "%s\t%.1f\t%s" $unit [get_property $path_end slack] \
                 [get_full_name [get_property $path_end endpoint]]]
}
close $units

report_checks -path_delay max -corner wc -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report_dir/setup_detail_wc.txt
