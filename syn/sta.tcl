# ============================================================================
# sta.tcl : OpenSTA timing of the synthesized netlist
# ============================================================================

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
set top      $::env(SYN_TOP)
set out_dir  $::env(SYN_OUT)
set corner   $::env(SYN_CORNER)
set lib_dir  $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set macros   {fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64}

array set corner_tag {
  slow SS
  fast FF
}
set tag $corner_tag($corner)

set cell_libs [list \
  asap7sc7p5t_AO_RVT_${tag}_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_${tag}_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_${tag}_nldm_211120.lib.gz \
  asap7sc7p5t_SIMPLE_RVT_${tag}_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_${tag}_nldm_220123.lib]

# ----------------------------------------------------------------------------
# Libraries and design
# ----------------------------------------------------------------------------
# Cell libraries are read first so that the SDC is taken in their units
# (ps). The macro models exist for one corner only and are used at both.
foreach lib $cell_libs {
  read_liberty $lib_dir/$lib
}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

read_verilog $out_dir/netlist.v
link_design $top
read_sdc syn/constraints.sdc

# Asynchronous reset pins are left untimed until the reset trees are
# buffered in layout, so only data pins are checked here.
set sta_recovery_removal_checks_enabled 0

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

proc path_summary {path_end} {
  global clock_ports
  set pins [lreverse [[$path_end path] pins]]
  while {[llength $pins] > 1 && [[lindex $pins 0] is_top_level_port] &&
         [lsearch -exact $clock_ports [get_full_name [lindex $pins 0]]] >= 0} {
    set pins [lrange $pins 1 end]
  }

  set first [lindex $pins 0]
  set last [lindex $pins end]
  set start_inst ""
  set end_inst ""
  if {[$first is_top_level_port]} {
    set start_name [get_full_name $first]
  } else {
    set start_inst [get_full_name [$first instance]]
    set start_name [net_name [lindex $pins 1]]
  }
  if {[$last is_top_level_port]} {
    set end_name [get_full_name $last]
  } else {
    set end_inst [get_full_name [$last instance]]
    set end_name [get_full_name $last]
    set outputs [register_outputs [$last instance]]
    if {[llength $outputs] == 1} {
      set end_name [net_name [lindex $outputs 0]]
    }
  }

  set seen {}
  foreach pin $pins {
    if {[$pin is_top_level_port]} {
      continue
    }
    set name [get_full_name [$pin instance]]
    if {$name ne $start_inst && $name ne $end_inst &&
        [lsearch -exact $seen $name] < 0} {
      lappend seen $name
    }
  }
  set slack [sta::time_sta_ui [$path_end slack]]
  return [format "%.1f %d %s -> %s" $slack [llength $seen] $start_name $end_name]
}

proc summarize {check count handle} {
  set ends [find_timing_paths -path_delay $check -group_path_count $count \
              -endpoint_path_count 1 -sort_by_slack]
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
# Reports
# ----------------------------------------------------------------------------
set report $out_dir/timing_$corner.rpt
set summary $out_dir/timing_$corner.txt

report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew net} \
  -digits 1 > $report
report_checks -path_delay min -group_path_count 5 -fields {net} -digits 1 >> $report
report_tns -digits 1 >> $report
report_wns -digits 1 >> $report
check_setup -verbose > $out_dir/check_setup_$corner.txt

set handle [open $summary w]
puts $handle "corner $corner"
summarize max 10 $handle
summarize min 10 $handle
close $handle
