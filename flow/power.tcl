# Power acceptance of the routed usher_demod (requirements, use case 4): OpenSTA report_power
# at the typical corner with the activity of two netlist simulations of equal length at the
# same multiplexer load, all eight channels enabled and one of eight. Run by make power
# through the flow's run target; USHER_POWER_RUNS lists "name vcd_file" pairs (eight first),
# USHER_POWER_SCOPE the netlist's VCD scope. Fails on a missing input, a pin without VCD
# activity (antenna diodes excepted, see below), runs that annotate different pin counts, an
# unread report line or a ratio above the limit.

proc usher_fail {message} {
  puts "ERROR usher_power: $message"
  exit 1
}

# The requirement: one of eight channels at most 40 % of the all-enabled power.
set ratio_limit 0.40

foreach name {TYP_LIB_FILES RESULTS_DIR REPORTS_DIR USHER_POWER_RUNS USHER_POWER_SCOPE} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    usher_fail "variable $name is not set"
  }
}
set runs $::env(USHER_POWER_RUNS)
set netlist $::env(RESULTS_DIR)/6_final.odb
set sdc $::env(RESULTS_DIR)/6_final.sdc
set spef $::env(RESULTS_DIR)/6_final.spef
if {[llength $runs] != 4} {
  usher_fail "USHER_POWER_RUNS needs two name and VCD pairs: $runs"
}
foreach file [concat $::env(TYP_LIB_FILES) [list $netlist $sdc $spef] \
  [lindex $runs 1] [lindex $runs 3]] {
  if {![file readable $file]} {
    usher_fail "cannot read $file"
  }
}
set report_file $::env(REPORTS_DIR)/usher_power_report.txt
file delete -force $report_file

# Typical corner (1.2 V, 25 C) for standard cells and the SRAM macro; routed parasitics.
foreach lib $::env(TYP_LIB_FILES) {
  read_liberty $lib
}
read_db $netlist
read_sdc $sdc
read_spef $spef
set_propagated_clock [all_clocks]

# Where the power goes: by cell kind (clock-tree buffers, clock gates, flops, SRAM, other
# logic) and by unit (instance name up to its first '.', or the pipeline stage of a p<n>_
# bank; "logic" for the flattened gates that kept no name), and the 15 largest instances.
proc cell_kind {name master} {
  if {[string match {RM_IHPSG13_*} $master]} {
    return sram
  } elseif {[string match {sg13g2_lgcp_*} $master]} {
    return clock_gate
  } elseif {[regexp {^(clkbuf|clkload|delaybuf)} $name]} {
    return clock_tree
  } elseif {[regexp {^sg13g2_(dfr|dfrbp|sdf|dll|dlh)} $master]} {
    return flop
  }
  return logic
}
proc cell_unit {name} {
  if {[regexp {^([^.]+)\.} $name -> unit]} {
    return $unit
  } elseif {[regexp {^(p[0-9]+)_} $name -> stage]} {
    return $stage
  } elseif {[regexp {^_[0-9]+_$} $name]} {
    return logic
  }
  return other
}
proc report_breakdown {out} {
  set scene [sta::cmd_scene]
  set all {}
  foreach inst [get_cells *] {
    set name [get_full_name $inst]
    set master [get_property [get_lib_cells -of_objects $inst] name]
    set watts [lindex [sta::instance_power $inst $scene] 3]
    lappend all [list $watts $name]
    foreach {table key} [list kind [cell_kind $name $master] unit [cell_unit $name]] {
      set sums($table,$key) [expr {[info exists sums($table,$key)] ? \
        $sums($table,$key) + $watts : $watts}]
    }
  }
  foreach table {kind unit} {
    set rows {}
    foreach entry [array names sums $table,*] {
      lappend rows [list $sums($entry) [lindex [split $entry ,] 1]]
    }
    puts $out "  by $table (mW):"
    foreach row [lrange [lsort -real -decreasing -index 0 $rows] 0 19] {
      puts $out [format "    %-24s %9.4f" [lindex $row 1] [expr {[lindex $row 0] * 1e3}]]
    }
  }
  puts $out "  largest instances (mW):"
  foreach row [lrange [lsort -real -decreasing -index 0 $all] 0 14] {
    puts $out [format "    %9.4f  %s" [expr {[lindex $row 0] * 1e3}] [lindex $row 1]]
  }
}

# sta::design_power lists internal, switching, leakage and total power of these groups.
set groups {total sequential combinational clock macro pad}
set out [open $report_file w]
puts $out "usher power report (6_final.odb with 6_final.spef, typical corner, VCD activity)"
foreach {name vcd} $runs {
  sta::redirect_string_begin
  read_vcd -scope $::env(USHER_POWER_SCOPE) $vcd
  set read_log [sta::redirect_string_end]
  if {![regexp {Annotated ([0-9]+) pin activities} $read_log -> annotated] || $annotated == 0} {
    usher_fail "no pin activity annotated from $vcd: $read_log"
  }
  if {[info exists first_annotated] && $annotated != $first_annotated} {
    usher_fail "run $name annotates $annotated pins, the first run $first_annotated"
  }
  set first_annotated $annotated
  set values [sta::design_power [sta::cmd_scene]]
  if {[llength $values] != 4 * [llength $groups]} {
    usher_fail "design_power returned [llength $values] values"
  }
  foreach group $groups {
    set power($name,$group) [lrange $values 0 3]
    set values [lrange $values 4 end]
  }
  set total($name) [lindex $power($name,total) 3]
  if {!($total($name) > 0)} {
    usher_fail "total power of run $name is $total($name)"
  }
  puts $out ""
  puts $out "run $name: [file tail $vcd], $annotated pins annotated"
  puts $out [format "  %-14s %11s %11s %11s %11s" group internal_mW switching_mW leakage_mW \
    total_mW]
  foreach group $groups {
    puts $out [format "  %-14s %11.4f %11.4f %11.4f %11.4f" $group \
      {*}[lmap value $power($name,$group) {expr {$value * 1e3}}]]
  }
  report_breakdown $out
  sta::redirect_string_begin
  report_power
  puts $out [sta::redirect_string_end]
  # Every pin must take its activity from the VCD, none from default activities. The one
  # exception is the router's antenna diodes: the database has them, the simulated netlist
  # (6_final.v) leaves them out as physical-only cells, and their input takes the activity
  # of its net's driver.
  sta::redirect_string_begin
  report_activity_annotation -report_unannotated
  set annotation [sta::redirect_string_end]
  if {![regexp {unannotated +([0-9]+)} $annotation -> unannotated]} {
    usher_fail "no unannotated count in report_activity_annotation: $annotation"
  }
  set listing 0
  set pins {}
  foreach line [split $annotation \n] {
    if {[string trim $line] eq "Unannotated pins:"} {
      set listing 1
    } elseif {$listing && [regexp {^ +(\S+)$} $line -> pin]} {
      lappend pins $pin
    }
  }
  if {[llength $pins] != $unannotated} {
    usher_fail "run $name: $unannotated unannotated pins, [llength $pins] listed: $annotation"
  }
  set diode_pins 0
  set missing {}
  foreach pin $pins {
    set inst [[ord::get_db_block] findInst [string range $pin 0 [string last / $pin]-1]]
    if {$inst ne "NULL" && $inst ne "" && [[$inst getMaster] getType] eq "CORE_ANTENNACELL"} {
      incr diode_pins
    } else {
      lappend missing $pin
    }
  }
  puts $out "  pins without VCD activity: $unannotated, of them antenna diode inputs: $diode_pins"
  if {[llength $missing] != 0} {
    usher_fail "run $name: [llength $missing] pins without VCD activity: [lrange $missing 0 19]"
  }
  puts [format "FIGURE power_mw run=%s total=%.4f clock=%.4f sequential=%.4f\
    combinational=%.4f macro=%.4f leakage=%.4f pins_vcd=%d diode_pins=%d" $name \
    [expr {$total($name) * 1e3}] \
    [expr {[lindex $power($name,clock) 3] * 1e3}] \
    [expr {[lindex $power($name,sequential) 3] * 1e3}] \
    [expr {[lindex $power($name,combinational) 3] * 1e3}] \
    [expr {[lindex $power($name,macro) 3] * 1e3}] \
    [expr {[lindex $power($name,total) 2] * 1e3}] $annotated $diode_pins]
}
set eight [lindex $runs 0]
set one [lindex $runs 2]
set ratio [expr {$total($one) / $total($eight)}]
set verdict [expr {$ratio <= $ratio_limit ? "PASS" : "FAIL"}]
set line [format "%s power: run %s %.4f mW, run %s %.4f mW, ratio %.3f (limit %.2f)" $verdict \
  $one [expr {$total($one) * 1e3}] $eight [expr {$total($eight) * 1e3}] $ratio $ratio_limit]
puts $out ""
puts $out $line
close $out
puts [format "FIGURE power_ratio one=%s eight=%s ratio=%.4f limit=%.2f" $one $eight $ratio \
  $ratio_limit]
puts $line
puts "Report: $report_file"
if {$verdict ne "PASS"} {
  exit 1
}
