# ============================================================================
# macro_columns.tcl : RAM macros stacked by data column
# ============================================================================

# Every bank of one data column goes into one stack, lowest bank at the
# bottom, so a data bit reaches all of its macro pins in one channel. Stack 0
# stands alone at the left edge and the others pair up back to back, with the
# pins of every stack facing a standard-cell channel. The macros are fixed
# here, so the RTL macro placer finds none left to place.

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_w  [expr {double([$core dx]) / $dbu}]
set core_h  [expr {double([$core dy]) / $dbu}]

lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set gap_x [expr {2.0 * $halo_x}]
set gap_y [expr {2.0 * $halo_y}]

# ----------------------------------------------------------------------------
# Macros by column and bank
# ----------------------------------------------------------------------------
set columns {}
set max_w   0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_bank\\?\[(\d+)\\?\]\.g_column\\?\[(\d+)\\?\]} $name -> bank column]} {
    error "macro $name names no bank and column"
  }
  dict lappend columns $column [list $bank $name [expr {double([$master getHeight]) / $dbu}]]
  set max_w [expr {max($max_w, double([$master getWidth]) / $dbu)}]
}

set count [dict size $columns]
if {$count == 0} {
  error "no macros to place"
}

# ----------------------------------------------------------------------------
# Stacks and channels
# ----------------------------------------------------------------------------
# A channel lies left of every odd stack, and right of the last one when the
# count is odd.
set pairs    [expr {($count - 1) / 2}]
set channels [expr {$count / 2 + $count % 2}]
set channel  [expr {($core_w - $count * $max_w - $pairs * $gap_x) / $channels}]
if {$channel < 2.0 * $gap_x} {
  error "macro stacks leave channels of $channel um"
}

set x $core_lx
set i 0
foreach column [lsort -integer [dict keys $columns]] {
  # Fakeram pins lie on the left edge of the master, so MY turns them right.
  if {$i % 2 == 0} {
    set orientation MY
  } else {
    set orientation R0
    set x [expr {$x + $channel}]
  }

  set y $core_ly
  foreach macro [lsort -integer -index 0 [dict get $columns $column]] {
    lassign $macro bank name height
    if {$y + $height > $core_ly + $core_h} {
      error "column $column does not fit the core height"
    }
    place_macro -macro_name $name -location [list $x $y] -orientation $orientation
    set y [expr {$y + $height + $gap_y}]
  }

  set x [expr {$x + $max_w + ($i % 2 == 1 ? $gap_x : 0.0)}]
  incr i
}
