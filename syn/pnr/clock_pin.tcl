# ============================================================================
# clock_pin.tcl : clock port alone on the bottom edge
# ============================================================================

# Clock tree synthesis gives the clock port net a rule of double spacing. With
# ports on every track that pin breaks the rule against its fixed neighbours,
# which the router cleared late or not at all, so the pin is given a stretch of
# edge of its own.
set clock_port  clk_i
set clock_layer M5
set reserve_um  0.5

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set die   [$block getDieArea]
set layer [[ord::get_db_tech] findLayer $clock_layer]

# Pin shape of the pin placer
set width_um  [expr {[$layer getWidth] / double($dbu)}]
set length_um [expr {ceil([$layer getArea] / $width_um * 1000.0) / 1000.0}]

# Track nearest the middle of the edge
set middle [expr {([$die xMin] + [$die xMax]) / 2}]
set track  [$die xMin]
foreach x [[$block findTrackGrid $layer] getGridX] {
  if {abs($x - $middle) < abs($track - $middle)} {
    set track $x
  }
}
set x_um [expr {$track / double($dbu)}]
set y_um [expr {[$die yMin] / double($dbu) + $length_um / 2}]

place_pin -pin_name $clock_port \
  -layer $clock_layer \
  -location [list $x_um $y_um] \
  -pin_size [list $width_um $length_um] \
  -force_to_die_boundary

# The flow passes PLACE_PINS_ARGS to place_pins after this hook, so the stretch
# is excluded there for every other port, on both layers of the edge.
set low  [format %.3f [expr {$x_um - $reserve_um}]]
set high [format %.3f [expr {$x_um + $reserve_um}]]
set ::env(PLACE_PINS_ARGS) [concat $::env(PLACE_PINS_ARGS) -exclude bottom:$low-$high]
