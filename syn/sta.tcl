# ---------------------------------------------------------------------------
# sta.tcl : slow-corner timing report of a synthesized netlist
# ---------------------------------------------------------------------------
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set unit    $::env(DESIGN_NAME)
set summary $::env(REPORTS_DIR)/sk_sta.txt
set paths   $::env(REPORTS_DIR)/sk_paths.txt

# ===========================================================================
# Cell counts, as synthesized
# ===========================================================================
set cells  0
set flops  0
set macros 0
set area   0.0
foreach inst [get_cells *] {
  set master [get_lib_cells -of_objects $inst]
  set name [get_name $master]
  if {[string match "fake*" $name]} {
    incr macros
  } else {
    incr cells
    set area [expr {$area + [get_property $master area]}]
    if {[string match "*DFF*" $name]} {
      incr flops
    }
  }
}

# ===========================================================================
# Buffering
# ===========================================================================
# ABC sees neither the macro pin loads nor the nets that opt_merge shares
# between banks, so broadcast addresses and resets arrive unbuffered. Buffer
# them here, in memory only, as placement would, and keep the raw figure.
set raw_wns [sta::worst_slack -max]
repair_design -pre_placement

# ===========================================================================
# Path groups
# ===========================================================================
# Port paths carry the assumed external delay, so they are kept apart from
# the paths inside the unit.
group_path -name from_inputs -from [all_inputs]
group_path -name to_outputs -to [all_outputs]

# ===========================================================================
# Worst path of each group
# ===========================================================================
set out [open $summary w]
puts $out [format "%-10s cells %7d  flops %6d  macros %4d  area %9.0f um2  unbuffered WNS %.1f ps" \
  $unit $cells $flops $macros $area $raw_wns]
foreach group {clk from_inputs to_outputs} {
  set ends [find_timing_paths -corner WC -path_delay max -path_group $group -group_path_count 1]
  if {[llength $ends] == 0} {
    puts $out [format "  %-12s no paths" $group]
    continue
  }
  set worst [lindex $ends 0]
  puts $out [format "  %-12s slack %8.1f ps  %s -> %s" $group [get_property $worst slack] \
    [get_full_name [get_property $worst startpoint]] [get_full_name [get_property $worst endpoint]]]
}
close $out

report_checks -corner WC -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format end > $paths
report_checks -corner WC -path_delay max -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout slew cap} -digits 1 >> $paths
