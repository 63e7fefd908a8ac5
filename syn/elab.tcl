# Elaborate one build and fail on latches, loops, undriven or multiply driven nets.
yosys -import

set build $::env(BUILD_NAME)
set handle [open syn/params_$build.txt]
set params [string trim [read $handle]]
close $handle

set slang_args [list --top hfh_top -f rtl/hfh_$build.f -DSYNTHESIS]
foreach param $params {
  lappend slang_args -G [string range $param 2 end]
}

read_slang {*}$slang_args
hierarchy -check -top hfh_top
proc
flatten
opt_clean

# LATCHES AND INITIAL VALUES
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
select -assert-none a:init

# LOOPS, UNDRIVEN AND MULTIPLY DRIVEN NETS
check -assert

stat
