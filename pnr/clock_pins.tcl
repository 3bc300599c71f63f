# Clock and reset pins at the middle of the top edge
#
# The pin placer put the clock of the larger units near a corner, so the
# tree reached the far registers 100 ps later than from the middle of an
# edge, and every unit input then needed that much more delay for hold. The
# reset fans out as widely and sits beside the clock. Both take M5, the
# platform's layer for pins on the top and bottom edges.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set pitch [expr {48 * $dbu / 1000}]
set offset [expr {12 * $dbu / 1000}]
set middle [expr {([$die xMin] + [$die xMax]) / 2}]
set track [expr {$offset + $pitch * round(double($middle - $offset) / $pitch)}]
set top [expr {[$die yMax] / double($dbu)}]
foreach {name shift} {clk_i 0 rst_ni 2} {
  set x [expr {($track + $shift * $pitch) / double($dbu)}]
  place_pin -pin_name $name -layer M5 -location [list $x $top] \
    -pin_size {0.024 0.084} -force_to_die_boundary
}
