# layout of one router, the 2x2x2 mesh, the home node and the adapter under the stock flow
PNR_BUILD ?= build/pnr
PNR_DESIGNS ?= router noc2 home d2d
PNR_CORES ?= 3
OPENROAD_EXE ?= /usr/local/bin/laypnr

PNR_TOP_router := bn_router
PNR_PARAMETERS_router := NODE_ID=$(ROUTER_NODE)
PNR_FILES_router := rtl/router/router.f
PNR_SDC_router := syn/bn_router.sdc
PNR_CONFIG_router := syn/config.mk

PNR_TOP_noc2 := bn_noc
PNR_PARAMETERS_noc2 := MESH_X=2 MESH_Y=2 MESH_Z=2
PNR_FILES_noc2 := rtl/bn_noc.f
PNR_SDC_noc2 := syn/bn_router.sdc
PNR_CONFIG_noc2 := syn/config.mk

PNR_TOP_home := bn_home
PNR_PARAMETERS_home :=
PNR_FILES_home := rtl/home/home.f
PNR_SDC_home := syn/bn_home.sdc
PNR_CONFIG_home := syn/config_home.mk
PNR_MACRO_LIBS_home := $(HOME_MACRO_LIB_FILES)

PNR_TOP_d2d := bn_d2d
PNR_PARAMETERS_d2d :=
PNR_FILES_d2d := rtl/d2d/d2d.f
PNR_SDC_d2d := syn/bn_d2d.sdc
PNR_CONFIG_d2d := syn/config_d2d.mk
PNR_MACRO_LIBS_d2d := $(D2D_MACRO_LIB_FILES)

# the 2x2x2 mesh again with each tile a module of its own, for an equivalence check tile by tile
PNR_VARIANTS ?= noc2_hier
PNR_NOC2_NODES := 0 1 2 3 4 5 6 7

PNR_TOP_noc2_hier := bn_noc
PNR_PARAMETERS_noc2_hier := $(PNR_PARAMETERS_noc2)
PNR_CONFIG_noc2_hier := syn/config_noc2_hier.mk
PNR_FLOW_OPTIONS_noc2_hier := POST_SYNTH_TCL=$(abspath tools/keep_module_ports.tcl) \
  PRE_FLOORPLAN_TCL=$(abspath tools/keep_module_ports.tcl)

# routed netlists, read by the equivalence check
PNR_NETLIST_router := $(PNR_BUILD)/router/bn_router.v
PNR_NETLIST_noc2 := $(PNR_BUILD)/noc2/bn_noc.v
PNR_NETLIST_home := $(PNR_BUILD)/home/bn_home.v
PNR_NETLIST_d2d := $(PNR_BUILD)/d2d/bn_d2d.v
PNR_NETLIST_noc2_hier := $(PNR_BUILD)/noc2_hier/bn_noc.v

pnr_flow_dir = $(abspath $(PNR_BUILD)/$(1)/flow)
pnr_results = $(call pnr_flow_dir,$(1))/results/asap7/$(1)/base

pnr_flow = $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG_$(1))) \
  FLOW_HOME=$(FLOW_HOME) \
  WORK_HOME=$(call pnr_flow_dir,$(1)) \
  DESIGN_NAME=$(PNR_TOP_$(1)) \
  DESIGN_NICKNAME=$(1) \
  SYNTH_NETLIST_FILES=$(abspath $(PNR_BUILD)/$(1)/synth/$(PNR_TOP_$(1)).v) \
  OPENROAD_EXE=$(OPENROAD_EXE) \
  NUM_CORES=$(PNR_CORES) \
  $(PNR_FLOW_OPTIONS_$(1))

.PHONY: pnr $(PNR_DESIGNS:%=pnr-%) $(PNR_DESIGNS:%=pnr-synth-%) $(PNR_DESIGNS:%=pnr-flow-%)
.PHONY: $(PNR_VARIANTS:%=pnr-%) $(PNR_VARIANTS:%=pnr-synth-%) $(PNR_VARIANTS:%=pnr-flow-%)

# one layout at a time, and every design is tried even when one fails
pnr:
	@failed=0; \
	for design in $(PNR_DESIGNS); do \
	  $(MAKE) pnr-$$design || failed=1; \
	done; \
	exit $$failed

# Only the groups helper takes macro libraries. Its per-group report would be slow on the flat
# mesh, so designs without macros keep the plain helper.
$(PNR_DESIGNS:%=pnr-synth-%): pnr-synth-%: $(SLOW_LIB_FILES)
	$(if $(PNR_MACRO_LIBS_$*), \
	  $(call synthesize_groups,$(PNR_BUILD)/$*/synth,$(PNR_TOP_$*),$(PNR_PARAMETERS_$*),$(PNR_SDC_$*),$(PNR_FILES_$*),,,$(PNR_MACRO_LIBS_$*)), \
	  $(call synthesize,$(PNR_BUILD)/$*/synth,$(PNR_TOP_$*),$(PNR_PARAMETERS_$*),$(PNR_SDC_$*),$(PNR_FILES_$*)))

pnr-synth-home: $(HOME_MACRO_LIB_FILES)
pnr-synth-d2d: $(D2D_MACRO_LIB_FILES)

# Each tile is synthesized alone and the top with the tiles as boxes, as in make synth, so that
# every module of the joined netlist has the synthesis stages that its equivalence check needs.
PNR_NOC2_HIER_SYNTH = $(PNR_BUILD)/noc2_hier/synth

pnr-synth-noc2_hier: $(SLOW_LIB_FILES)
	@for node in $(PNR_NOC2_NODES); do \
	  echo "tile $$node"; \
	  $(call synthesize,$(PNR_NOC2_HIER_SYNTH)/tile_$$node,bn_tile,$(PNR_PARAMETERS_noc2) NODE_ID=$$node,syn/bn_tile.sdc,rtl/bn_noc.f) \
	    > $(PNR_NOC2_HIER_SYNTH)/tile_$$node.log 2>&1 || { tail -n 20 $(PNR_NOC2_HIER_SYNTH)/tile_$$node.log; exit 1; }; \
	  grep '^worst slack:' $(PNR_NOC2_HIER_SYNTH)/tile_$$node.log; \
	done
	$(call synthesize,$(PNR_NOC2_HIER_SYNTH)/top,bn_noc,$(PNR_PARAMETERS_noc2),syn/bn_noc.sdc,rtl/bn_noc.f) \
	  "" bn_tile > $(PNR_NOC2_HIER_SYNTH)/top.log 2>&1 || { tail -n 20 $(PNR_NOC2_HIER_SYNTH)/top.log; exit 1; }
	grep '^worst slack:' $(PNR_NOC2_HIER_SYNTH)/top.log
	mkdir -p $(PNR_NOC2_HIER_SYNTH)/boxes
	$(SYNTH) ref --top bn_noc $(PNR_PARAMETERS_noc2:%=-G %) --blackbox bn_tile --boxes-by-parameters \
	  -o $(PNR_NOC2_HIER_SYNTH)/boxes/ref.v -f rtl/bn_noc.f
	bash tools/join_tiles.sh $(PNR_NOC2_HIER_SYNTH)/bn_noc.v $(PNR_NOC2_HIER_SYNTH)/top/bn_noc.v \
	  $(PNR_NOC2_HIER_SYNTH)/boxes/ref.v.boxes $(PNR_NOC2_NODES:%=$(PNR_NOC2_HIER_SYNTH)/tile_%/bn_tile.v)

# a clean flow folder, so that no report of an earlier run is read
$(PNR_DESIGNS:%=pnr-flow-%) $(PNR_VARIANTS:%=pnr-flow-%): pnr-flow-%:
	rm -rf $(call pnr_flow_dir,$*) $(PNR_NETLIST_$*) $(PNR_BUILD)/$*/time.txt
	/usr/bin/time -f "flow run time %e s" -o $(PNR_BUILD)/$*/time.txt $(call pnr_flow,$*)
	cp $(call pnr_results,$*)/6_final.v $(PNR_NETLIST_$*)

$(PNR_DESIGNS:%=pnr-%) $(PNR_VARIANTS:%=pnr-%): pnr-%: pnr-synth-%
	$(MAKE) pnr-flow-$*
	python3 syn/check_layout.py $(PNR_BUILD)/$*
