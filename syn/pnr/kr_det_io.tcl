# Pins of the detector bank, on the left edge beside the channel between
# the rows of cores. The reset passes straight on to in_ready and out_valid,
# so all three stand on the same edge.

lassign $::env(PNR_BLOCK_SIZE) block_width block_height
set low [expr {$::env(PNR_BANK_GAP) + $block_height + 5}]
set high [expr {$::env(PNR_BANK_GAP) + $block_height + $::env(PNR_BANK_CHANNEL) - 5}]
set_io_pin_constraint -direction input -region left:$low-$high
set_io_pin_constraint -direction output -region left:$low-$high
