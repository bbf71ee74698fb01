# Detector core, laid out alone and as the block that the bank places six
# or more times

include $(PNR_SETTINGS_DIR)/config.mk

# The bank routes over its cores on M7 and feeds them from M7 stripes laid
# on the core's own M6 stripes, so the core keeps its wires to M6 and below
export MAX_ROUTING_LAYER = M6

# Every pin on the top edge, which the bank turns towards its channel
export IO_CONSTRAINTS = $(PNR_SETTINGS_DIR)/kr_det_core_io.tcl
