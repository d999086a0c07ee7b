# Layout settings of the Rottnest FTL for the stock flow

export PLATFORM        = asap7
export DESIGN_NAME     = rnv_ftl_top
export DESIGN_NICKNAME = rnv_ftl

# Memory macros
RNV_MACROS = fakeram_256x64 fakeram7_256x256 fakeram7_256x32 fakeregfile_128x64
export ADDITIONAL_LEFS  = $(foreach macro,$(RNV_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(RNV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*

# Corners, slow for setup and fast for hold
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
