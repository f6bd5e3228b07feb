# Input buffer with its SRAM macros

UNIT_SOURCES = rtl/lib/imt_ram_sp.v rtl/imt_blk_ibuf.v
UNIT_FILE_LIST = rtl/imt_decoder.f

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib

# Size the die for ten macros of 33.25 x 46.8 um in two rows
export DIE_AREA  = 0 0 220 140
export CORE_AREA = 5 5 215 135
export PLACE_DENSITY = 0.55

# Finish hold repair at the macro data pins after global routing
export POST_GLOBAL_ROUTE_TCL = $(PROJECT_DIR)/syn/pnr/imt_blk_ibuf_hold.tcl
