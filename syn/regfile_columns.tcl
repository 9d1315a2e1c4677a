# The register files carry every signal pin on their left side. They stand in
# pairs of columns, back to back, so that each pin side faces a band of cells
# and no two pin sides face each other across a halo. The outer sides of the
# end pairs face the die edges, and every other pin side faces a band between
# two pairs, which serves two columns and is twice as wide as an outer band.
#
# A run's own script may set column_pairs (2 unless set), memory_rows (1
# unless set), clear_pin_channels and memory_pattern before it sources this
# one. The first capture of memory_pattern names the memory that a macro
# belongs to, by default the instance path above its RAM wrapper. The core is
# split into memory_rows bands of equal height, one above the other, and the
# memories fill them in turn, each memory taking an equal share of the pairs
# of its band.

set block [ord::get_db_block]
set core [$block getCoreArea]
if { ![info exists memory_pattern] } {
  set memory_pattern {^(.*)\.u_ram\.}
}
if { ![info exists column_pairs] } {
  set column_pairs 2
}
if { ![info exists memory_rows] } {
  set memory_rows 1
}
if { ![info exists clear_pin_channels] } {
  set clear_pin_channels 0
}

# macros by memory
set names {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend names [$inst getName]
  }
}
set names [lsort -dictionary $names]
set count [llength $names]
set memories [dict create]
foreach name $names {
  if { ![regexp -- $memory_pattern $name -> memory] } {
    error "regfile_columns: $name does not match $memory_pattern"
  }
  dict lappend memories $memory $name
}
set memory_count [dict size $memories]
if { $count == 0 || $memory_count % $memory_rows != 0
     || $column_pairs % ($memory_count / $memory_rows) != 0 } {
  error "regfile_columns: $memory_count memories do not share $column_pairs pairs of columns\
    in $memory_rows rows"
}
set row_memories [expr { $memory_count / $memory_rows }]
set memory_pairs [expr { $column_pairs / $row_memories }]
set per_pair [expr { $count / ($column_pairs * $memory_rows) }]
dict for {memory members} $memories {
  if { [llength $members] != $memory_pairs * $per_pair || $per_pair % 2 != 0 } {
    error "regfile_columns: [llength $members] macros of memory $memory do not fill\
      $memory_pairs pairs of columns of $per_pair"
  }
}

# every macro alike, signal pins on the left side only
set master [[$block findInst [lindex $names 0]] getMaster]
foreach name $names {
  if { [[[$block findInst $name] getMaster] getName] ne [$master getName] } {
    error "regfile_columns: $name is not a [$master getName]"
  }
}
foreach mterm [$master getMTerms] {
  if { [$mterm getSigType] in {POWER GROUND} } {
    continue
  }
  foreach mpin [$mterm getMPins] {
    foreach shape [$mpin getGeometry] {
      if { [$shape xMin] != 0 } {
        error "regfile_columns: pin [$mterm getName] of [$master getName] is not on its left side"
      }
    }
  }
}

# columns, pin sides left (R0) and right (MY) in each pair
set width [$master getWidth]
set height [$master getHeight]
set back_gap [ord::microns_to_dbu 0.5]
set pair_width [expr { 2 * $width + $back_gap }]
set free [expr { [$core xMax] - [$core xMin] - $column_pairs * $pair_width }]
if { $free < 0 } {
  error "regfile_columns: $column_pairs pairs of columns exceed the core width"
}
set columns {}
for {set pair 0} {$pair < $column_pairs} {incr pair} {
  set x [expr { [$core xMin] + $free * (2 * $pair + 1) / (2 * $column_pairs) + $pair * $pair_width }]
  lappend columns [list $x R0] [list [expr { $x + $width + $back_gap }] MY]
}

# rows, with equal gaps in each band
set per_column [expr { $per_pair / 2 }]
set band_height [expr { ([$core yMax] - [$core yMin]) / $memory_rows }]
set spare [expr { $band_height - $per_column * $height }]
if { $spare < 0 } {
  error "regfile_columns: $per_column macros of [$master getName] exceed the height of a band"
}
set step [expr { $spare / ($per_column + 1) }]

# The names of a memory sort as tile row, then tile column. Column 0 of the
# tiles holds the low 64 data bits and has the most wired pins, so it takes the
# column of its pair that faces the middle of the memory's own pairs, or of the
# die where the memory has one pair.
set halo [ord::microns_to_dbu [lindex $::env(MACRO_PLACE_HALO) 0]]
set memory_index 0
dict for {memory members} $memories {
  set band [expr { $memory_index / $row_memories }]
  set first_pair [expr { ($memory_index % $row_memories) * $memory_pairs }]
  set band_bottom [expr { [$core yMin] + $band * $band_height }]
  set index 0
  foreach name $members {
    set pair [expr { $first_pair + $index / $per_pair }]
    set slot [expr { ($index % $per_pair) / 2 }]
    set inner [expr { $index % 2 == 0 }]
    if { $memory_pairs > 1 } {
      set faces_right [expr { $pair - $first_pair < $memory_pairs / 2 }]
    } else {
      set faces_right [expr { $pair < $column_pairs / 2 }]
    }
    set toward_middle [expr { 2 * $pair + $faces_right }]
    set column [expr { $inner ? $toward_middle : ($toward_middle ^ 1) }]
    incr index
    lassign [lindex $columns $column] x orientation
    set y [expr { $band_bottom + $step + $slot * ($height + $step) }]
    place_macro -macro_name $name -orientation $orientation \
      -location [list [ord::dbu_to_microns $x] [ord::dbu_to_microns $y]]

    # cells keep the halo in front of the pins clear
    set inst [$block findInst $name]
    set box [$inst getBBox]
    if { $orientation eq "R0" } {
      set blockage [odb::dbBlockage_create $block [expr { [$box xMin] - $halo }] [$box yMin] \
        [$box xMin] [$box yMax]]
    } else {
      set blockage [odb::dbBlockage_create $block [$box xMax] [$box yMin] \
        [expr { [$box xMax] + $halo }] [$box yMax]]
    }
    $blockage setSoft
    puts "macro $name in column $column at [ord::dbu_to_microns $x] [ord::dbu_to_microns $y], $orientation"
  }
  incr memory_index
}

# Rows are cut back to the outer edge of the halo, where a run asks for clear
# channels. A hard blockage can't be used, because the end caps and taps of
# the rows would stand under it.
if { $clear_pin_channels } {
  cut_rows -halo_width_x [lindex $::env(MACRO_PLACE_HALO) 0] \
    -halo_width_y [lindex $::env(MACRO_PLACE_HALO) 1]
}
