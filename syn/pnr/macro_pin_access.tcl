# The supply rects of fakeregfile_128x64 start 24 nm past the ends of its pins
# on M4, closer than the end-of-line spacing, and a via dropped onto a pin from
# M5 breaks spacing against them. M5 is blocked over the pin column of each such
# macro, and the router reaches these pins on M4 from outside the macro.
set block [ord::get_db_block]
set layer [[$block getTech] findLayer M5]
set margin [ord::microns_to_dbu 0.024]

foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne "fakeregfile_128x64"} {
    continue
  }

  # pin column, clock pins included
  set boxes {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ni {POWER GROUND}} {
      set box [$iterm getBBox]
      lappend boxes [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
    }
  }
  set left [tcl::mathfunc::min {*}[lmap box $boxes {lindex $box 0}]]
  set bottom [tcl::mathfunc::min {*}[lmap box $boxes {lindex $box 1}]]
  set right [tcl::mathfunc::max {*}[lmap box $boxes {lindex $box 2}]]
  set top [tcl::mathfunc::max {*}[lmap box $boxes {lindex $box 3}]]

  odb::dbObstruction_create $block $layer [expr {$left - $margin}] $bottom [expr {$right + $margin}] $top
}
