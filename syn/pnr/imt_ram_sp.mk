# One output-buffer slot
# The output buffer has no module of its own. Each of its two slots is an
# instance of the RAM wrapper at its default size of 64 x 256, which maps to
# one macro, so the wrapper alone stands for a slot.

UNIT_SOURCES = rtl/lib/imt_ram_sp.v
UNIT_FILE_LIST = rtl/imt_decoder.f

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib

# Size the die for one macro of 33.25 x 46.8 um and 521 pins
export DIE_AREA  = 0 0 70 80
export CORE_AREA = 5 5 65 75
export PLACE_DENSITY = 0.55
