include $(dir $(DESIGN_CONFIG))config.mk

# TX queue and replay buffer
D2D_MACROS = fakeregfile_64x64 fakeram_32x46

export SDC_FILE = $(dir $(DESIGN_CONFIG))bn_d2d_layout.sdc

export ADDITIONAL_LEFS = $(D2D_MACROS:%=$(PLATFORM_DIR)/lef/%.lef)
export ADDITIONAL_LIBS = $(D2D_MACROS:%=$(PLATFORM_DIR)/lib/NLDM/%.lib)

# Each macro has one Liberty file and no corner variants, so both corners read it.
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2

# the macros have no layout of their own
export GDS_ALLOW_EMPTY = fake.*
