# Sign-off figures of a routed block at the slow and the fast corner: slack, port constraints,
# routing, cell counts. Run by make pnr through the flow's run target after its finish step;
# flow/check_pnr.py judges the report. A missing input stops the script, so no report is left.

proc usher_fail {message} {
  puts "ERROR usher_pnr_report: $message"
  exit 1
}

foreach name {SLOW_LIB_FILES FAST_LIB_FILES RESULTS_DIR REPORTS_DIR DESIGN_NAME} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    usher_fail "flow variable $name is not set"
  }
}
set report_file $::env(REPORTS_DIR)/usher_pnr_report.txt
file delete -force $report_file
set netlist $::env(RESULTS_DIR)/6_final.odb
set sdc $::env(RESULTS_DIR)/6_final.sdc
set spef $::env(RESULTS_DIR)/6_final.spef
set corners {slow fast}
foreach file [concat $::env(SLOW_LIB_FILES) $::env(FAST_LIB_FILES) [list $netlist $sdc $spef]] {
  if {![file readable $file]} {
    usher_fail "cannot read $file"
  }
}

# Both corners see the same extracted parasitics (the platform has one extraction corner);
# the clock is propagated through the routed clock tree and clock gates.
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $netlist
read_sdc $sdc
read_spef $spef
set_propagated_clock [all_clocks]

set lines {}
proc report_line {key value} {
  upvar 1 lines lines
  lappend lines [format "%-28s %s" $key $value]
}

report_line design $::env(DESIGN_NAME)
report_line clock_period_ns [format %.3f [get_property [get_clocks clk] period]]
report_line check_setup [expr {[check_setup -verbose] ? "clean" : "issues"}]

# A port counts as constrained when at least one timed path starts (input) or ends (output)
# at it, which needs its set_input_delay or set_output_delay. An output tied to a constant
# cell (a channel number bit above CHANNELS) has no path and is listed as constant.
set block [ord::get_db_block]
proc port_is_tied {block name} {
  set net [[$block findBTerm $name] getNet]
  foreach iterm [$net getITerms] {
    if {[string match {sg13g2_tie*} [[[$iterm getInst] getMaster] getName]]} {
      return 1
    }
  }
  return 0
}
set unconstrained {}
set constant {}
foreach port [all_inputs -no_clocks] {
  if {[llength [find_timing_paths -from $port -path_delay max]] == 0} {
    lappend unconstrained [get_full_name $port]
  }
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  if {[llength [find_timing_paths -to $port -path_delay max]] > 0} {
    continue
  } elseif {[port_is_tied $block $name]} {
    lappend constant $name
  } else {
    lappend unconstrained $name
  }
}
report_line ports_in [llength [all_inputs -no_clocks]]
report_line ports_out [llength [all_outputs]]
report_line ports_constant "[llength $constant] [join $constant]"
report_line ports_unconstrained "[llength $unconstrained] [join $unconstrained]"

# Worst slack, failing endpoints and the worst path's ends, per corner and check.
foreach corner $corners {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -corner $corner -path_delay $delay -sort_by_slack \
      -group_path_count 1]
    if {[llength $paths] == 0} {
      usher_fail "no $check path at the $corner corner"
    }
    set path [lindex $paths 0]
    set slack [get_property $path slack]
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    set failing [llength [find_timing_paths -corner $corner -path_delay $delay -slack_max 0 \
      -group_path_count 100000 -endpoint_path_count 1]]
    report_line ${check}_ws_ns_$corner [format %.3f $slack]
    report_line ${check}_failing_$corner $failing
    report_line ${check}_path_$corner "$start -> $end"
  }
}
# Hold at the ports on their own: the paths from the inputs (minimum input delay) and to the
# outputs (minimum output delay), so that the sign-off shows they are timed and met.
foreach corner $corners {
  foreach {side ports} [list in [all_inputs -no_clocks] out [all_outputs]] {
    if {$side eq "in"} {
      set paths [find_timing_paths -from $ports -corner $corner -path_delay min -sort_by_slack \
        -group_path_count 1]
    } else {
      set paths [find_timing_paths -to $ports -corner $corner -path_delay min -sort_by_slack \
        -group_path_count 1]
    }
    if {[llength $paths] == 0} {
      usher_fail "no hold path at the $side ports at the $corner corner"
    }
    set path [lindex $paths 0]
    report_line port_hold_${side}_ws_ns_$corner [format %.3f [get_property $path slack]]
    report_line port_hold_${side}_path_$corner \
      "[get_full_name [get_property $path startpoint]] -> [get_full_name [get_property $path endpoint]]"
  }
}
report_line max_slew_violations [sta::max_slew_violation_count]
report_line max_cap_violations [sta::max_capacitance_violation_count]

# Routing: every signal net with two or more pins has wires.
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
report_line signal_nets $signal_nets
report_line unrouted_nets $unrouted

# Cells: logic cells, SRAM macros and clock gates; fill, decap and tap cells are physical only.
set dbu [$block getDbUnitsPerMicron]
set cells 0
set srams 0
set gates 0
set physical 0
set cell_area 0.0
set sram_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isFiller] || [string match {sg13g2_fill_*} $name] \
    || [string match {sg13g2_decap_*} $name] || [$master getType] eq "CORE_WELLTAP"} {
    incr physical
  } elseif {[$master isBlock]} {
    incr srams
    set sram_area [expr {$sram_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
    if {[string match {sg13g2_lgcp_*} $name]} {
      incr gates
    }
  }
}
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]
report_line cells $cells
report_line physical_cells $physical
report_line flops [llength [all_registers -edge_triggered -cells]]
report_line clock_gates $gates
report_line srams $srams
report_line cell_area_um2 [format %.0f $cell_area]
report_line sram_area_um2 [format %.0f $sram_area]
report_line die_area_um2 [format %.0f $die_area]

set out [open $report_file w]
puts $out "usher pnr report (6_final.odb with 6_final.spef, propagated clocks)"
foreach line $lines {
  puts $out $line
  puts $line
}
close $out
set paths_file $::env(REPORTS_DIR)/usher_pnr_paths.txt
file delete -force $paths_file
foreach corner $corners {
  foreach delay {max min} {
    report_checks -corner $corner -path_delay $delay -fields {fanout cap slew} -digits 3 \
      >> $paths_file
  }
}
puts "Report: $report_file"
