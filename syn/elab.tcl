# Elaboration check of the default build
set build [expr {[info exists ::env(ELAB_LIST)] ? $::env(ELAB_LIST) : "rtl/tce_default.f"}]
set top [expr {[info exists ::env(ELAB_TOP)] ? $::env(ELAB_TOP) : "tce_top"}]
set stubs [expr {[info exists ::env(ELAB_STUBS)] ? $::env(ELAB_STUBS) : ""}]

# Load the macros as black boxes from the PDK views
if {![info exists ::env(FLOW_HOME)]} {
  puts "elab: FLOW_HOME is not set, so the ASAP7 macro views cannot be read"
  exit 1
}
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach macro {fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64
               fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46} {
  yosys read_liberty -lib $lib_dir/$macro.lib
}

# Expand a file list, following nested -f lists
proc expand_list {path} {
  set entries {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} continue
    if {[string match "-f *" $line]} {
      set entries [concat $entries [expand_list [string trim [string range $line 3 end]]]]
    } else {
      lappend entries $line
    }
  }
  close $handle
  return $entries
}

# Replace each stubbed module by its port list with every output tied to zero.
# Each stubbed module is checked in an elaboration of its own.
set entries {}
foreach entry [expand_list $build] {
  set module [file rootname [file tail $entry]]
  if {[lsearch -exact $stubs $module] < 0} {
    lappend entries $entry
  }
}
foreach module $stubs {
  set handle [open rtl/$module.sv]
  set text [read $handle]
  close $handle
  set start [string first "module $module" $text]
  set end [string first "\n);" $text $start]
  if {$start < 0 || $end < 0} {
    puts "elab: no port list found for the stub of $module"
    exit 1
  }
  set header [string range $text $start [expr {$end + 3}]]
  set body ""
  foreach line [split $header "\n"] {
    if {[regexp {^\s*output\s.*?(\w+)\s*,?\s*$} $line -> port]} {
      append body "  assign $port = '0;\n"
    }
  }
  set stub build/elab/${module}_stub.sv
  set handle [open $stub w]
  puts $handle "$header\n$body\nendmodule"
  close $handle
  lappend entries $stub
  puts "elab: $module stands as a port-only stand-in with its outputs tied to zero"
}

# Read and elaborate the synthesis view
yosys read_slang -DSYNTHESIS -Werror=unassigned-variable -Werror=unconnected-port \
  {*}$entries --top $top
yosys hierarchy -check -top $top
yosys proc

# List latches, then fail if there is one
puts "elab: latches found:"
yosys select -list t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# Loops, undriven and multiply driven nets
yosys flatten
yosys check -assert
yosys stat
puts "elab: $top has no latch, combinational loop, undriven or multiply driven net"
