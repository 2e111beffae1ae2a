# Post-synthesis timing and size report
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

# Leave the reset out until placement, because its tree is not buffered yet.
# This drops recovery checks and the paths that start at rst_n or at the
# reset synchronizer.
set sta_recovery_removal_checks_enabled 0
set_false_path -from [get_ports rst_n]
set reset_flops [get_cells -quiet u_reset_sync*]
if {[llength $reset_flops] > 0} {
  set_false_path -from $reset_flops
}

# Count cells and macros
set instances [get_cells *]
set macros 0
foreach instance $instances {
  if {[string match "fake*" [get_property $instance ref_name]]} {
    incr macros
  }
}

# Report the worst paths at the slow corner
puts "synth: worst setup paths at the slow corner (WC)"
report_checks -path_delay max -corner WC -group_path_count 10 -endpoint_path_count 1 -format summary
report_checks -path_delay max -corner WC -format full -digits 1

# Report the worst paths between flops, which the port budgets do not affect
puts "synth: worst register-to-register paths at the slow corner (WC)"
report_checks -path_delay max -corner WC -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -group_path_count 5 -endpoint_path_count 1 -format summary

set slack [sta::worst_slack -max -corner WC]
puts [format "synth: %s %s worst setup slack WC %.1f ps" $::env(DESIGN_NAME) $::env(TCE_BUILD) $slack]
puts [format "synth: %s %s cells %d (macros %d)" $::env(DESIGN_NAME) $::env(TCE_BUILD) [llength $instances] $macros]
