set flow_home [expr {[info exists ::env(FLOW_HOME)] ? $::env(FLOW_HOME) : "/opt/orfs/flow"}]
foreach lib [lsort [glob $flow_home/platforms/asap7/lib/NLDM/fakeram7_*.lib $flow_home/platforms/asap7/lib/NLDM/fakeregfile_*.lib]] {
  yosys read_liberty -lib $lib
}

yosys read_slang -DSYNTHESIS -f rtl/sol_llc.f --top sol_llc
yosys hierarchy -check -top sol_llc
yosys proc

# no latch may survive process lowering
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# loops, undriven and multiply driven nets
yosys check -assert
yosys stat -top sol_llc
