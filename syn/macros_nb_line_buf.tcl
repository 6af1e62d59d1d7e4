# Macro placement of nb_line_buf (MACRO_PLACEMENT_TCL)

# The write mux of each array takes the same bit of every writer, and the
# read mux of each reader the same bit of every array, so the unit is a
# crossbar sliced by bit. The macros therefore stand in three rows, one per
# array, and each macro sits in the column of its own bits, so a bit's
# writers, macros and readers share one vertical band of the die. Every pin
# of a fakeregfile macro lies on its left edge at R0, and each macro keeps a
# wide channel on that side for its drivers and tie cells. Between the
# macros of a row the die stays open on all four layers below M5.

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [expr {double([$block getDbUnitsPerMicron])}]
set core_x0 [expr {[$core xMin] / $dbu}]
set core_y0 [expr {[$core yMin] / $dbu}]
set core_x1 [expr {[$core xMax] / $dbu}]
set core_y1 [expr {[$core yMax] / $dbu}]

# Sizes (um)
set mshr_w 8.36
set mshr_h 33.6
set wbb_w 6.08
set wbb_h 16.8
set edge 4.0

# Macro corners go on multiples of 48 nm, so the M4 pins sit on M4 tracks
# and an M5 track runs over the pin edge
proc on_grid {value} {
  return [expr {round($value / 0.048) * 0.048}]
}

set width [expr {$core_x1 - $core_x0 - 2 * $edge}]
set gap [expr {($core_y1 - $core_y0 - $mshr_h - 2 * $wbb_h) / 4.0}]
if {$width < 100.0 || $gap < 8.0} {
  error "core of [expr {$core_x1 - $core_x0}] x [expr {$core_y1 - $core_y0}] um has no room for the macro rows"
}

# Rows from the bottom: WBB array 1, MSHR array, WBB array 2
set row_y [list \
  [expr {$core_y0 + 2 * $gap + $wbb_h}] \
  [expr {$core_y0 + $gap}] \
  [expr {$core_y0 + 3 * $gap + $wbb_h + $mshr_h}]]

# The MSHR macros hold 64 bits each and the WBB macros 46, so the columns of
# the two kinds differ. Each macro ends at the right end of its bits.
set prefix "g_array\\\[%d\\\].u_data_ram/g_macros.g_row\\\[0\\\].g_col\\\[%d\\\].%s.u_macro"

for {set column 0} {$column < 4} {incr column} {
  set right [expr {$core_x0 + $edge + $width * ($column + 1) / 4.0}]
  set name [format $prefix 0 $column g_128]
  place_macro -macro_name $name \
    -location [list [on_grid [expr {$right - $mshr_w}]] [on_grid [lindex $row_y 0]]] \
    -orientation R0
}

for {set array 1} {$array < 3} {incr array} {
  for {set column 0} {$column < 6} {incr column} {
    set right [expr {$core_x0 + $edge + $width * ($column + 1) / 6.0}]
    set name [format $prefix $array $column g_32]
    place_macro -macro_name $name \
      -location [list [on_grid [expr {$right - $wbb_w}]] [on_grid [lindex $row_y $array]]] \
      -orientation R0
  }
}
