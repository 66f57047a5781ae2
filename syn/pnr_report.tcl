# Reads the routed block back and prints the sign-off figures as KEY=VALUE.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# ROUTED NETS
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL" && [$net getSigType] ne "CLOCK"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "ZAM_UNROUTED_NETS=$unrouted"

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  puts "ZAM_SETUP_WS_$corner=[format %.1f [sta::worst_slack -max -corner $corner]]"
  puts "ZAM_HOLD_WS_$corner=[format %.1f [sta::worst_slack -min -corner $corner]]"
}
puts "ZAM_CELLS=[llength [$block getInsts]]"

# WORST SETUP PATH PER CORNER
foreach corner $::env(CORNERS) {
  puts "WORST_SETUP_PATH_$corner"
  report_checks -path_delay max -corner $corner -fields {fanout cap slew} -digits 1
}
