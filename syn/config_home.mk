include $(dir $(DESIGN_CONFIG))config.mk

# snoop filter, intake queue and line buffer
HOME_MACROS = fakeram_256x128 fakeregfile_128x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(HOME_MACROS:%=$(PLATFORM_DIR)/lef/%.lef)
export ADDITIONAL_LIBS = $(HOME_MACROS:%=$(PLATFORM_DIR)/lib/NLDM/%.lib)

# The macros have one Liberty file each, with no corner variants, so both corners read the same
# file.
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2

# the macros have no layout of their own
export GDS_ALLOW_EMPTY = fake.*
