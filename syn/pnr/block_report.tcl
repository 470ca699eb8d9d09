# ============================================================================
# block_report.tcl : per-corner slack and routing totals
# ============================================================================

set report_file $::env(REPORTS_DIR)/6_block.rpt
set handle [open $report_file w]
set block [ord::get_db_block]

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set cell_area 0
set macro_area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  set area [expr {[$master getWidth] * [$master getHeight]}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}

set dbu [expr {double([$block getDbUnitsPerMicron])}]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy]}]

puts $handle [format "cells        %d" $cells]
puts $handle [format "macros       %d" $macros]
puts $handle [format "cell_area    %.1f" [expr {$cell_area / $dbu / $dbu}]]
puts $handle [format "macro_area   %.1f" [expr {$macro_area / $dbu / $dbu}]]
puts $handle [format "core_area    %.1f" [expr {$core_area / $dbu / $dbu}]]
puts $handle [format "utilization  %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
# A net with fewer than two pins needs no route and is not counted.
set nets 0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts $handle [format "nets         %d" $nets]
puts $handle [format "routed_nets  %d" $routed]

# ----------------------------------------------------------------------------
# Worst slack per corner, ps
# ----------------------------------------------------------------------------
# Setup and hold are the worst of every check of their kind, recovery and
# removal included. Recovery and removal are also given alone, with the
# number of pins checked. Asynchronous set and reset pins that no tie cell
# drives are counted from the netlist, so that a block whose reset pins go
# unchecked can be told from a block without any.
if {!$::sta_recovery_removal_checks_enabled} {
  error "recovery and removal checks are off in the final report"
}

set async_pins 0
foreach inst [$block getInsts] {
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getName] ni {RESETN SETN RESET SET}} {
      continue
    }
    set net [$iterm getNet]
    if {$net eq "NULL"} {
      continue
    }
    set tied 0
    foreach other [$net getITerms] {
      if {[string match TIE* [[[$other getInst] getMaster] getName]]} {
        set tied 1
      }
    }
    if {!$tied} {
      incr async_pins
    }
  }
}
puts $handle [format "async_pins   %d" $async_pins]

proc reset_checks {corner check} {
  set ends [find_timing_paths -path_group asynchronous -path_delay $check \
              -corner $corner -group_path_count 1000000 -endpoint_path_count 1 \
              -sort_by_slack]
  set role [expr {$check eq "max" ? "recovery" : "removal"}]
  set count 0
  set worst ""
  foreach path_end $ends {
    if {[$path_end check_role] ne $role} {
      continue
    }
    incr count
    set slack [sta::time_sta_ui [$path_end slack]]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  return [list $count $worst]
}

foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  set setup [expr {1e12 * [sta::worst_slack_scene $scene max]}]
  set hold  [expr {1e12 * [sta::worst_slack_scene $scene min]}]
  puts $handle [format "setup_%s     %.1f" $corner $setup]
  puts $handle [format "hold_%s      %.1f" $corner $hold]
  foreach check {max min} name {recovery removal} {
    lassign [reset_checks $corner $check] count worst
    puts $handle [format "%s_pins_%s  %d" $name $corner $count]
    if {$count > 0} {
      puts $handle [format "%s_%s  %.1f" $name $corner $worst]
    }
  }
}

close $handle
