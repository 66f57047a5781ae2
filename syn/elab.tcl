# Whole-design elaboration check: no latch, loop or multiply driven net.
set lib_dir "$::env(FLOW_HOME)/platforms/asap7/lib/NLDM"
foreach macro {fakeregfile_128x64 fakeregfile_64x64} {
  yosys read_liberty -lib "$lib_dir/$macro.lib"
}

set files {}
set list [open rtl/zam.f r]
foreach line [split [read $list] "\n"] {
  regsub {#.*} $line {} line
  set line [string trim $line]
  if {$line ne ""} { lappend files {*}$line }
}
close $list

yosys read_slang --top zam_top {*}$files
yosys hierarchy -check -top zam_top
yosys proc

# LATCHES
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# DRIVERS AND LOOPS
yosys flatten
yosys check -assert
