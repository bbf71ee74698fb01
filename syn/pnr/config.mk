# Layout of one Krafla-RDC unit on ASAP7. The Makefile's pnr target sets
# PNR_TOP, PNR_NETLIST and PNR_SDC for each unit.

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# Corners: slow for setup, fast for hold, both timed at every stage
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros of the RAM wrappers, where a unit has any
PNR_MACROS ?=
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# A halo of 5 um rather than the usual 2 um. With 2 um the pin edge of the
# framer's register file faced a 2.8 um channel that the router could not
# clear of spacing faults on M4.
export MACRO_PLACE_HALO = 5 5
export GDS_ALLOW_EMPTY = fake.*
# Pins of the register files are kept off the tracks of the layer above
export POST_MACRO_PLACE_TCL = $(PNR_SETTINGS_DIR)/macro_align.tcl

# Floorplan. The decoder left thousands of M4 faults at 40% and 0.60, so it
# gets a larger core and a lower density.
ifeq ($(PNR_TOP),kr_ldpc)
export CORE_UTILIZATION ?= 30
export PLACE_DENSITY ?= 0.50
endif
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# Hold is repaired against the fast corner with a small margin
export HOLD_SLACK_MARGIN ?= 5
export SETUP_SLACK_MARGIN ?= 0

# Slack per corner, cell count and unrouted nets after the final report, and
# in a two-clock unit the crossings of the kinds in PNR_CROSSINGS
export PNR_CROSSINGS ?=
# Script with the wiring check of the final layout, which the report sources
export PNR_WIRING_CHECK ?=
export POST_FINAL_REPORT_TCL = $(PNR_SETTINGS_DIR)/signoff_report.tcl
