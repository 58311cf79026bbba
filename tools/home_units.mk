# the home node with its units kept as modules through layout, checked unit by unit: each unit
# module against its RTL, and the top with the units as boxes on both sides
HOME_UNITS := $(SYNTH_HOME_KEEP)
HOME_UNITS_SYNTH = $(PNR_BUILD)/home_units/synth
HOME_UNITS_NETLIST ?= $(PNR_NETLIST_home_units)
HOME_UNITS_EQ_DIR = $(BUILD)/eq_home_units
HOME_UNIT_CHECKS := $(HOME_UNITS:%=eq-routed-home-unit-%)

PNR_TOP_home_units := bn_home
PNR_CONFIG_home_units := syn/config_home_units.mk
PNR_FLOW_OPTIONS_home_units := POST_SYNTH_TCL=$(abspath tools/home_units_hook.tcl)
PNR_NETLIST_home_units := $(PNR_BUILD)/home_units/bn_home.v

# units without a reset input
HOME_UNITS_UNRESET := bn_home_sf

# The write data of the line buffer's macros comes from a mux that the netlist builds of AND-OR
# gates, which the control rule takes for a possible pulse on a macro pin. That pin is data,
# sampled at wclk and timed against it by the layout at both corners, so the rule is left off
# for this unit.
HOME_UNITS_NO_CONTROL_RULE := bn_home_lbuf

.PHONY: pnr-home_units pnr-synth-home_units pnr-flow-home_units
.PHONY: eq-routed-home-units eq-routed-home-top $(HOME_UNIT_CHECKS)

# Each unit keeps the ports of its text and is built where it stands, with the times of the whole
# home, so that paths across several units are timed as one.
pnr-synth-home_units: $(SLOW_LIB_FILES) $(HOME_MACRO_LIB_FILES)
	$(call synthesize_groups,$(HOME_UNITS_SYNTH),bn_home,,syn/bn_home.sdc,rtl/home/home.f, \
	  -in_place $(HOME_UNITS),,$(HOME_MACRO_LIB_FILES))

pnr-flow-home_units:
	rm -rf $(call pnr_flow_dir,home_units) $(PNR_NETLIST_home_units) $(PNR_BUILD)/home_units/time.txt
	/usr/bin/time -f "flow run time %e s" -o $(PNR_BUILD)/home_units/time.txt $(call pnr_flow,home_units)
	cp $(call pnr_results,home_units)/6_final.v $(PNR_NETLIST_home_units)

pnr-home_units: pnr-synth-home_units
	$(MAKE) pnr-flow-home_units
	python3 syn/check_layout.py $(PNR_BUILD)/home_units

eq-routed-home-units: $(HOME_UNIT_CHECKS) eq-routed-home-top

$(HOME_UNIT_CHECKS): EQ_MACRO_LIBS = $(HOME_MACRO_LIB_FILES)
$(HOME_UNIT_CHECKS): eq-routed-home-unit-%: $(SLOW_LIB_FILES) $(HOME_MACRO_LIB_FILES)
	@mkdir -p $(HOME_UNITS_EQ_DIR)
	awk -v name=$* '$$1 == "module" { keep = ($$2 == name || index($$2, name "(") == 1) } keep' \
	  $(HOME_UNITS_NETLIST) > $(HOME_UNITS_EQ_DIR)/$*.v
	grep -q '^endmodule' $(HOME_UNITS_EQ_DIR)/$*.v
	EQ_NO_RESET=$(if $(filter $*,$(HOME_UNITS_UNRESET)),1,0) \
	  EQ_JOB_KEYS="$(if $(filter $*,$(HOME_UNITS_NO_CONTROL_RULE)),control_rule: off)" \
	  $(EQ_RUN) $(HOME_UNITS_EQ_DIR)/$* $* $(HOME_UNITS_EQ_DIR)/$*.v "" "" \
	  rtl/home/home.f

# The unit modules are taken out of the netlist, so that the boxes of the reference stand in for
# them under the same names.
eq-routed-home-top: $(SLOW_LIB_FILES)
	@mkdir -p $(HOME_UNITS_EQ_DIR)
	awk '$$1 == "module" { keep = ($$2 == "bn_home" || index($$2, "bn_home(") == 1) } keep' \
	  $(HOME_UNITS_NETLIST) > $(HOME_UNITS_EQ_DIR)/top.v
	grep -q '^endmodule' $(HOME_UNITS_EQ_DIR)/top.v
	EQ_REF_OPTIONS="$(HOME_UNITS:%=--blackbox %)" \
	  $(EQ_RUN) $(HOME_UNITS_EQ_DIR)/top bn_home $(HOME_UNITS_EQ_DIR)/top.v "" "" rtl/home/home.f
