# Staging macros of dwd_dma in column pairs, read as MACRO_PLACEMENT_TCL

# All signal pins of these macros lie on one long edge. Two columns stand
# back to back, so every pin edge faces a channel of cell rows. The eight
# banks are kept in order, so each bank's macros stand together.

# Gaps in um, the one between stacked macros a whole number of M4 tracks
set channel_min 16.0
set stack_gap 1.056
set back_gap 0.54

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]
set core_w [expr {double([$core dx]) / $dbu}]
set core_h [expr {double([$core dy]) / $dbu}]

# Staging macros by bank and row
set macros {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_bank\\?\[(\d+)\\?\]\.u_bank\.u_ram\.g_macros\.g_row\\?\[(\d+)\\?\]} \
      $name -> bank row]} {
    error "dma_macros: macro $name is not a staging tile"
  }
  lappend macros [list $bank $row $name]
}
set macros [lsort -index 0 -integer [lsort -index 1 -integer $macros]]
set count [llength $macros]
if {$count == 0} {
  error "dma_macros: no macros"
}

set master [[$block findInst [lindex $macros 0 2]] getMaster]
set macro_w [expr {double([$master getWidth]) / $dbu}]
set macro_h [expr {double([$master getHeight]) / $dbu}]

# Stack height from the core height, then as many column pairs as needed
set stack [expr {int(floor(($core_h - 2.0 * $channel_min + $stack_gap) / ($macro_h + $stack_gap)))}]
set columns [expr {int(ceil(double($count) / $stack))}]
set columns [expr {$columns + ($columns % 2)}]
set stack [expr {int(ceil(double($count) / $columns))}]
set pairs [expr {$columns / 2}]
set pair_w [expr {2.0 * $macro_w + $back_gap}]
set channel [expr {($core_w - $pairs * $pair_w) / ($pairs + 1)}]
if {$channel < $channel_min} {
  error [format "dma_macros: %d macros leave channels of %.1f um, under %.1f" $count $channel $channel_min]
}
set stack_h [expr {$stack * $macro_h + ($stack - 1) * $stack_gap}]
set bottom [expr {$core_y + ($core_h - $stack_h) / 2.0}]
puts [format "dma_macros: %d macros in %d columns of %d, channels %.1f um" $count $columns $stack $channel]

# Pins left (R0) in the left column of a pair, right (MY) in the other
set index 0
foreach macro $macros {
  set column [expr {$index / $stack}]
  set level [expr {$index % $stack}]
  set pair [expr {$column / 2}]
  set x [expr {$core_x + $channel + $pair * ($pair_w + $channel)}]
  if {$column % 2} {
    set x [expr {$x + $macro_w + $back_gap}]
    set orientation MY
  } else {
    set orientation R0
  }
  set y [expr {$bottom + $level * ($macro_h + $stack_gap)}]
  place_macro -macro_name [lindex $macro 2] -location [list $x $y] -orientation $orientation
  [$block findInst [lindex $macro 2]] setPlacementStatus LOCKED
  incr index
}
