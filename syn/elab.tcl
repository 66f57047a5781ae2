# Whole-design elaboration check: no latch, loop, undriven or multiply driven net.
yosys -import

set lib_dir "$::env(FLOW_HOME)/platforms/asap7/lib/NLDM"
foreach macro {fakeregfile_128x64 fakeregfile_64x64} {
  read_liberty -lib "$lib_dir/$macro.lib"
}

set files {}
set list [open rtl/zam.f r]
foreach line [split [read $list] "\n"] {
  regsub {#.*} $line {} line
  set line [string trim $line]
  if {$line ne ""} { lappend files $line }
}
close $list

read_slang --top zam_top {*}$files
hierarchy -check -top zam_top
proc
flatten
opt_clean

# LATCHES
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# DRIVERS AND LOOPS
check -assert
