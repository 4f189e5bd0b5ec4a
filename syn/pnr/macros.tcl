# Register file macros in one array at the middle of the core
#
# Left to the macro placer, the macros of sme_xts went to the die edges, 100 um
# and more apart, and their clock pins were reached over long wires. The
# wires made the macro clock late at the fast corner, where the flop tree's
# buffers speed up and the wires do not, so every write data pin failed hold
# by up to 59 ps, more than hold repair could mend. In one array the macro
# clock tree is short and built of buffers like the flop tree.
set block [ord::get_db_block]
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
if {[llength $macros]} {
  set macros [lsort -dictionary -index 0 $macros]
  set dbu [$block getDbUnitsPerMicron]

  # Every pin of the platform's register files is on its left edge, so each
  # column has a routing channel on that side
  set channel 12.0
  set gap 4.0
  set width 0.0
  set height 0.0
  foreach macro $macros {
    set master [[lindex $macro 1] getMaster]
    set width [expr {max($width, double([$master getWidth]) / $dbu)}]
    set height [expr {max($height, double([$master getHeight]) / $dbu)}]
  }
  set pitch_x [expr {$width + $channel}]
  set pitch_y [expr {$height + $gap}]
  set count [llength $macros]
  set columns [expr {int(ceil(sqrt($count * $pitch_y / $pitch_x)))}]
  set rows [expr {int(ceil(double($count) / $columns))}]

  set core [$block getCoreArea]
  set center_x [expr {([$core xMin] + [$core xMax]) / 2.0 / $dbu}]
  set center_y [expr {([$core yMin] + [$core yMax]) / 2.0 / $dbu}]
  set origin_x [expr {$center_x - ($columns * $pitch_x - $channel) / 2.0 + $channel / 2.0}]
  set origin_y [expr {$center_y - ($rows * $pitch_y - $gap) / 2.0}]
  if {$origin_x < [$core xMin] / double($dbu) || $origin_y < [$core yMin] / double($dbu)} {
    error "macro array of $columns by $rows does not fit the core"
  }

  set index 0
  foreach macro $macros {
    set x [expr {$origin_x + ($index % $columns) * $pitch_x}]
    set y [expr {$origin_y + ($index / $columns) * $pitch_y}]
    place_macro -macro_name [lindex $macro 0] -location [list $x $y] -orientation R0
    incr index
  }
  puts "macro array: $count macros in $columns columns and $rows rows"
}
