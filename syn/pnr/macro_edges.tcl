# ============================================================================
# macro_edges.tcl : macros on the left and right die edges
# ============================================================================

# Macros that share an address net form one RAM, and every RAM is stacked
# whole on the left or the right edge of the core, with its pin edge facing
# the standard cells. The stacks are fixed here, so the RTL macro placer finds
# no macro left to place. The channel in front of the pin edges is cut out of
# the rows by the tapcell halo (MACRO_ROWS_HALO_X), not by this script.

set block   [ord::get_db_block]
set dbu     [$block getDbUnitsPerMicron]
set core    [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_h  [expr {double([$core dy]) / $dbu}]

lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set gap_y [expr {2.0 * $halo_y}]

# ----------------------------------------------------------------------------
# RAMs, grouped by address net
# ----------------------------------------------------------------------------
set rams [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }

  # The placement below turns the left edge of the master to the core, so
  # every signal pin must lie on that edge.
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    if {[[$mterm getBBox] xMin] != 0} {
      error "[$master getName] has pin [$mterm getName] off its left edge"
    }
  }

  set address [$inst findITerm addr_in\[0\]]
  if {$address eq "NULL" || [$address getNet] eq "NULL"} {
    set key [$inst getName]
  } else {
    set key [[$address getNet] getName]
  }
  dict lappend rams $key [list [$inst getName] \
    [expr {double([$master getWidth]) / $dbu}] \
    [expr {double([$master getHeight]) / $dbu}]]
}

set ram_list {}
dict for {key macros} $rams {
  set height 0.0
  foreach macro $macros {
    set height [expr {$height + [lindex $macro 2] + $gap_y}]
  }
  lappend ram_list [list $key $height [lsort -index 0 $macros]]
}
set ram_list [lsort -real -decreasing -index 1 [lsort -index 0 $ram_list]]

# ----------------------------------------------------------------------------
# Two edge stacks, tallest RAM first onto the lower stack
# ----------------------------------------------------------------------------
set stack_h   {0.0 0.0}
set stack_set {{} {}}
foreach ram $ram_list {
  set side [expr {[lindex $stack_h 1] < [lindex $stack_h 0] ? 1 : 0}]
  lset stack_h $side [expr {[lindex $stack_h $side] + [lindex $ram 1]}]
  lset stack_set $side [concat [lindex $stack_set $side] [lindex $ram 2]]
}

foreach side {0 1} {
  set height [expr {[lindex $stack_h $side] - $gap_y}]
  if {$height > $core_h} {
    error "edge stack $side is $height um high in a core of $core_h um"
  }
}

# ----------------------------------------------------------------------------
# Placement, each stack centred on its edge
# ----------------------------------------------------------------------------
# Fakeram pins lie on the left edge of the master, so the left stack is
# mirrored (MY) to turn them right.
foreach side {0 1} {
  set y [expr {$core_ly + ($core_h - [lindex $stack_h $side] + $gap_y) / 2.0}]
  foreach macro [lindex $stack_set $side] {
    lassign $macro name width height
    if {$side == 0} {
      set x $core_lx
      set orientation MY
    } else {
      set x [expr {$core_ux - $width}]
      set orientation R0
    }
    place_macro -macro_name $name -location [list $x $y] -orientation $orientation
    set y [expr {$y + $height + $gap_y}]
  }
}
