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

.PHONY: synth-noc eq eq-router eq-noc eq-routed gate

$(BUILD)/synth_router/bn_router.v: $(ROUTER_SOURCES) syn/bn_router.sdc $(SLOW_LIB_FILES)
	$(call synthesize,$(@D),bn_router,NODE_ID=$(ROUTER_NODE),syn/bn_router.sdc,rtl/router/router.f)

$(BUILD)/synth_noc/bn_noc.v: $(NOC_SOURCES) syn/bn_router.sdc $(SLOW_LIB_FILES)
	$(call synthesize,$(@D),bn_noc,$(GATE_MESH),syn/bn_router.sdc,rtl/bn_noc.f)

synth-noc: $(BUILD)/synth_noc/bn_noc.v

# equivalence of each netlist with its RTL
EQ_NAME ?= synth
EQ_RUN = EQ_LIBS="$(SLOW_LIB_FILES)" EQ_THREADS=$(EQ_THREADS) EQ_MEMORY_GB=$(EQ_MEMORY_GB) \
  EQ_WALL_S=$(EQ_WALL_S) bash tools/eq_run.sh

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
