# Pins of the detector core on its top edge

set_io_pin_constraint -direction input -region top:*
set_io_pin_constraint -direction output -region top:*
