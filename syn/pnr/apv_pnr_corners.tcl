# Timing and power of a finished layout at each corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# Write the worst and total slack of each check
set report $::env(REPORTS_DIR)/apv_corners.rpt
set out [open $report w]
foreach corner $::env(CORNERS) {
  foreach {check flag} {setup -max hold -min} {
    set worst [sta::worst_slack -scene $corner $flag]
    set total [sta::total_negative_slack -scene $corner $flag]
    puts $out [format "slack %s %s worst %.1f total %.1f" $corner $check $worst $total]
    puts [format "corners: %s %s worst %.1f ps, total %.1f ps" $corner $check $worst $total]
  }
}
close $out

# Write the power of each corner
foreach corner $::env(CORNERS) {
  report_power -scene $corner > $::env(REPORTS_DIR)/apv_power_$corner.rpt
}
puts "corners: written to $report"
