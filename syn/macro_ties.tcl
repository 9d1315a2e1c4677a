# The flow gives every tied input a tie cell of its own, next to its pin. A
# register file has 64 tied mask pins, and a tile of the last column also has
# its unused data pins tied, so about a hundred tie cells and their vias stood
# in the few microns in front of each pin side, and most router violations of
# the two-lane meter lay on their nets. Each macro therefore keeps one tie cell
# for each constant, whose net reaches all its pins of that value. The net and
# the cell are marked dont_touch, because the repair after placement would
# otherwise give each pin its own tie cell again.
set block [ord::get_db_block]
set tie_masters [list [lindex $::env(TIEHI_CELL_AND_PORT) 0] [lindex $::env(TIELO_CELL_AND_PORT) 0]]

set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros $inst
  }
}

set removed 0
set tied_macros 0
foreach inst $macros {
  set shared [dict create]
  foreach iterm [$inst getITerms] {
    set net [$iterm getNet]
    if { $net eq "NULL" || [$net getSigType] in {POWER GROUND} } {
      continue
    }
    set terms [$net getITerms]
    if { [llength $terms] != 2 || [llength [$net getBTerms]] != 0 } {
      continue
    }
    set driver [lindex $terms [expr { [lindex $terms 0] eq $iterm ? 1 : 0 }]]
    set tie [$driver getInst]
    set master [[$tie getMaster] getName]
    if { $master ni $tie_masters || ![$driver isOutputSignal] } {
      continue
    }

    # the first tie cell of each constant stays, the others go
    if { ![dict exists $shared $master] } {
      dict set shared $master [list $net $tie]
      continue
    }
    $iterm disconnect
    $iterm connect [lindex [dict get $shared $master] 0]
    odb::dbInst_destroy $tie
    odb::dbNet_destroy $net
    incr removed
  }

  dict for {master kept} $shared {
    lassign $kept net tie
    $net setDoNotTouch 1
    $tie setDoNotTouch 1
  }
  if { [dict size $shared] > 0 } {
    incr tied_macros
  }
}
puts "macro ties: $removed tie cells removed, one for each constant kept on $tied_macros macros"
