# Post-route report of the layout build
source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc
set_propagated_clock [all_clocks]

# Count routed signal nets
set block [ord::get_db_block]
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL" || [$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}

# Count the cells, leaving out fill and tap cells
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
}

# Count the router's DRC violations
set drc_count "unknown"
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set drc_count 0
  set channel [open $drc_file r]
  foreach line [split [read $channel] "\n"] {
    if {[string match "*violation type*" $line]} {
      incr drc_count
    }
  }
  close $channel
} else {
  puts "pnr: $drc_file is missing"
}

# Extract parasitics from the routed wires
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)

# Hand them to OpenSTA, which sees only what is read from a SPEF file.
# The one extracted RC corner is applied to both timing corners.
set spef_file $::env(RESULTS_DIR)/5_4_pnr_report.spef
write_spef $spef_file
read_spef $spef_file
report_parasitic_annotation

# Report the worst paths at both corners
foreach corner {WC BC} {
  report_checks -path_delay max -corner $corner -format full -digits 1
  report_checks -path_delay min -corner $corner -format full -digits 1
}

puts [format "pnr: routed nets %d of %d" $routed_nets $signal_nets]
puts [format "pnr: cells %d (macros %d)" $cells $macros]
puts "pnr: DRC violations $drc_count"
foreach corner {WC BC} {
  set setup [sta::worst_slack -max -corner $corner]
  set hold [sta::worst_slack -min -corner $corner]
  puts [format "pnr: %s worst setup slack %.1f ps, worst hold slack %.1f ps" $corner $setup $hold]
}
