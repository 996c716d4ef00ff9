# =============================================================================
# report.tcl : Cells, area and worst paths of one flow result
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

if {$::env(OPW_STAGE) eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
} else {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
}

set out [open $::env(OPW_REPORT_FILE) w]
puts $out "design  $::env(DESIGN_NAME) ($::env(OPW_CFG) configuration, $::env(OPW_STAGE))"

# =============================================================================
# Cells and area
# =============================================================================

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  switch -glob -- [$master getType] {
    BLOCK* {
      incr macros
      set macro_area [expr {$macro_area + $area}]
    }
    CORE_SPACER - CORE_WELLTAP - CORE_ANTENNACELL - ENDCAP* {}
    default {
      incr cells
      set cell_area [expr {$cell_area + $area}]
    }
  }
}

puts $out [format "cells   %d standard cells, %.1f um2" $cells $cell_area]
puts $out [format "macros  %d macros, %.1f um2" $macros $macro_area]

set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
puts $out [format "util    %.1f percent of a %.1f um2 core" \
             [expr {100.0 * ($cell_area + $macro_area) / $core_area}] $core_area]

# Router DRC count from the detailed router's own report
if {$::env(OPW_STAGE) eq "final"} {
  set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
  if {[file exists $drc_file]} {
    set violations 0
    set drc [open $drc_file]
    foreach line [split [read $drc] "\n"] {
      if {[string match "*violation type*" $line]} {
        incr violations
      }
    }
    close $drc
    puts $out [format "drc     %d router violations" $violations]
  } else {
    puts $out "drc     no router report"
  }
}

# =============================================================================
# Timing per corner
# =============================================================================

# Logic depth counts the cell outputs along the path after the launch point
proc path_depth {path_end} {
  set depth 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] eq "output" && ![get_property $pin is_port]} {
      incr depth
    }
  }
  if {[get_property [get_property $path_end startpoint] is_port]} {
    return $depth
  }
  return [expr {$depth - 1}]
}

proc report_corners {out label} {
  foreach name $::env(CORNERS) {
    foreach {kind delay} {setup max hold min} {
      set ends [find_timing_paths -path_delay $delay -corner $name -group_path_count 1 \
                  -sort_by_slack]
      if {[llength $ends] == 0} {
        puts $out [format "%-6s %-3s %-5s no constrained path" $label $name $kind]
        continue
      }
      set worst [lindex $ends 0]
      puts $out [format "%-6s %-3s %-5s slack %8.1f ps  depth %3d  from %s  to %s" $label \
                   $name $kind [get_property $worst slack] [path_depth $worst] \
                   [get_full_name [get_property $worst startpoint]] \
                   [get_full_name [get_property $worst endpoint]]]
    }
  }
}

report_corners $out $::env(OPW_STAGE)

# Full worst setup path at the slow corner
close $out
report_checks -path_delay max -corner WC -fields {fanout} -digits 1 \
  >> $::env(OPW_REPORT_FILE)
report_tns -digits 1 >> $::env(OPW_REPORT_FILE)
