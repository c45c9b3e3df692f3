# ---------------------------------------------------------------------------
# signoff.tcl : routed design check at both corners
# ---------------------------------------------------------------------------
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set unit   $::env(DESIGN_NAME)
set report $::env(REPORTS_DIR)/sk_signoff.txt
set spef   $::env(RESULTS_DIR)/6_final.spef

# ===========================================================================
# Parasitics
# ===========================================================================
set_propagated_clock [all_clocks]
if {![file exists $spef]} {
  error "no extracted parasitics in $spef"
}
read_spef $spef

# ===========================================================================
# Routing
# ===========================================================================
set block    [ord::get_db_block]
set nets     0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial]} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] == "NULL"} {
    incr unrouted
  }
}

set cells  0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isCore]} {
    incr cells
  }
}

# ===========================================================================
# Report
# ===========================================================================
set out [open $report w]
puts $out "unit $unit"
puts $out "clock_period_ps [get_property [get_clocks clk] period]"
puts $out "cells $cells"
puts $out "macros $macros"
puts $out "signal_nets $nets"
puts $out "unrouted_nets $unrouted"
foreach corner {WC BC} {
  puts $out [format "setup_slack_ps %s %.1f" $corner [sta::worst_slack -corner $corner -max]]
  puts $out [format "hold_slack_ps %s %.1f" $corner [sta::worst_slack -corner $corner -min]]
}
close $out

report_checks -corner WC -path_delay max -group_path_count 5 -format end > $::env(REPORTS_DIR)/sk_signoff_paths.txt
report_checks -corner BC -path_delay min -group_path_count 5 -format end >> $::env(REPORTS_DIR)/sk_signoff_paths.txt
