source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(ZAM_PLACE_ODB) 3_place.sdc
estimate_parasitics -placement

# SETUP AT WC
set block [ord::get_db_block]
set worst [sta::worst_slack -max -corner WC]
if {$worst > 1e20} {
  error "no constrained path at WC"
}
puts "ZAM_CELLS=[llength [$block getInsts]]"
puts "ZAM_SETUP_WS_WC=[format %.1f $worst]"
puts "ZAM_SETUP_TNS_WC=[format %.1f [sta::total_negative_slack -max -corner WC]]"
set failing [find_timing_paths -path_delay max -corner WC -slack_max 0 \
               -group_path_count 1000000 -endpoint_path_count 1]
puts "ZAM_SETUP_FAILING_WC=[llength $failing]"

# REGISTER PINS
# The fakeregfile macros have no flip-flop model, so their clock and data
# pins are added to the register pins by name.
set macro_cells [get_cells -quiet -hierarchical -filter "ref_name =~ fakeregfile*" *]
set macro_clocks [get_pins -quiet -of_objects $macro_cells -filter "name =~ *clk"]
set macro_inputs [get_pins -quiet -of_objects $macro_cells -filter "direction == input"]
set launch_pins [concat [all_registers -clock_pins] $macro_clocks]
set capture_pins [concat [all_registers -data_pins] \
                    [delete_from_list $macro_inputs $macro_clocks]]
if {[llength $launch_pins] == 0 || [llength $capture_pins] == 0} {
  error "no register pins to time"
}

# UNITS OF A PATH
# Yosys keeps the hierarchy in the names of flattened registers and macros
# (g_group[3].u_member_arb.mask_q[5]$_SDFF_PN0_), but abc names every gate
# it maps _N_ and the resizer names its buffers without a hierarchy. A path
# therefore names the units of its registers and of any named cell between
# them. A unit is named by the first two instances above the cell. Every
# instance in this RTL is named u_, so generate blocks and interfaces are
# left out.
proc unit_of {pin} {
  set name [get_full_name $pin]
  regsub {/[^/]*$} $name {} name
  set name [string map {\\ ""} $name]
  set levels {}
  foreach level [lrange [split $name .] 0 end-1] {
    if {[string match u_* $level]} {
      lappend levels $level
    }
  }
  return [join [lrange $levels 0 1] .]
}

proc units_of {path} {
  set points [get_property $path points]
  set units {}
  set last [expr {[llength $points] - 1}]
  for {set index 0} {$index <= $last} {incr index} {
    set unit [unit_of [get_property [lindex $points $index] pin]]
    if {$unit eq "" && ($index == 0 || $index == $last)} {
      set unit "(top)"
    }
    if {$unit ne "" && $unit ne [lindex $units end]} {
      lappend units $unit
    }
  }
  return [join $units ">"]
}

# FAILING ENDPOINTS BY UNITS
# The failing paths are grouped before the next path search, which frees
# them. Each failing endpoint counts once, under the units of its worst
# path's start and end. A port, whose pin name has no instance part, is named
# as the input or output side of the block.
proc end_unit {object side} {
  if {[string first / [get_full_name $object]] < 0} {
    return "($side)"
  }
  set unit [unit_of $object]
  if {$unit eq ""} {
    return "(top)"
  }
  return $unit
}

array set unit_count {}
array set unit_worst {}
foreach path $failing {
  set key "[end_unit [get_property $path startpoint] input]>[end_unit [get_property $path endpoint] output]"
  set slack [get_property $path slack]
  if {![info exists unit_count($key)]} {
    set unit_count($key) 0
    set unit_worst($key) $slack
  }
  incr unit_count($key)
  if {$slack < $unit_worst($key)} {
    set unit_worst($key) $slack
  }
}

# WORST REGISTER PATHS
# One path per endpoint bit, so that the 20 rows are 20 different endpoints.
set paths [find_timing_paths -path_delay max -corner WC -from $launch_pins -to $capture_pins \
             -group_path_count 20 -endpoint_path_count 1 -sort_by_slack]
if {[llength $paths] == 0} {
  error "no register-to-register path"
}
puts "WORST_REG2REG"
puts [format "%-4s %9s  %-40s %s -> %s" rank slack_ps units startpoint endpoint]
set rank 0
foreach path [lrange $paths 0 19] {
  incr rank
  puts [format "%-4d %9.1f  %-40s %s -> %s" $rank [get_property $path slack] [units_of $path] \
          [get_full_name [get_property $path startpoint]] \
          [get_full_name [get_property $path endpoint]]]
}
puts "END_REG2REG"

# FAILING ENDPOINTS BY UNITS, SORTED
puts "FAILING_BY_UNITS"
puts [format "%9s %9s  %s" worst_ps endpoints units]
set rows {}
foreach key [array names unit_count] {
  lappend rows [list $unit_worst($key) $unit_count($key) $key]
}
foreach row [lsort -real -index 0 $rows] {
  puts [format "%9.1f %9d  %s" {*}$row]
}
puts "END_FAILING_BY_UNITS"
