# Keeps access vias off the pins of the register-file macros.
#
# The fakeregfile abstracts leave M4 open for 0.1 um behind their signal pins,
# and their M4 supply straps end 0.024 um behind the pins. Left free, the router
# drops vias from M5 straight onto the pins and pads them into the straps. A
# blockage on M5 over that strip makes it enter each pin along its M4 track.

set pin_strip_depth [ord::microns_to_dbu 0.1]
set block [ord::get_db_block]
set strip_layer [[ord::get_db_tech] findLayer M5]

foreach inst [$block getInsts] {
  if { ![string match fakeregfile_* [[$inst getMaster] getName]] } {
    continue
  }
  set macro_box [$inst getBBox]
  set macro_x0 [$macro_box xMin]
  set macro_y0 [$macro_box yMin]
  set macro_x1 [$macro_box xMax]
  set macro_y1 [$macro_box yMax]

  # SIGNAL PIN EXTENT
  set pins_x0 $macro_x1
  set pins_y0 $macro_y1
  set pins_x1 $macro_x0
  set pins_y1 $macro_y0
  foreach iterm [$inst getITerms] {
    if { [[$iterm getMTerm] getSigType] in {POWER GROUND} } {
      continue
    }
    set pin_box [$iterm getBBox]
    set pins_x0 [expr { min($pins_x0, [$pin_box xMin]) }]
    set pins_y0 [expr { min($pins_y0, [$pin_box yMin]) }]
    set pins_x1 [expr { max($pins_x1, [$pin_box xMax]) }]
    set pins_y1 [expr { max($pins_y1, [$pin_box yMax]) }]
  }

  # STRIP ON THE PIN EDGE
  if { $pins_x1 - $pins_x0 < $pins_y1 - $pins_y0 } {
    set strip_y0 $macro_y0
    set strip_y1 $macro_y1
    if { $pins_x0 == $macro_x0 } {
      set strip_x0 $macro_x0
      set strip_x1 [expr { $macro_x0 + $pin_strip_depth }]
    } else {
      set strip_x0 [expr { $macro_x1 - $pin_strip_depth }]
      set strip_x1 $macro_x1
    }
  } else {
    set strip_x0 $macro_x0
    set strip_x1 $macro_x1
    if { $pins_y0 == $macro_y0 } {
      set strip_y0 $macro_y0
      set strip_y1 [expr { $macro_y0 + $pin_strip_depth }]
    } else {
      set strip_y0 [expr { $macro_y1 - $pin_strip_depth }]
      set strip_y1 $macro_y1
    }
  }
  odb::dbObstruction_create $block $strip_layer $strip_x0 $strip_y0 $strip_x1 $strip_y1
  puts "pin strip of [$inst getName]: M5 ($strip_x0 $strip_y0) ($strip_x1 $strip_y1)"
}
