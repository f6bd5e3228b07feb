# Working blocks over hard banks

UNIT_SOURCES = rtl/imt_blk_rotate.v rtl/imt_blk_work.v
UNIT_FILE_LIST = rtl/imt_decoder.f

# Take the banks from their own layout
export ADDITIONAL_LEFS = $(PART_VIEW_DIR)/imt_blk_bank.lef
export ADDITIONAL_LIBS = $(PART_VIEW_DIR)/imt_blk_bank_WC.lib
export ADDITIONAL_GDS  = $(PART_VIEW_DIR)/imt_blk_bank.gds
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(PART_VIEW_DIR)/imt_blk_bank_BC.lib
export PDN_TCL         = $(PROJECT_DIR)/syn/pnr/imt_blk_work_pdn.tcl

# Leave wide channels between the 32 banks of 137.6 um
# The abstract blocks M1 to M7 over each bank, so the rotators and the lane
# transpose route in the channels alone.
export DIE_AREA         = 0 0 1200 1100
export CORE_AREA        = 5 5 1195 1095
export MACRO_PLACE_HALO = 12 12
export PLACE_DENSITY    = 0.45

# Keep the banks where the macro placer first put them
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/syn/pnr/imt_blk_work_macros.tcl

# Place the glue without timing or routability passes
# With them, global placement of the 137,000 glue cells ran 50 minutes on two
# threads and diverged, its wire length growing by 70% in one step, because
# every lane output misses its port budget by more than the period.
export GPL_TIMING_DRIVEN      = 0
export GPL_ROUTABILITY_DRIVEN = 0

# Report the glue paths beside the corners
export PART
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/syn/pnr/block_report.tcl
