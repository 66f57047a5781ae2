foreach lib $::env(ZAM_LIBS) {
  read_liberty $lib
}
read_verilog $::env(ZAM_NETLIST)
link_design $::env(ZAM_TOP)
read_sdc $::env(ZAM_SDC)

# PATH CLASSES
# The fakeregfile macros have no flip-flop model, so their clock and data
# pins are added to the register pins by name.
set in_ports [all_inputs -no_clocks]
set out_ports [all_outputs]
set macro_cells [get_cells -quiet -hierarchical -filter "ref_name =~ fakeregfile*" *]
set macro_clocks [get_pins -quiet -of_objects $macro_cells -filter "name =~ *clk"]
set macro_inputs [get_pins -quiet -of_objects $macro_cells -filter "direction == input"]
set launch_pins [concat [all_registers -clock_pins] $macro_clocks]
set capture_pins [concat [all_registers -data_pins] \
                    [delete_from_list $macro_inputs $macro_clocks]]

proc worst_of {from to} {
  if {[llength $from] == 0 || [llength $to] == 0} {
    return "none"
  }
  set paths [find_timing_paths -path_delay max -from $from -to $to -group_path_count 1]
  if {[llength $paths] == 0} {
    return "none"
  }
  return [format "%.1f" [get_property [lindex $paths 0] slack]]
}

# Name of a bus, register or macro without bit, cell suffix and pin.
proc base_name {pin} {
  set name [get_full_name $pin]
  if {![get_property $pin is_port]} {
    regsub {/[^/]*$} $name {} name
  }
  regsub {\$_.*$} $name {} name
  regsub -all {\[[0-9]+\]} $name {} name
  return $name
}

# Levels count the cells a path passes after its launch point.
proc logic_levels {path} {
  set levels 0
  foreach point [lrange [get_property $path points] 1 end] {
    set pin [get_property $point pin]
    if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
      incr levels
    }
  }
  return $levels
}

proc path_line {rank path start end} {
  return [format "%-4d %9.1f %6d  %s -> %s" $rank [get_property $path slack] \
            [logic_levels $path] $start $end]
}

set report [open $::env(ZAM_REPORT) w]

# CELLS, FLOPS AND AREA
# Cells are counted per unit by the first part of their name, which is the
# unit instance in a flat and in a hierarchical netlist alike.
proc unit_of {name} {
  if {[regexp {^([^./]+)[./]} $name -> unit]} {
    return $unit
  }
  return "(top)"
}

set flop_names {}
foreach flop [all_registers -cells] {
  dict set flop_names [get_full_name $flop] 1
}
set cells 0
set flops 0
set area 0.0
set unit_stats {}
foreach inst [get_cells -hierarchical -filter "is_hierarchical == 0" *] {
  set name [get_full_name $inst]
  set cell_area [get_property [get_property $inst liberty_cell] area]
  set is_flop [dict exists $flop_names $name]
  incr cells
  incr flops $is_flop
  set area [expr {$area + $cell_area}]
  set unit [unit_of $name]
  if {![dict exists $unit_stats $unit]} {
    dict set unit_stats $unit [list 0 0 0.0]
  }
  lassign [dict get $unit_stats $unit] unit_cells unit_flops unit_area
  dict set unit_stats $unit [list [incr unit_cells] [expr {$unit_flops + $is_flop}] \
                               [expr {$unit_area + $cell_area}]]
}
set macros [llength $macro_cells]
puts $report [format "CELLS=%d" $cells]
puts $report [format "FLOPS=%d" $flops]
puts $report [format "MACROS=%d" $macros]
puts $report [format "AREA_UM2=%.1f" $area]
puts $report "UNIT_CELLS"
puts $report [format "%-20s %9s %8s %12s" unit cells flops area_um2]
foreach unit [lsort [dict keys $unit_stats]] {
  lassign [dict get $unit_stats $unit] unit_cells unit_flops unit_area
  puts $report [format "%-20s %9d %8d %12.1f" $unit $unit_cells $unit_flops $unit_area]
}
puts $report "END_UNIT_CELLS"

# CONSTRAINT CHECK
# Unclocked registers, unconstrained endpoints or loops would leave paths
# out of the figures below.
with_output_to_variable setup_issues {
  check_setup -verbose
}
puts $report [format "CHECK_SETUP=%s" [expr {[string trim $setup_issues] eq "" ? "clean" : "issues"}]]
puts -nonewline $setup_issues

# SETUP AT WC
puts $report [format "WNS_WC_PS=%.1f" [worst_slack -max]]
puts $report [format "TNS_WC_PS=%.1f" [total_negative_slack -max]]
puts $report "WNS_REG2REG_PS=[worst_of $launch_pins $capture_pins]"
puts $report "WNS_IN2REG_PS=[worst_of $in_ports $capture_pins]"
puts $report "WNS_REG2OUT_PS=[worst_of $launch_pins $out_ports]"
puts $report "WNS_IN2OUT_PS=[worst_of $in_ports $out_ports]"

# WORST PATHS
set ends [find_timing_paths -path_delay max -group_path_count 20000 \
            -endpoint_path_count 1 -sort_by_slack]
puts $report "WORST_PATHS"
puts $report [format "%-4s %9s %6s  %s -> %s" rank slack_ps levels startpoint endpoint]
set rank 0
foreach path [lrange $ends 0 9] {
  incr rank
  puts $report [path_line $rank $path \
                  [get_full_name [get_property $path startpoint]] \
                  [get_full_name [get_property $path endpoint]]]
}
puts $report "END_PATHS"

# WORST PATH PER ENDPOINT REGISTER
# Bits of one bus usually fail together, so each register, bus or macro
# appears once here with its worst path.
proc list_registers {report title paths limit} {
  puts $report $title
  puts $report [format "%-4s %9s %6s  %s -> %s" rank slack_ps levels startpoint endpoint]
  set rank 0
  set seen {}
  foreach path $paths {
    set end [base_name [get_property $path endpoint]]
    if {[dict exists $seen $end]} {
      continue
    }
    dict set seen $end 1
    incr rank
    puts $report [path_line $rank $path [base_name [get_property $path startpoint]] $end]
    if {$rank == $limit} {
      break
    }
  }
  puts $report "END_[lindex [split $title _] 1]"
}

list_registers $report WORST_REGISTERS $ends 10
set internal {}
if {[llength $launch_pins] > 0 && [llength $capture_pins] > 0} {
  set internal [find_timing_paths -path_delay max -from $launch_pins -to $capture_pins \
                  -group_path_count 20000 -endpoint_path_count 1 -sort_by_slack]
}
list_registers $report WORST_REG2REG $internal 20

# WORST SLACK PER UNIT
# Capture pins are sorted by the first part of their cell name, which is the
# instance of the unit that owns the register. Registers that synthesis left
# without a name are listed together.
set unit_worst {}
set unit_failing {}
foreach pin $capture_pins {
  regsub {/[^/]*$} [get_full_name $pin] {} name
  if {![regexp {^([^./]+)[./]} $name -> unit]} {
    set unit [expr {[string index $name 0] eq "_" ? "(unnamed)" : "(top)"}]
  }
  set slack [get_property $pin slack_max]
  if {![dict exists $unit_worst $unit]} {
    dict set unit_failing $unit 0
    dict set unit_worst $unit [list $slack $pin]
  } elseif {$slack < [lindex [dict get $unit_worst $unit] 0]} {
    dict set unit_worst $unit [list $slack $pin]
  }
  if {$slack < 0} {
    dict incr unit_failing $unit
  }
}
puts $report "WORST_UNITS"
puts $report [format "%-20s %9s %8s %6s  %s -> %s" unit slack_ps failing levels startpoint endpoint]
foreach unit [lsort [dict keys $unit_worst]] {
  set pin [lindex [dict get $unit_worst $unit] 1]
  set path [lindex [find_timing_paths -path_delay max -to $pin -group_path_count 1] 0]
  puts $report [format "%-20s %9.1f %8d %6d  %s -> %s" $unit [get_property $path slack] \
                  [dict get $unit_failing $unit] [logic_levels $path] \
                  [base_name [get_property $path startpoint]] [base_name $pin]]
}
puts $report "END_UNITS"
close $report

report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1
