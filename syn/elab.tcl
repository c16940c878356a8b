yosys -import

set flow_home [expr {[info exists ::env(FLOW_HOME)] ? $::env(FLOW_HOME) : "/opt/orfs/flow"}]
foreach lib [lsort [glob $flow_home/platforms/asap7/lib/NLDM/fakeram7_*.lib $flow_home/platforms/asap7/lib/NLDM/fakeregfile_*.lib]] {
  read_liberty -lib $lib
}

read_slang -DSYNTHESIS -f rtl/sol_llc.f --top sol_llc
hierarchy -check -top sol_llc
proc

# no latch may survive process lowering
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# loops, undriven and multiply driven nets
check -assert
stat -top sol_llc
