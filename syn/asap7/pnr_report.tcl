# Routed unit summary at both corners

set reports $::env(PBD_REPORTS)
puts "pnr: writing $reports/pnr_summary.txt"
set out [open $reports/pnr_summary.txt w]

# Count standard cells and macros, leaving out fill, tap and tie cells
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set type [[$inst getMaster] getType]
  if { $type == "BLOCK" } {
    incr macros
  } elseif { $type == "CORE" } {
    incr cells
  }
}
puts $out "cells $cells"
puts $out "macros $macros"

# Check that every signal net has its route
puts $out "routed [expr {[design_is_routed] ? 1 : 0}]"

# Setup and hold at both corners
foreach {check corner} {max WC min WC max BC min BC} {
  set scene [sta::find_scene $corner]
  set worst [sta::time_sta_ui [sta::worst_slack_scene $scene $check]]
  set total [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene $check]]
  puts $out [format "%s %s worst slack %.2f" $check $corner $worst]
  puts $out [format "%s %s tns %.2f" $check $corner $total]
}
close $out

# Write the constraints as applied
write_sdc $reports/pnr_constraints.sdc

# Keep the worst path of each check
foreach corner {WC BC} {
  report_checks -path_delay max -scenes $corner -format full > $reports/pnr_setup_path_$corner.txt
  report_checks -path_delay min -scenes $corner -format full > $reports/pnr_hold_path_$corner.txt
}
