# =============================================================================
# async_report.tcl : slack of the DVFS request and point inputs
# =============================================================================
# A unit without these ports reports none. A bound that no path meets is
# reported as unconstrained, which the layout check fails.
set dvfs_inputs [get_ports -quiet {dvfs_req_i dvfs_point_i*}]
if {[llength $dvfs_inputs] == 0} {
  puts "dvfs_inputs none"
} else {
  foreach corner {WC BC} {
    set paths [find_timing_paths -from $dvfs_inputs -path_delay max -corner $corner]
    if {[llength $paths] == 0} {
      puts [format "dvfs_inputs %-3s unconstrained" $corner]
    } else {
      puts [format "dvfs_inputs %-3s %10.1f ps" $corner [get_property [lindex $paths 0] slack]]
    }
  }
}
