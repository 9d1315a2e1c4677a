# supply nets
add_global_connection -net VDD -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net VSS -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect
set_voltage_domain -name CORE -power VDD -ground VSS

# rails and straps, at the pitches of the other runs
define_pdn_grid -name core -voltage_domains CORE -pins M6
add_pdn_stripe -grid core -layer M1 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid core -layer M2 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid core -layer M5 -width 0.12 -spacing 0.072 -pitch 5.4 -offset 0.3
add_pdn_stripe -grid core -layer M6 -width 0.288 -spacing 0.096 -pitch 5.4 -offset 0.513
add_pdn_connect -grid core -layers {M1 M2}
add_pdn_connect -grid core -layers {M2 M5}
add_pdn_connect -grid core -layers {M5 M6}

# register files, fed from the M5 straps through their M4 supply pins
define_pdn_grid -name register_files -voltage_domains CORE -macro -default -halo 2
add_pdn_connect -grid register_files -layers {M4 M5}

# The router reaches the side pins of a register file through vias on the M5
# track at the pin edge, and where an M6 strap ran overhead it had no way up
# and shorted the stubs of neighbouring pins. Each pin side, from the outer
# edge of its halo to 1 um over the macro, is therefore blocked on M5 and M6
# while the grid is built, so that the straps stop short of it. The blockages
# are removed once pdngen returns, so that the router can use those tracks.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
lassign [lmap value $::env(MACRO_PLACE_HALO) { ord::microns_to_dbu $value }] halo_x halo_y
set inward [ord::microns_to_dbu 1]
set pin_side_blockages {}
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set box [$inst getBBox]
  set sides {}
  foreach iterm [$inst getITerms] {
    if { [[$iterm getMTerm] getSigType] in {POWER GROUND} } {
      continue
    }
    set pin [$iterm getBBox]
    if { [$pin xMin] == [$box xMin] } {
      lappend sides left
    } elseif { [$pin xMax] == [$box xMax] } {
      lappend sides right
    } elseif { [$pin yMin] == [$box yMin] } {
      lappend sides bottom
    } elseif { [$pin yMax] == [$box yMax] } {
      lappend sides top
    }
  }
  foreach side [lsort -unique $sides] {
    lassign [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]] x0 y0 x1 y1
    switch $side {
      left { set area [list [expr { $x0 - $halo_x }] $y0 [expr { $x0 + $inward }] $y1] }
      right { set area [list [expr { $x1 - $inward }] $y0 [expr { $x1 + $halo_x }] $y1] }
      bottom { set area [list $x0 [expr { $y0 - $halo_y }] $x1 [expr { $y0 + $inward }]] }
      top { set area [list $x0 [expr { $y1 - $inward }] $x1 [expr { $y1 + $halo_y }]] }
    }
    foreach layer {M5 M6} {
      lappend pin_side_blockages [odb::dbObstruction_create $block [$tech findLayer $layer] {*}$area]
    }
    puts "pin side $side of [$inst getName] left out of the M5 and M6 straps"
  }
}

proc remove_pin_side_blockages { blockages args } {
  foreach blockage $blockages {
    odb::dbObstruction_destroy $blockage
  }
  trace remove execution pdngen leave [list remove_pin_side_blockages $blockages]

  # grid and macros connected
  foreach net {VDD VSS} {
    check_power_grid -net $net -floorplanning
  }
}
trace add execution pdngen leave [list remove_pin_side_blockages $pin_side_blockages]
