# =============================================================================
# sweep.tcl : Port budgets of every layout unit in one netlist
# =============================================================================

# Runs in OpenSTA. OPW_NETLIST is a hierarchical netlist, OPW_UNITS the
# layout unit names and OPW_SWEEP_FILE the table to write. Every kept module
# whose name is a layout unit, or starts with one and a $, is linked as top,
# constrained with syn/constraint.sdc and timed at the slow corner.

foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}

set netlist $::env(OPW_NETLIST)
set modules {}
foreach line [split [exec grep -o {^module [^(]*} $netlist] "\n"] {
  set name [string trim [lindex [split $line " "] 1]]
  set unit [lindex [split [string trimleft $name "\\"] "$"] 0]
  if {[lsearch -exact $::env(OPW_UNITS) $unit] >= 0} {
    lappend modules [list $unit [string trimleft $name "\\"]]
  }
}

# =============================================================================
# Path kinds
# =============================================================================

# Flops and RAM macros launch and capture. The macros are the platform's
# fakeram and fakeregfile cells.
proc launch_pins {} {
  set macros [get_cells -hierarchical -filter "ref_name =~ fake*" *]
  set pins [all_registers -clock_pins]
  if {[llength $macros] > 0} {
    foreach pin [get_pins -of_objects $macros -filter "direction == input"] {
      if {[get_property $pin is_clock]} {
        lappend pins $pin
      }
    }
  }
  return $pins
}

proc capture_pins {} {
  set macros [get_cells -hierarchical -filter "ref_name =~ fake*" *]
  set pins [all_registers -data_pins]
  if {[llength $macros] > 0} {
    foreach pin [get_pins -of_objects $macros -filter "direction == input"] {
      if {![get_property $pin is_clock]} {
        lappend pins $pin
      }
    }
  }
  return $pins
}

proc worst {from to} {
  if {[llength $from] == 0 || [llength $to] == 0} {
    return [list "-" "-" "-" 0]
  }
  set ends [find_timing_paths -from $from -to $to -path_delay max -sort_by_slack \
              -group_path_count 1]
  if {[llength $ends] == 0} {
    return [list "-" "-" "-" 0]
  }
  set end [lindex $ends 0]
  return [list [format "%.1f" [get_property $end slack]] \
            [get_full_name [get_property $end startpoint]] \
            [get_full_name [get_property $end endpoint]] [largest_fanout $end]]
}

# Before placement no net is buffered, so a failing path is listed with the
# largest fanout it drives on the way
proc largest_fanout {path_end} {
  set largest 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] ne "output" || [get_property $pin is_port]} {
      continue
    }
    set loads [llength [get_pins -of_objects [get_nets -of_objects $pin] \
                          -filter "direction == input"]]
    set largest [expr {max($largest, $loads)}]
  }
  return $largest
}

# =============================================================================
# Units
# =============================================================================

set out [open $::env(OPW_SWEEP_FILE) w]
puts $out [format "%-26s %-9s %9s %9s %9s %9s  %s" unit cells in2reg reg2out in2out reg2reg \
             instance]
set paths {}

foreach entry [lsort -index 1 $modules] {
  lassign $entry unit module
  read_verilog $netlist
  link_design $module
  read_sdc $::env(OPW_ROOT)/syn/constraint.sdc

  set inputs  [all_inputs -no_clocks]
  set outputs [all_outputs]
  set launch  [launch_pins]
  set capture [capture_pins]
  set instance [lindex [split $module "$"] 1]
  set row [list $unit [llength [get_cells -hierarchical -filter "is_hierarchical == 0" *]]]
  foreach {kind from to} [list in2reg $inputs $capture reg2out $launch $outputs \
                            in2out $inputs $outputs reg2reg $launch $capture] {
    lassign [worst $from $to] slack start end fanout
    lappend row $slack
    if {$slack ne "-" && $slack < 0} {
      lappend paths [format "%-26s %-8s %9s ps  fanout %4d  from %s  to %s" $unit $kind $slack \
                       $fanout $start $end]
    }
  }
  puts $out [format "%-26s %-9s %9s %9s %9s %9s  %s" {*}$row $instance]
  flush $out
}

puts $out ""
puts $out "Failing paths (WC setup, ps)"
foreach line $paths {
  puts $out $line
}
close $out
