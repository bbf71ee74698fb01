# Cores of the detector bank in two rows, their pin edges towards the channel

set block [ord::get_db_block]
set die [$block getDieArea]
set core [$block getCoreArea]
set site_width [[lindex [$block getRows] 0] getSpacing]
set row_height [[[lindex [$block getRows] 0] getSite] getHeight]
set gap [ord::microns_to_dbu $::env(PNR_BANK_GAP)]
set columns $::env(PNR_BANK_COLUMNS)

set cores {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend cores [list [$inst getName] $inst]
  }
}
set cores [lsort -dictionary -index 0 $cores]
if {[llength $cores] > 2 * $columns} {
  error "kr_det_macros: [llength $cores] cores do not fit in two rows of $columns"
}

# Snap a place to the site and row grid of the core area
proc on_grid {value origin step} {
  return [expr {$origin + (($value - $origin) / $step) * $step}]
}

set index 0
foreach entry $cores {
  set inst [lindex $entry 1]
  set master [$inst getMaster]
  set width [$master getWidth]
  set height [$master getHeight]
  set column [expr {$index % $columns}]
  set x [on_grid [expr {[$die xMin] + $gap + $column * ($width + $gap)}] [$core xMin] $site_width]
  # The lower row keeps its pins on top, the upper row is mirrored so its
  # pins face down
  if {$index < $columns} {
    set y [on_grid [expr {[$die yMin] + $gap}] [$core yMin] $row_height]
    set orient R0
  } else {
    set y [on_grid [expr {[$die yMax] - $gap - $height}] [$core yMin] $row_height]
    set orient MX
  }
  # place_macro moves the macro by less than a track so that its pins lie
  # on the routing tracks, which the router needs to reach them
  place_macro -macro_name [$inst getName] -orientation $orient \
    -location [list [ord::dbu_to_microns $x] [ord::dbu_to_microns $y]]
  $inst setPlacementStatus FIRM
  lassign [$inst getLocation] x y
  puts "kr_det_macros: [$inst getName] at [ord::dbu_to_microns $x] [ord::dbu_to_microns $y] $orient"
  incr index
}
