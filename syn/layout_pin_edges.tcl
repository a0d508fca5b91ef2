# The macro pins sit at every third M4 track along one edge. The router reaches them with vias to M5
# tracks right above that edge, where the wires of neighbouring pins break the M5 end-of-line rules.
# An M5 blockage over the pin edge of each macro makes it leave every pin on M4 first. The clock pins,
# which the flow marks as clock terminals, are covered too. Left open, they were reached by a via from M5
# whose M4 enclosure broke the spacing to the end of the macro's VDD strap and to its obstruction.
# Each blockage is marked and their number is kept on the block, so that the DRC check of the final
# layout can remove exactly these. They steer the router and are not shapes of the layout.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set layer [$tech findLayer M5]
set reach [expr {int(0.1 * [$block getDbUnitsPerMicron])}]
set count 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set xlo {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    set box [$iterm getBBox]
    if {$xlo eq ""} {
      lassign [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]] xlo ylo xhi yhi
    } else {
      set xlo [expr {min($xlo, [$box xMin])}]
      set ylo [expr {min($ylo, [$box yMin])}]
      set xhi [expr {max($xhi, [$box xMax])}]
      set yhi [expr {max($yhi, [$box yMax])}]
    }
  }
  if {$xlo ne ""} {
    set blockage [odb::dbObstruction_create $block $layer [expr {$xlo - $reach}] $ylo [expr {$xhi + $reach}] $yhi]
    odb::dbBoolProperty_create $blockage pin_edge 1
    incr count
  }
}
odb::dbIntProperty_create $block pin_edges $count
