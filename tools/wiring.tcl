# Wiring check of the final layout, sourced by the layout report through
# PNR_WIRING_CHECK. The router's own check counts opens, dead ends, rings and
# joints by metal alone.
proc wiring_faults {} {
  return [check_wiring]
}
