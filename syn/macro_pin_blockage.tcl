# M5 blockage over the macro pin edges

# The macros' signal pins are short M4 stubs at one edge, and the macros' own M4 supply rails
# start only 24 to 72 nm past the pins' inner ends. A via dropped from M5 onto a pin has an M4
# pad that reaches past the pin towards the rails and breaks their spacing rules. We block M5
# over the row of pins of every macro edge, so the router reaches the pins on M4 from outside
# the macro.

set crl_pin_layer M4
set crl_blocked_layer M5
set crl_blockage_depth 0.08

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set units [$block getDbUnitsPerMicron]
set depth [expr {round($crl_blockage_depth * $units)}]
set blocked_layer [$tech findLayer $crl_blocked_layer]
set blockages 0

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set width [$master getWidth]
  set height [$master getHeight]
  set transform [$inst getTransform]

  # Pin boxes of each edge, in the macro's own coordinates
  set edges [dict create]
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[[$box getTechLayer] getName] ne $crl_pin_layer} {
          continue
        }
        set distances [list \
          left [$box xMin] right [expr {$width - [$box xMax]}] \
          bottom [$box yMin] top [expr {$height - [$box yMax]}]]
        set edge left
        set nearest [dict get $distances left]
        dict for {name distance} $distances {
          if {$distance < $nearest} {
            set edge $name
            set nearest $distance
          }
        }
        set corners [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
        if {[dict exists $edges $edge]} {
          lassign [dict get $edges $edge] x0 y0 x1 y1
          set corners [list [expr {min($x0, [$box xMin])}] [expr {min($y0, [$box yMin])}] \
            [expr {max($x1, [$box xMax])}] [expr {max($y1, [$box yMax])}]]
        }
        dict set edges $edge $corners
      }
    }
  }

  # One blockage a pin edge, widened across the edge on both sides
  dict for {edge corners} $edges {
    lassign $corners x0 y0 x1 y1
    if {$edge in {left right}} {
      set rect [odb::new_Rect [expr {$x0 - $depth}] $y0 [expr {$x1 + $depth}] $y1]
    } else {
      set rect [odb::new_Rect $x0 [expr {$y0 - $depth}] $x1 [expr {$y1 + $depth}]]
    }
    $transform apply $rect
    odb::dbObstruction_create $block $blocked_layer \
      [$rect xMin] [$rect yMin] [$rect xMax] [$rect yMax]
    incr blockages
  }
}
puts "Macro pin edge blockages on $crl_blocked_layer: $blockages"
