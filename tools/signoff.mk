# equivalence and gate-level simulation
EQ_THREADS ?= 2
EQ_MEMORY_GB ?= 7
EQ_WALL_S ?= 3600
GATE_MESH := MESH_X=2 MESH_Y=2 MESH_Z=2
GATE_TEST ?= gate_mix
GATE_SEED ?= 2
CELL_MODEL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS = $(sort $(wildcard $(CELL_MODEL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(CELL_MODEL_DIR)/empty.v

# netlists under check, synthesized unless a routed one is given
ROUTER_NETLIST ?= $(BUILD)/synth_router/bn_router.v
ROUTER_STAGES ?= $(BUILD)/synth_router/stages
NOC_NETLIST ?= $(BUILD)/synth_noc/bn_noc.v
NOC_STAGES ?= $(BUILD)/synth_noc/stages
GATE_NETLIST ?= $(BUILD)/synth_noc/bn_noc.v

ROUTER_SOURCES := $(filter %.v,$(shell cat rtl/router/router.f)) $(wildcard rtl/include/*.vh)
NOC_SOURCES := $(filter %.v,$(shell cat rtl/bn_noc.f)) $(wildcard rtl/include/*.vh)

.PHONY: synth-noc eq eq-router eq-noc eq-routed gate eq-home eq-routed-home gate-home

$(BUILD)/synth_router/bn_router.v: $(ROUTER_SOURCES) syn/bn_router.sdc $(SLOW_LIB_FILES)
	$(call synthesize,$(@D),bn_router,NODE_ID=$(ROUTER_NODE),syn/bn_router.sdc,rtl/router/router.f)

$(BUILD)/synth_noc/bn_noc.v: $(NOC_SOURCES) syn/bn_router.sdc $(SLOW_LIB_FILES)
	$(call synthesize,$(@D),bn_noc,$(GATE_MESH),syn/bn_router.sdc,rtl/bn_noc.f)

synth-noc: $(BUILD)/synth_noc/bn_noc.v

# equivalence of each netlist with its RTL
EQ_NAME ?= synth
EQ_MACRO_LIBS ?=
EQ_RUN = EQ_LIBS="$(SLOW_LIB_FILES) $(EQ_MACRO_LIBS)" EQ_MACRO_LIBS="$(EQ_MACRO_LIBS)" \
  EQ_THREADS=$(EQ_THREADS) EQ_MEMORY_GB=$(EQ_MEMORY_GB) EQ_WALL_S=$(EQ_WALL_S) bash tools/eq_run.sh

eq: eq-router eq-noc

eq-router: $(ROUTER_NETLIST) $(SLOW_LIB_FILES)
	$(EQ_RUN) $(BUILD)/eq_router_$(EQ_NAME) bn_router $(ROUTER_NETLIST) $(ROUTER_STAGES) \
	  "NODE_ID=$(ROUTER_NODE)" rtl/router/router.f

eq-noc: $(NOC_NETLIST) $(SLOW_LIB_FILES)
	$(EQ_RUN) $(BUILD)/eq_noc_$(EQ_NAME) bn_noc $(NOC_NETLIST) $(NOC_STAGES) "$(GATE_MESH)" \
	  rtl/bn_noc.f

# the routed netlists of the layout, with the hints of their own synthesis
eq-routed:
	$(MAKE) eq EQ_NAME=routed \
	  ROUTER_NETLIST=$(PNR_NETLIST_router) ROUTER_STAGES=$(PNR_BUILD)/router/synth/stages \
	  NOC_NETLIST=$(PNR_NETLIST_noc2) NOC_STAGES=$(PNR_BUILD)/noc2/synth/stages

# top-level test on the 2x2x2 netlist, four-state from X with the cell models untimed, the netlist
# renamed so that dv/gate/bn_noc.sv can stand in for the RTL top with its parameters
gate: $(GATE_NETLIST)
	@mkdir -p $(BUILD)/gate
	sed -E 's/^module bn_noc\b/module bn_noc_netlist/' $(GATE_NETLIST) > $(BUILD)/gate/bn_noc_netlist.v
	grep -q '^module bn_noc_netlist\b' $(BUILD)/gate/bn_noc_netlist.v
	printf '%s\n' -nospecify "-f dv/gate/gate.f" $(foreach model,$(CELL_MODELS),"-v $(model)") \
	  $(BUILD)/gate/bn_noc_netlist.v "-f dv/tb/tb.f" > $(BUILD)/gate/gate.f
	$(SIM) $(BUILD)/gate/gate.f tb_top $(GATE_SEED) $(GATE_MESH:%=-G%) \
	  +TEST=$(GATE_TEST) +SEED=$(GATE_SEED) > $(BUILD)/gate/$(GATE_TEST).log 2>&1; \
	  status=$$?; tail -n 20 $(BUILD)/gate/$(GATE_TEST).log; \
	  [ $$status -eq 0 ] && grep -q "^TEST $(GATE_TEST) PASSED" $(BUILD)/gate/$(GATE_TEST).log

# home node at its default size, with the RAMs as macros
HOME_NETLIST ?= $(SYNTH_HOME_DIR)/bn_home.v
HOME_STAGES ?= $(SYNTH_HOME_DIR)/stages
GATE_HOME_NETLIST ?= $(SYNTH_HOME_DIR)/bn_home.v
GATE_HOME_TEST ?= gate_mix
GATE_HOME_SEED ?= 1
GATE_HOME_DIR = $(BUILD)/gate_home

HOME_SOURCES := $(filter %.v,$(shell cat rtl/home/home.f rtl/home/home_units.f)) \
  $(wildcard rtl/include/*.vh rtl/home/include/*.vh)

$(SYNTH_HOME_DIR)/bn_home.v: $(HOME_SOURCES) syn/bn_home.sdc $(SLOW_LIB_FILES) $(HOME_MACRO_LIB_FILES)
	$(MAKE) synth-home

# The macros stay cells of their libraries in the reference as well, so that the check compares
# them at their pins.
eq-home: EQ_MACRO_LIBS = $(HOME_MACRO_LIB_FILES)
eq-home: $(HOME_NETLIST) $(SLOW_LIB_FILES) $(HOME_MACRO_LIB_FILES)
	$(EQ_RUN) $(BUILD)/eq_home_$(EQ_NAME) bn_home $(HOME_NETLIST) $(HOME_STAGES) "" rtl/home/home.f

eq-routed-home:
	@test -n "$(PNR_NETLIST_home)" || { echo "no routed netlist of the home node is defined"; exit 1; }
	$(MAKE) eq-home EQ_NAME=routed \
	  HOME_NETLIST=$(PNR_NETLIST_home) HOME_STAGES=$(PNR_BUILD)/home/synth/stages

# the test on the home netlist, four-state from X with the cell and RAM models untimed, the
# netlist renamed so that dv/gate/bn_home.sv can stand in for the RTL top with its parameters
gate-home: $(GATE_HOME_NETLIST)
	@mkdir -p $(GATE_HOME_DIR)
	sed -E 's/^module bn_home\b/module bn_home_netlist/' $(GATE_HOME_NETLIST) \
	  > $(GATE_HOME_DIR)/bn_home_netlist.v
	grep -q '^module bn_home_netlist\b' $(GATE_HOME_DIR)/bn_home_netlist.v
	printf '%s\n' -nospecify "-f dv/gate/gate_home.f" $(foreach model,$(CELL_MODELS),"-v $(model)") \
	  $(GATE_HOME_DIR)/bn_home_netlist.v "-f dv/home/tb/tb.f" > $(GATE_HOME_DIR)/gate.f
	@start=$$(date +%s); \
	$(SIM) $(GATE_HOME_DIR)/gate.f tb_home $(GATE_HOME_SEED) +TEST=$(GATE_HOME_TEST) \
	  +SEED=$(GATE_HOME_SEED) > $(GATE_HOME_DIR)/$(GATE_HOME_TEST).log 2>&1; \
	  status=$$?; tail -n 20 $(GATE_HOME_DIR)/$(GATE_HOME_TEST).log; \
	  echo "run time: $$(( $$(date +%s) - start )) s"; \
	  [ $$status -eq 0 ] && grep -q "^TEST $(GATE_HOME_TEST) PASSED" $(GATE_HOME_DIR)/$(GATE_HOME_TEST).log
include tools/home_units.mk
