# Layout of one unit of the mts switch on ASAP7
#
# The caller gives the unit (PNR_UNIT), its variant (PNR_VARIANT, bus or
# payload) and its synthesized netlist (PNR_NETLIST). Every unit shares this
# file and the core constraints.

PNR_HOME := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_HOME)/../syn/mts_core.sdc

# Macros
# Only the RAM macros that the netlist instantiates are read.
PNR_MACROS := $(sort $(shell grep -ohE '\bfake(ram7?|regfile)_[0-9]+x[0-9]+\b' $(PNR_NETLIST)))
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
# Setup is signed off at the slow corner and hold at both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# A large macro or many pins lower the utilization (utilization.awk).
export CORE_UTILIZATION ?= $(shell awk -v unit=$(PNR_UNIT) -f $(PNR_HOME)/utilization.awk \
  $(dir $(PNR_NETLIST))area.txt $(PNR_NETLIST) $(ADDITIONAL_LEFS))
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Tie cells
# Every tie load gets a tie cell of its own, so that no constant is shared
# between TMR copies. A separation above zero stops the later repairs from
# merging the tie cells again.
export TIE_SEPARATION = 0.5

# Repair
# A small hold margin covers the difference between the estimate after
# global routing and the extracted wires.
export HOLD_SLACK_MARGIN ?= 10
export SETUP_SLACK_MARGIN ?= 0

# Unit settings
# A unit with a file of its own here (pnr/UNIT.mk) adds to these settings or
# overrides them, for both variants.
-include $(PNR_HOME)/$(PNR_UNIT).mk
