# Imatra-TPC layout settings

# Pick the unit
# The design is far past what one layout run takes, so every run lays out a
# single unit from this file, the unit's own settings in pnr/ and the
# top-level constraints.
UNIT ?= imt_siso_lane
PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME     = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export PLATFORM        = asap7
export SDC_FILE        = $(PROJECT_DIR)/syn/imt_top.sdc
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl/include

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Report setup and hold at each corner
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/syn/pnr/corner_report.tcl

# Macros
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Load the unit
UNIT_SETTINGS := $(PROJECT_DIR)/syn/pnr/$(UNIT).mk
ifeq ($(wildcard $(UNIT_SETTINGS)),)
  $(error no layout settings for unit $(UNIT))
endif
include $(UNIT_SETTINGS)
export VERILOG_FILES = $(addprefix $(PROJECT_DIR)/,$(UNIT_SOURCES))
