set flow_home [expr {[info exists ::env(FLOW_HOME)] ? $::env(FLOW_HOME) : "/opt/orfs/flow"}]
set top $::env(ELAB_TOP)
set blackboxes [expr {[info exists ::env(ELAB_BLACKBOXES)] ? $::env(ELAB_BLACKBOXES) : ""}]
set defines [expr {[info exists ::env(ELAB_DEFINES)] ? $::env(ELAB_DEFINES) : ""}]
set out_dir [expr {[info exists ::env(ELAB_DIR)] ? $::env(ELAB_DIR) : "build/elab"}]

foreach lib [lsort [glob $flow_home/platforms/asap7/lib/NLDM/fakeram7_*.lib $flow_home/platforms/asap7/lib/NLDM/fakeregfile_*.lib]] {
  yosys read_liberty -lib $lib
}

# file list with the nested lists expanded
proc read_file_list {path} {
  set entries {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[string match "-f *" $line]} {
      lappend entries {*}[read_file_list [string trim [string range $line 3 end]]]
    } else {
      lappend entries $line
    }
  }
  close $handle
  return $entries
}

# A black box part is read as its port list alone, because slang elaborates the body
# of every instance even when the netlist leaves it out, which takes as long as the
# whole design.
set sources {}
foreach entry [read_file_list rtl/sol_llc.f] {
  if {[string match "+incdir+*" $entry]} {
    lappend sources -I [string range $entry 8 end]
    continue
  }
  set module [file rootname [file tail $entry]]
  if {$module ni $blackboxes} {
    lappend sources $entry
    continue
  }
  set handle [open $entry]
  set text [read $handle]
  close $handle
  set header_end [string first "\n);\n" $text]
  if {$header_end < 0} {
    error "no port list found in $entry"
  }
  file mkdir $out_dir
  set stub $out_dir/${module}_ports.sv
  set handle [open $stub w]
  puts $handle "[string range $text 0 [expr {$header_end + 3}]]\nendmodule"
  close $handle
  lappend sources $stub
}

set slang_args [list -DSYNTHESIS --top $top {*}$sources]
foreach define $defines {
  lappend slang_args -D$define
}
foreach module $blackboxes {
  lappend slang_args --blackboxed-module $module
}
yosys read_slang {*}$slang_args
yosys hierarchy -check -top $top
foreach module $blackboxes {
  yosys select -assert-mod-count 1 =A:blackbox =$module %i
}
yosys proc

# no latch may survive process lowering
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# loops, undriven and multiply driven nets
yosys check -assert
yosys stat -top $top
