# ============================================================================
# sta.tcl : OpenSTA timing of the synthesized netlists
# ============================================================================

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
set top      $::env(SYN_TOP)
set out_dir  $::env(SYN_OUT)
set netlists $::env(SYN_NETLISTS)
set units    $::env(SYN_INSTS)
set lib_dir  $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set macros   {fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64}
set corners  {slow fast}
if {[info exists ::env(SYN_CORNERS)] && $::env(SYN_CORNERS) ne ""} {
  set corners $::env(SYN_CORNERS)
}

array set corner_tag {
  slow SS
  fast FF
}

# ----------------------------------------------------------------------------
# Libraries and design
# ----------------------------------------------------------------------------
# Cell libraries are read first so that the SDC is taken in their units
# (ps). The macro models exist for one corner only and are used at both.
define_corners {*}$corners
foreach corner $corners {
  set tag $corner_tag($corner)
  foreach lib [list \
      asap7sc7p5t_AO_RVT_${tag}_nldm_211120.lib.gz \
      asap7sc7p5t_INVBUF_RVT_${tag}_nldm_220122.lib.gz \
      asap7sc7p5t_OA_RVT_${tag}_nldm_211120.lib.gz \
      asap7sc7p5t_SIMPLE_RVT_${tag}_nldm_211120.lib.gz \
      asap7sc7p5t_SEQ_RVT_${tag}_nldm_220123.lib] {
    read_liberty -corner $corner $lib_dir/$lib
  }
  # A library name can be read once only, so the second corner reads a copy
  # of each macro model under its own library name
  foreach macro $macros {
    if {$corner eq [lindex $corners 0]} {
      read_liberty -corner $corner $lib_dir/$macro.lib
    } else {
      set copy $out_dir/${macro}_$corner.lib
      set source [open $lib_dir/$macro.lib]
      set text [read $source]
      close $source
      regsub {library\s*\(\s*\w+\s*\)} $text "library (${macro}_$corner)" text
      set sink [open $copy w]
      puts -nonewline $sink $text
      close $sink
      read_liberty -corner $corner $copy
    }
  }
}

foreach netlist $netlists {
  read_verilog $netlist
}
link_design $top
read_sdc syn/constraints.sdc

# The core reset reaches about 128,000 reset pins and the test enables (SE)
# of the clock gates through one net that only layout buffers, so its delay
# here means nothing. Recovery, removal and the test enables are therefore
# left to the layout of each block, which times them from its rst_ni port
# and its own reset synchronizers.
set sta_recovery_removal_checks_enabled 0

set gate_test_enables [get_pins -quiet -hierarchical */SE]
if {[llength $gate_test_enables] > 0} {
  set_false_path -to $gate_test_enables
}

set clock_ports {clk_i pclk_i}

# ----------------------------------------------------------------------------
# Path helpers
# ----------------------------------------------------------------------------
# Pins come from the endpoint back to the clock source. A register is named
# by the net on its output or data pin, because mapped cells carry generated
# names. The launching and capturing cells are not counted as logic levels.
proc net_name {pin} {
  set net [$pin net]
  if {$net eq "NULL" || $net eq ""} {
    return [get_full_name $pin]
  }
  return [get_full_name $net]
}

proc register_outputs {inst} {
  set outputs {}
  set iter [$inst pin_iterator]
  while {[$iter has_next]} {
    set pin [$iter next]
    if {[$pin is_driver]} {
      lappend outputs $pin
    }
  }
  $iter finish
  return $outputs
}

# Data pins of a path from its start point on, with the logic cells between
proc path_pins {path_end} {
  global clock_ports
  set pins [lreverse [[$path_end path] pins]]
  while {[llength $pins] > 1 && [[lindex $pins 0] is_top_level_port] &&
         [lsearch -exact $clock_ports [get_full_name [lindex $pins 0]]] >= 0} {
    set pins [lrange $pins 1 end]
  }
  return $pins
}

proc logic_cells {pins} {
  set first [lindex $pins 0]
  set last [lindex $pins end]
  set skip {}
  foreach pin [list $first $last] {
    if {![$pin is_top_level_port]} {
      lappend skip [get_full_name [$pin instance]]
    }
  }
  set cells {}
  foreach pin $pins {
    if {[$pin is_top_level_port]} {
      continue
    }
    set name [get_full_name [$pin instance]]
    if {[lsearch -exact $skip $name] < 0 && [lsearch -exact $cells $name] < 0} {
      lappend cells $name
    }
  }
  return $cells
}

proc path_summary {path_end} {
  set pins [path_pins $path_end]
  set first [lindex $pins 0]
  set last [lindex $pins end]
  if {[$first is_top_level_port]} {
    set start_name [get_full_name $first]
  } else {
    set start_name [net_name [lindex $pins 1]]
  }
  if {[$last is_top_level_port]} {
    set end_name [get_full_name $last]
  } else {
    set end_name [get_full_name $last]
    set outputs [register_outputs [$last instance]]
    if {[llength $outputs] == 1} {
      set end_name [net_name [lindex $outputs 0]]
    }
  }
  set slack [sta::time_sta_ui [$path_end slack]]
  set levels [llength [logic_cells $pins]]
  return [format "%.1f %d %s -> %s" $slack $levels $start_name $end_name]
}

proc summarize {check corner count handle} {
  set ends [find_timing_paths -path_delay $check -corner $corner \
              -group_path_count $count -endpoint_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    puts $handle "${check}_paths 0"
    return
  }
  set worst [sta::time_sta_ui [[lindex $ends 0] slack]]
  puts $handle [format "%s_wns %.1f" $check $worst]
  foreach path_end $ends {
    puts $handle "${check}_path [path_summary $path_end]"
  }
}

# ----------------------------------------------------------------------------
# Clock gates
# ----------------------------------------------------------------------------
# The enable (ENA) of each integrated clock gate is timed against its clock
# pin by the setup and hold arcs of the cell's Liberty model. Their worst paths
# are summarized in clock_gates_<corner>.txt, apart from the register paths.
proc summarize_gates {corner handle} {
  set enables [get_pins -quiet -hierarchical */ENA]
  puts $handle "clock_gate_enables [llength $enables]"
  if {[llength $enables] == 0} {
    return
  }
  foreach check {max min} {
    set ends [find_timing_paths -to $enables -path_delay $check -corner $corner \
                -group_path_count 3 -endpoint_path_count 1 -sort_by_slack]
    if {[llength $ends] == 0} {
      puts $handle "clock_gate_${check}_paths 0"
      continue
    }
    set worst [sta::time_sta_ui [[lindex $ends 0] slack]]
    puts $handle [format "clock_gate_%s_wns %.1f" $check $worst]
    foreach path_end $ends {
      puts $handle "clock_gate_${check}_path [path_summary $path_end]"
    }
  }
}

# ----------------------------------------------------------------------------
# Unit boundaries
# ----------------------------------------------------------------------------
# Every data output of a unit is followed across the hierarchy to its driving
# cell and its loads. The source delay is the latest arrival at the driver and
# the sink delay is what is left of the period after the source delay and the
# slack, setup time included. A bit meets the boundary rule when either side
# takes at most a tenth of the clock period. Outputs that reach only top-level
# ports are left to the port budgets of the constraint file.
proc pin_time {pin property} {
  set value [get_property $pin $property]
  if {$value eq "INF" || $value eq "-INF" || $value eq ""} {
    return ""
  }
  return $value
}

proc boundary_bit {pin} {
  set driver ""
  set internal_loads 0
  set iter [$pin connected_pin_iterator]
  while {[$iter has_next]} {
    set other [$iter next]
    if {[$other is_top_level_port]} {
      continue
    }
    if {![$other is_leaf]} {
      continue
    }
    if {[$other is_driver]} {
      set driver $other
    } elseif {[$other is_load]} {
      incr internal_loads
    }
  }
  $iter finish
  if {$driver eq "" || $internal_loads == 0} {
    return ""
  }
  set arrival ""
  foreach property {arrival_max_rise arrival_max_fall} {
    set value [pin_time $driver $property]
    if {$value ne "" && ($arrival eq "" || $value > $arrival)} {
      set arrival $value
    }
  }
  set slack [pin_time $driver slack_max]
  if {$arrival eq "" || $slack eq ""} {
    return ""
  }
  return [list $arrival $slack]
}

proc boundary {inst period handle} {
  set limit [expr {$period / 10.0}]
  array unset ports
  foreach pin [get_pins -quiet $inst/*] {
    if {[get_property $pin direction] ne "output"} {
      continue
    }
    regsub {\[.*} [get_name $pin] {} port
    set timing [boundary_bit $pin]
    if {$timing eq ""} {
      continue
    }
    lassign $timing arrival slack
    set sink [expr {$period - $arrival - $slack}]
    set grade [expr {min($arrival, $sink)}]
    if {![info exists ports($port)]} {
      set ports($port) [list 0 -1e9 0 0 1e9]
    }
    lassign $ports($port) bits worst_grade worst_source worst_sink worst_slack
    incr bits
    if {$grade > $worst_grade} {
      set worst_grade $grade
      set worst_source $arrival
      set worst_sink $sink
    }
    set worst_slack [expr {min($worst_slack, $slack)}]
    set ports($port) [list $bits $worst_grade $worst_source $worst_sink $worst_slack]
  }
  foreach port [lsort [array names ports]] {
    lassign $ports($port) bits worst_grade worst_source worst_sink worst_slack
    set verdict [expr {$worst_grade <= $limit ? "within" : "exception"}]
    puts $handle [format "boundary %s %s %d %.1f %.1f %.1f %s" $inst $port $bits \
                    $worst_source $worst_sink $worst_slack $verdict]
  }
}

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
check_setup -verbose > $out_dir/check_setup.txt

foreach corner $corners {
  set report $out_dir/timing_$corner.rpt
  report_checks -path_delay max -corner $corner -group_path_count 5 \
    -fields {fanout cap slew net} -digits 1 > $report
  report_checks -path_delay min -corner $corner -group_path_count 5 -fields {net} \
    -digits 1 >> $report

  set handle [open $out_dir/timing_$corner.txt w]
  puts $handle "corner $corner"
  summarize max $corner 10 $handle
  summarize min $corner 10 $handle
  close $handle

  # Kept apart from timing_<corner>.txt, whose lines syn/summary.py parses
  set handle [open $out_dir/clock_gates_$corner.txt w]
  puts $handle "corner $corner"
  summarize_gates $corner $handle
  close $handle

  set enables [get_pins -quiet -hierarchical */ENA]
  if {[llength $enables] > 0} {
    report_checks -to $enables -path_delay max -corner $corner -digits 1 >> $report
    report_checks -to $enables -path_delay min -corner $corner -digits 1 >> $report
  }
}

if {[llength $units] > 0} {
  set period [get_property [get_clocks clk_i] period]
  set handle [open $out_dir/boundary.txt w]
  foreach inst $units {
    boundary $inst $period $handle
  }
  close $handle
}
