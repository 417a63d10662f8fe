# Routing obstruction over the open M4 strip of each register-file macro

# The register-file abstracts keep an M4 strip open between their edge pins and
# their own M4 obstruction, and the router wires pins into it too close to the
# macro's power straps. Cover the strip so that pins are reached from outside.
set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set m4 [$tech findLayer M4]
set strips 0

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![string match fakeregfile_* [$master getName]]} {
    continue
  }

  # Find the strip in the master's own coordinates
  set pin_edge 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[$box getTechLayer] eq $m4 && [$box xMax] > $pin_edge} {
          set pin_edge [$box xMax]
        }
      }
    }
  }
  set obstruction_edge [$master getWidth]
  foreach box [$master getObstructions] {
    if {[$box getTechLayer] eq $m4 && [$box xMin] < $obstruction_edge} {
      set obstruction_edge [$box xMin]
    }
  }
  if {$obstruction_edge <= $pin_edge} {
    continue
  }

  # Place it by the instance's orientation
  set bbox [$inst getBBox]
  switch [$inst getOrient] {
    R0 - MX {
      set x_low [expr {[$bbox xMin] + $pin_edge}]
      set x_high [expr {[$bbox xMin] + $obstruction_edge}]
    }
    MY - R180 {
      set x_low [expr {[$bbox xMax] - $obstruction_edge}]
      set x_high [expr {[$bbox xMax] - $pin_edge}]
    }
    default {
      error "macro_strip: [$inst getName] has orientation [$inst getOrient]"
    }
  }
  odb::dbObstruction_create $block $m4 $x_low [$bbox yMin] $x_high [$bbox yMax]
  incr strips
}

puts "macro_strip: $strips M4 obstructions placed"
