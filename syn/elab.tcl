# Elaborate one build and fail on latches, loops, undriven or multiply driven nets.


set build $::env(BUILD_NAME)
set handle [open syn/params_$build.txt]
set params [string trim [read $handle]]
close $handle

# SRAM macros become empty modules written from their Liberty files, so the
# wrappers' ports are checked against the cells that synthesis will use
foreach macro [glob $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/fake*.lib] {
  yosys read_liberty -lib $macro
}
file mkdir build/elab
yosys write_verilog -blackboxes build/elab/macros.v
yosys design -reset

set slang_args [list --top hfh_top -f rtl/hfh_$build.f --empty-blackboxes build/elab/macros.v]
foreach param $params {
  lappend slang_args -G [string range $param 2 end]
}

yosys read_slang {*}$slang_args
yosys hierarchy -check -top hfh_top
yosys proc
yosys flatten
yosys opt_clean

# LATCHES AND INITIAL VALUES
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys select -assert-none a:init

# LOOPS, UNDRIVEN AND MULTIPLY DRIVEN NETS
yosys check -assert

yosys stat
