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

# Name the unit of an instance or pin from the first level of its path
proc unit_of {name} {
  set parts [split $name "/"]
  set first [string trimleft [lindex $parts 0] "\\"]
  if {[llength $parts] > 1 && [string match "u_*" $first]} {
    return $first
  }
  return "top"
}

# Count cells of each unit
set unit_cells [dict create]
foreach instance $instances {
  dict incr unit_cells [unit_of [get_full_name $instance]]
}

# Take the worst endpoint of each unit from the worst endpoints of the block
set path_limit 20000
set unit_slack [dict create]
set unit_path [dict create]
set last_slack ""
foreach path [find_timing_paths -path_delay max -corner WC -group_path_count $path_limit \
                -endpoint_path_count 1 -sort_by_slack] {
  set end_name [get_full_name [get_property $path endpoint]]
  set unit [unit_of $end_name]
  set last_slack [get_property $path slack]
  if {![dict exists $unit_slack $unit]} {
    dict set unit_slack $unit $last_slack
    dict set unit_path $unit "[get_full_name [get_property $path startpoint]] to $end_name"
  }
}

foreach unit [lsort [dict keys $unit_cells]] {
  set cells [dict get $unit_cells $unit]
  if {[dict exists $unit_slack $unit]} {
    puts [format "synth: unit %s cells %d worst setup slack WC %.1f ps, %s" $unit $cells \
            [dict get $unit_slack $unit] [dict get $unit_path $unit]]
  } elseif {$last_slack ne ""} {
    puts [format "synth: unit %s cells %d worst setup slack WC above %.1f ps" $unit $cells \
            $last_slack]
  } else {
    puts [format "synth: unit %s cells %d no constrained endpoint" $unit $cells]
  }
}

# Take the worst endpoint of each register from the same endpoints, with bit
# indices and cell suffixes dropped, so that the stages of a repeated module
# show once each
set register_slack [dict create]
set register_path [dict create]
foreach path [find_timing_paths -path_delay max -corner WC -group_path_count $path_limit \
                -endpoint_path_count 1 -sort_by_slack] {
  set end_name [get_full_name [get_property $path endpoint]]
  set register [regsub -all {\[[0-9]+\]} $end_name {}]
  set register [regsub -all {\$_[A-Z0-9_]+_} $register {}]
  set register [regsub {/[A-Za-z_0-9]+$} $register {}]
  if {![dict exists $register_slack $register]} {
    dict set register_slack $register [get_property $path slack]
    dict set register_path $register "[get_full_name [get_property $path startpoint]] to $end_name"
  }
}

set shown 0
foreach register [dict keys $register_slack] {
  if {$shown >= 30} {
    break
  }
  puts [format "synth: register %s worst setup slack WC %.1f ps, %s" $register \
          [dict get $register_slack $register] [dict get $register_path $register]]
  incr shown
}
