# DESIGN_NAME and DESIGN_NICKNAME come from the make command line
export PLATFORM = asap7

export SDC_FILE = $(dir $(DESIGN_CONFIG))bn_layout.sdc

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))bn_time_reset.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))bn_final_report.tcl
