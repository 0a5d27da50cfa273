# Macro placement of the descriptor cache on its 520 um die
#
# Every y is a multiple of 48 nm, so that the pins sit on M4 tracks, and
# macro_edges.tcl then moves each macro in x onto the M5 grid.

proc place_fixed {name x y orientation} {
  set inst [[ord::get_db_block] findInst $name]
  if {$inst eq "NULL"} {
    error "dcache floorplan: no macro $name"
  }
  place_macro -macro_name [string map {[ \\[ ] \\]} $name] -location [list $x $y] -orientation $orientation -exact
  $inst setPlacementStatus FIRM
}

# Sizes and pitches in um
set line_pitch 84.48
set check_pitch 42.24
set tag_width 8.36
set tag_pitch 34.08
set park_width 6.08
set park_pitch 17.28
set pair_gap 0.2
set bottom 6.24

# Line columns (x, orientation, macros). Columns 0 and 5 stand against the die
# edge, 1 and 2 and also 3 and 4 back to back, with a 40 um channel between 0
# and 1 and between 4 and 5. The pins of 2 and 3 face the middle.
set columns {
  {1.08 MY 6}
  {74.33 R0 5}
  {108.08 MY 5}
  {378.67 R0 5}
  {412.42 MY 5}
  {485.63 R0 6}
}

# Banks in column order; the two halves of a bank are neighbours
set slots {}
foreach column $columns {
  lassign $column x orientation count
  for {set slot 0} {$slot < $count} {incr slot} {
    lappend slots [list $x [expr {$bottom + $slot * $line_pitch}] $orientation]
  }
}
set bank_slots {}
foreach {first second} {0 1  2 3  4 5  6 11  7 12  8 13  9 14  10 15
                         16 21  17 22  18 23  19 24  20 25  26 27  28 29  30 31} {
  lappend bank_slots $first $second
}

for {set bank 0} {$bank < 16} {incr bank} {
  for {set half 0} {$half < 2} {incr half} {
    lassign [lindex $slots [lindex $bank_slots [expr {2 * $bank + $half}]]] x y orientation
    place_fixed [format {u_data.g_bank[%d].u_line.g_macros.g_row[0].g_col[%d].g_256x256.u_macro} \
      $bank $half] $x $y $orientation
  }
}

# Check bits: two columns of eight in the middle, 30 um from the line
# columns, pins inward
set check_bottom 91.152
for {set bank 0} {$bank < 16} {incr bank} {
  set row [expr {$bank % 8}]
  if {$bank < 8} {
    set x 171.33
    set orientation MY
  } else {
    set x 340.31
    set orientation R0
  }
  place_fixed [format {u_data.g_bank[%d].u_check.g_macros.g_row[0].g_col[0].g_256x32.u_macro} $bank] \
    $x [expr {$check_bottom + $row * $check_pitch}] $orientation
}

# Tags: two columns of back-to-back pairs, four pairs high. The halves of a
# pair keep a small gap, because macro_edges.tcl moves each of them by up to
# 24 nm on its own.
set tag_bottom 192.0
set tag_columns [list 209.69 [expr {310.31 - 2 * $tag_width - $pair_gap}]]
for {set row 0} {$row < 4} {incr row} {
  for {set col 0} {$col < 4} {incr col} {
    set left [lindex $tag_columns [expr {$col / 2}]]
    if {$col % 2 == 0} {
      set x $left
      set orientation R0
    } else {
      set x [expr {$left + $tag_width + $pair_gap}]
      set orientation MY
    }
    place_fixed [format {u_tags.g_macros.g_row[%d].g_col[%d].g_128x64.u_macro} $row $col] \
      $x [expr {$tag_bottom + $row * $tag_pitch}] $orientation
  }
}

# Parked requests: pairs above the tags, on the outer pin lines of the tag
# columns
set park_bottom 328.32
set park_columns [list 209.69 [expr {310.31 - 2 * $park_width - $pair_gap}]]
for {set macro 0} {$macro < 16} {incr macro} {
  set pair [expr {$macro / 2}]
  set left [lindex $park_columns [expr {$pair / 4}]]
  if {$macro % 2 == 0} {
    set x $left
    set orientation R0
  } else {
    set x [expr {$left + $park_width + $pair_gap}]
    set orientation MY
  }
  place_fixed [format {u_park.u_payload.g_macros.g_row[0].g_col[%d].g_32x46.u_macro} $macro] \
    $x [expr {$park_bottom + ($pair % 4) * $park_pitch}] $orientation
}
