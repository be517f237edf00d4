# Szolnok-BF macros of the DMA

# Stack the four macros of each column of the output buffer along one side
# of the core, column 0 on the left with its pins to the right and column 1
# on the right with its pins to the left, so that every macro faces the
# logic between them
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Find the four macros of each column, by row
set columns {}
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [$inst getName]
  }
}
set table {}
foreach name $macros {
  if {[string match *u_table_ram* $name]} {
    lappend table $name
  }
}
foreach column {0 1} {
  set names {}
  foreach name $macros {
    if {[string match *u_outbuf* $name] &&
        [regexp {g_row\\?\[(\d+)\\?\]\.g_col\\?\[(\d+)\\?\]} $name -> row index] &&
        $index == $column} {
      lappend names [list $row $name]
    }
  }
  if {[llength $names] != 4} {
    error "szb_dma: expected 4 macros in column $column, found [llength $names]"
  }
  set names [lsort -integer -index 0 $names]
  dict set columns $column [lmap entry $names {lindex $entry 1}]
}
set first [lindex [dict get $columns 0] 0]
set width [expr {double([[[$block findInst $first] getMaster] getWidth]) / $dbu}]
set height [expr {double([[[$block findInst $first] getMaster] getHeight]) / $dbu}]
set pitch [expr {$height + 2 * $halo_y}]

# Stack each column from the bottom edge of the core, row 0 lowest
set row 0
foreach name [dict get $columns 0] {
  set y [expr {$core_ly + $halo_y + $row * $pitch}]
  place_macro -macro_name $name -location [list [expr {$core_lx + $halo_x}] $y] -orientation MY
  incr row
}
set row 0
foreach name [dict get $columns 1] {
  set y [expr {$core_ly + $halo_y + $row * $pitch}]
  place_macro -macro_name $name -location [list [expr {$core_ux - $halo_x - $width}] $y] \
    -orientation R0
  incr row
}

# Stack the table buffer of the fetch in the middle of the core, clear of the
# pins of both columns
if {[llength $table] + 8 != [llength $macros]} {
  error "szb_dma: [llength $macros] macros, expected 8 in the output buffer and the rest in the table buffer"
}
set core_uy [expr {double([$core yMax]) / $dbu}]
set first [lindex $table 0]
set table_width [expr {double([[[$block findInst $first] getMaster] getWidth]) / $dbu}]
set table_height [expr {double([[[$block findInst $first] getMaster] getHeight]) / $dbu}]
set table_pitch [expr {$table_height + 2 * $halo_y}]
set x [expr {($core_lx + $core_ux - $table_width) / 2}]
set y [expr {($core_ly + $core_uy - [llength $table] * $table_pitch) / 2 + $halo_y}]
foreach name [lsort $table] {
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  set y [expr {$y + $table_pitch}]
}
