# adapter sign-off: equivalence of the synthesized and routed netlists with the RTL, macros at
# their pins, and the gate-level test
D2D_NETLIST ?= $(SYNTH_D2D_DIR)/bn_d2d.v
D2D_STAGES ?= $(SYNTH_D2D_DIR)/stages
GATE_D2D_NETLIST ?= $(SYNTH_D2D_DIR)/bn_d2d.v
GATE_D2D_TEST ?= gate_mix
GATE_D2D_SEED ?= 1
GATE_D2D_DIR = $(BUILD)/gate_d2d

D2D_SOURCES := $(filter %.v,$(shell cat rtl/d2d/d2d.f)) $(wildcard rtl/d2d/include/*.vh)

.PHONY: eq-d2d eq-routed-d2d gate-d2d

$(SYNTH_D2D_DIR)/bn_d2d.v: $(D2D_SOURCES) syn/bn_d2d.sdc $(SLOW_LIB_FILES) $(D2D_MACRO_LIB_FILES)
	$(MAKE) synth-d2d

# eq_d2d NAME NETLIST STAGES. The whole adapter is checked with the control rule off, because
# the rule finds no partner of its own for the reset synchronizer's rs_sync_q, which takes rst_n
# as data and has no reset.
eq_d2d = EQ_JOB_KEYS="control_rule: off" $(EQ_RUN) $(BUILD)/eq_d2d_$(1) bn_d2d $(2) $(3) "" \
  rtl/d2d/d2d.f

# The macros stay cells of their libraries in the reference as well, so that the check compares
# them at their pins.
eq-d2d eq-routed-d2d: EQ_MACRO_LIBS = $(D2D_MACRO_LIB_FILES)

eq-d2d: $(D2D_NETLIST) $(SLOW_LIB_FILES) $(D2D_MACRO_LIB_FILES)
	$(call eq_d2d,synth,$(D2D_NETLIST),$(D2D_STAGES))

eq-routed-d2d: $(SLOW_LIB_FILES) $(D2D_MACRO_LIB_FILES)
	@test -f $(PNR_NETLIST_d2d) || { echo "no routed netlist of the adapter in $(PNR_BUILD)"; exit 1; }
	$(call eq_d2d,routed,$(PNR_NETLIST_d2d),$(PNR_BUILD)/d2d/synth/stages)

# the standalone test on the adapter netlist at both ends of the bond, four-state from X with the
# cell and RAM models untimed, the netlist renamed so that dv/gate/bn_d2d.sv can stand in for the
# RTL top with its parameters
gate-d2d: $(GATE_D2D_NETLIST)
	@mkdir -p $(GATE_D2D_DIR)
	sed -E 's/^module bn_d2d\b/module bn_d2d_netlist/' $(GATE_D2D_NETLIST) \
	  > $(GATE_D2D_DIR)/bn_d2d_netlist.v
	grep -q '^module bn_d2d_netlist\b' $(GATE_D2D_DIR)/bn_d2d_netlist.v
	printf '%s\n' -nospecify "-f dv/gate/gate_d2d.f" $(foreach model,$(CELL_MODELS),"-v $(model)") \
	  $(GATE_D2D_DIR)/bn_d2d_netlist.v "-f dv/d2d/tb/tb.f" > $(GATE_D2D_DIR)/gate.f
	@start=$$(date +%s); \
	$(SIM) $(GATE_D2D_DIR)/gate.f tb_d2d $(GATE_D2D_SEED) +TEST=$(GATE_D2D_TEST) \
	  +SEED=$(GATE_D2D_SEED) > $(GATE_D2D_DIR)/$(GATE_D2D_TEST).log 2>&1; \
	  status=$$?; tail -n 20 $(GATE_D2D_DIR)/$(GATE_D2D_TEST).log; \
	  echo "run time: $$(( $$(date +%s) - start )) s"; \
	  [ $$status -eq 0 ] && \
	  grep -q "^TEST $(GATE_D2D_TEST) PASSED" $(GATE_D2D_DIR)/$(GATE_D2D_TEST).log

# the adapter with its units kept as modules through layout, checked unit by unit: each unit
# module against its RTL, and the top with the units as boxes on both sides
D2D_UNITS := $(SYNTH_D2D_KEEP)
D2D_UNITS_SYNTH = $(PNR_BUILD)/d2d_units/synth
D2D_UNITS_NETLIST ?= $(PNR_NETLIST_d2d_units)
D2D_UNITS_EQ_DIR = $(BUILD)/eq_d2d_units
D2D_UNIT_CHECKS := $(D2D_UNITS:%=eq-routed-d2d-unit-%)

PNR_TOP_d2d_units := bn_d2d
PNR_CONFIG_d2d_units := syn/config_d2d_units.mk
PNR_FLOW_OPTIONS_d2d_units := POST_SYNTH_TCL=$(abspath tools/home_units_hook.tcl)
PNR_NETLIST_d2d_units := $(PNR_BUILD)/d2d_units/bn_d2d.v

.PHONY: pnr-d2d_units pnr-synth-d2d_units pnr-flow-d2d_units
.PHONY: eq-routed-d2d-units eq-routed-d2d-top $(D2D_UNIT_CHECKS)

# Each unit keeps the ports of its text and is built where it stands, with the times of the whole
# adapter, so that paths across several units are timed as one.
pnr-synth-d2d_units: $(SLOW_LIB_FILES) $(D2D_MACRO_LIB_FILES)
	$(call synthesize_groups,$(D2D_UNITS_SYNTH),bn_d2d,,syn/bn_d2d.sdc,rtl/d2d/d2d.f, \
	  -in_place $(D2D_UNITS),,$(D2D_MACRO_LIB_FILES))

pnr-flow-d2d_units:
	rm -rf $(call pnr_flow_dir,d2d_units) $(PNR_NETLIST_d2d_units) $(PNR_BUILD)/d2d_units/time.txt
	/usr/bin/time -f "flow run time %e s" -o $(PNR_BUILD)/d2d_units/time.txt $(call pnr_flow,d2d_units)
	cp $(call pnr_results,d2d_units)/6_final.v $(PNR_NETLIST_d2d_units)

pnr-d2d_units: pnr-synth-d2d_units
	$(MAKE) pnr-flow-d2d_units
	python3 syn/check_layout.py $(PNR_BUILD)/d2d_units

eq-routed-d2d-units: $(D2D_UNIT_CHECKS) eq-routed-d2d-top

$(D2D_UNIT_CHECKS): EQ_MACRO_LIBS = $(D2D_MACRO_LIB_FILES)
$(D2D_UNIT_CHECKS): eq-routed-d2d-unit-%: $(SLOW_LIB_FILES) $(D2D_MACRO_LIB_FILES)
	@mkdir -p $(D2D_UNITS_EQ_DIR)
	awk -v name=$* '$$1 == "module" { keep = ($$2 == name || index($$2, name "(") == 1) } keep' \
	  $(D2D_UNITS_NETLIST) > $(D2D_UNITS_EQ_DIR)/$*.v
	grep -q '^endmodule' $(D2D_UNITS_EQ_DIR)/$*.v
	$(EQ_RUN) $(D2D_UNITS_EQ_DIR)/$* $* $(D2D_UNITS_EQ_DIR)/$*.v "" "" rtl/d2d/d2d.f

# The unit modules are taken out of the netlist, so that the boxes of the reference stand in for
# them under the same names.
eq-routed-d2d-top: $(SLOW_LIB_FILES)
	@mkdir -p $(D2D_UNITS_EQ_DIR)
	awk '$$1 == "module" { keep = ($$2 == "bn_d2d" || index($$2, "bn_d2d(") == 1) } keep' \
	  $(D2D_UNITS_NETLIST) > $(D2D_UNITS_EQ_DIR)/top.v
	grep -q '^endmodule' $(D2D_UNITS_EQ_DIR)/top.v
	EQ_REF_OPTIONS="$(D2D_UNITS:%=--blackbox %)" \
	  $(EQ_RUN) $(D2D_UNITS_EQ_DIR)/top bn_d2d $(D2D_UNITS_EQ_DIR)/top.v "" "" rtl/d2d/d2d.f
