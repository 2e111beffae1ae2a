# Elaboration check of the default build
set build [expr {[info exists ::env(ELAB_LIST)] ? $::env(ELAB_LIST) : "rtl/tce_default.f"}]
set top [expr {[info exists ::env(ELAB_TOP)] ? $::env(ELAB_TOP) : "tce_top"}]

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

set entries [expand_list $build]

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
