# Macros in columns, pin edges facing open rows
#
# The automatic placer packed the return and address memories of the
# difference-memory interface into columns whose pin edges faced another
# macro across a channel of 10 to 20 um, and the router could not bring 210
# pins a macro out of them without violations. Here each macro takes one slot
# of a grid, turned so that its pin edge faces the open part of its slot.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {[$core xMin] / double($dbu)}]
set core_y [expr {[$core yMin] / double($dbu)}]
set core_w [expr {[$core dx] / double($dbu)}]
set core_h [expr {[$core dy] / double($dbu)}]

set macros {}
foreach inst [find_macros] {
  lappend macros [$inst getName]
}
set macros [lsort -dictionary $macros]
set count [llength $macros]
set master [[$block findInst [lindex $macros 0]] getMaster]
set width [expr {[$master getWidth] / double($dbu)}]
set height [expr {[$master getHeight] / double($dbu)}]
foreach name $macros {
  if {[[[$block findInst $name] getMaster] getName] ne [$master getName]} {
    error "macro columns take one macro size, $name is [[[$block findInst $name] getMaster] getName]"
  }
}

# PIN SIDE
# The signal pins of the platform's memories lie along their left edge
set pin_x 0
set pin_count 0
foreach mterm [$master getMTerms] {
  if {[$mterm getSigType] ne "SIGNAL"} { continue }
  foreach mpin [$mterm getMPins] {
    foreach box [$mpin getGeometry] {
      set pin_x [expr {$pin_x + ([$box xMin] + [$box xMax]) / 2.0 / $dbu}]
      incr pin_count
    }
  }
}
if {$pin_x / $pin_count > $width / 2.0} {
  error "macro columns expect the pins of [$master getName] on its left edge"
}

# GRID
# Rows are kept at least 8 um apart for the wires that cross them
set row_gap 8.0
set rows [expr {int(($core_h + $row_gap) / ($height + $row_gap))}]
set columns [expr {($count + $rows - 1) / $rows}]
set slot [expr {$core_w / $columns}]
set row_pitch [expr {($core_h - $rows * $height) / ($rows + 1)}]

# ALIGNMENT
# Positions are worked in nanometres. A pin of the memories is a 24 nm stub
# of M4 on the left edge, with the memory's M4 blockage and power rails from
# 48 nm inside. Where an M5 track crossed the stub or ran 12 nm past it,
# the router dropped vias onto the pins against those shapes and left up to a
# thousand violations at such an edge, so each left edge sits 30 nm past the
# M5 track grid (a 48 nm pitch, offset 12 nm) and the pins escape outward on
# M4. The platform's power grid also runs a pair of M5 straps every 5.4 um,
# centred 0.3 um into the core, tied to the M2 rails by via stacks that wall
# off M4, so each edge is put 100 to 148 nm before a pair, which then runs
# over the memory. The bottom edge sits on the M4 track grid, so that every
# pin lines up with a track.
proc nm {value} { return [expr {round($value * 1000)}] }
set track_pitch 48
set edge_phase 30
set strap_pitch [nm 5.4]
set strap_centre [expr {[$core xMin] * 1000 / $dbu + [nm 0.3]}]
set strap_half_width 60
set strap_clearance 100

puts "macro columns: $count macros in $columns columns of $rows"

set index 0
foreach name $macros {
  set column [expr {$index / $rows}]
  set row [expr {$index % $rows}]
  set target [nm [expr {$core_x + ($column + 1) * $slot - $width - 1.0}]]
  set pair [expr {int(floor(double($target - $strap_centre) / $strap_pitch))}]
  set strap_left [expr {$strap_centre + $pair * $strap_pitch - $strap_half_width}]
  set x [expr {$strap_left - $strap_clearance}]
  set x [expr {$x - (($x - $edge_phase) % $track_pitch + $track_pitch) % $track_pitch}]
  set y [nm [expr {$core_y + $row_pitch + $row * ($height + $row_pitch)}]]
  set y [expr {$y - $y % $track_pitch}]
  place_macro -macro_name $name -location [list [expr {$x / 1000.0}] [expr {$y / 1000.0}]] -orientation R0
  [$block findInst $name] setPlacementStatus FIRM
  incr index
}
