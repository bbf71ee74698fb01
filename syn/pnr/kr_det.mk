# Detector bank, laid out with its cores as blocks (PNR_BLOCKS gives the stem
# of each block's abstract views, beside its final layout)

# The die is drawn round the cores below, so no utilization is given
export CORE_UTILIZATION =

include $(PNR_SETTINGS_DIR)/config.mk

export ADDITIONAL_LEFS += $(addsuffix .lef,$(PNR_BLOCKS))
export WC_LIB_FILES += $(addsuffix _WC.lib,$(PNR_BLOCKS))
export BC_LIB_FILES += $(addsuffix _BC.lib,$(PNR_BLOCKS))
export ADDITIONAL_GDS += $(addsuffix 6_final.gds,$(dir $(PNR_BLOCKS)))

# Floorplan. The cores stand in two rows of PNR_BANK_COLUMNS, both with their
# pin edge towards a channel between the rows, which holds the bank's own
# logic, with the bank's pins on the left edge beside it. PNR_BANK_GAP is the
# space between two cores of a row and at the die's edges, in microns.
export PNR_BANK_COLUMNS ?= 3
export PNR_BANK_CHANNEL ?= 100
export PNR_BANK_GAP ?= 20
export PNR_BLOCK_SIZE := $(shell awk '$$1 == "SIZE" {print $$2, $$4; exit}' $(firstword $(PNR_BLOCKS)).lef)
PNR_BANK_WIDTH := $(shell echo $(PNR_BLOCK_SIZE) | awk '{printf "%.3f", $(PNR_BANK_COLUMNS) * $$1 + ($(PNR_BANK_COLUMNS) + 1) * $(PNR_BANK_GAP)}')
PNR_BANK_HEIGHT := $(shell echo $(PNR_BLOCK_SIZE) | awk '{printf "%.3f", 2 * $$2 + $(PNR_BANK_CHANNEL) + 2 * $(PNR_BANK_GAP)}')
export DIE_AREA = 0 0 $(PNR_BANK_WIDTH) $(PNR_BANK_HEIGHT)
export CORE_AREA = 2 2 $(shell echo $(PNR_BANK_WIDTH) $(PNR_BANK_HEIGHT) | awk '{printf "%.3f %.3f", $$1 - 2, $$2 - 2}')
export MACRO_PLACEMENT_TCL = $(PNR_SETTINGS_DIR)/kr_det_macros.tcl
export IO_CONSTRAINTS = $(PNR_SETTINGS_DIR)/kr_det_io.tcl

# Power reaches the cores from M7 stripes over them
export PDN_TCL = $(PNR_SETTINGS_DIR)/kr_det_pdn.tcl
