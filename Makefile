BUILD ?= build/make
ROUTER_NODE ?= 21
JOBS ?= 3

MESH_4x4x4 := -GMESH_X=4 -GMESH_Y=4 -GMESH_Z=4
MESH_2x2x2 := -GMESH_X=2 -GMESH_Y=2 -GMESH_Z=2
SLANG_MESH_4x4x4 := -G MESH_X=4 -G MESH_Y=4 -G MESH_Z=4
SLANG_MESH_2x2x2 := -G MESH_X=2 -G MESH_Y=2 -G MESH_Z=2

VERILATOR_LINT := verilator --lint-only -Wall rtl/lint/verilator.vlt
SLANG := slang -q

HOME_SMALL := -GSETS=2 -GWAYS=2 -GMAX_OUT=1 -GTT_ENTRIES=4 -GTT_BINV_KEEP=1
SLANG_HOME_SMALL := -G SETS=2 -G WAYS=2 -G MAX_OUT=1 -G TT_ENTRIES=4 -G TT_BINV_KEEP=1
D2D_SMALL := -GFLIT_W=8 -GSEQ_W=3 -GREPLAY_DEPTH=4 -GTXQ_DEPTH=8 -GLANES=56 -GLANE_GROUPS=2 \
  -GGROUP_SPARES=2 -GPATTERN_CYCLES=16
SLANG_D2D_SMALL := $(subst -G,-G ,$(D2D_SMALL))
RAM_MODELS := $(filter-out +%,$(shell cat dv/ram/ram_models.f))

# slow-corner standard cells of the ASAP7 PDK
FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIB_NAMES := \
  asap7sc7p5t_AO_RVT_SS_nldm_211120 \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122 \
  asap7sc7p5t_OA_RVT_SS_nldm_211120 \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120 \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123
SLOW_LIB_FILES := $(SLOW_LIB_NAMES:%=$(BUILD)/lib/%.lib)
DONT_USE_CELLS := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

include tools/flow.mk
include tools/synth.mk
include tools/pnr.mk
include tools/signoff.mk
include tools/eq_noc2_tiles.mk
include tools/d2d.mk
include formal/formal.mk
include dv/coverage/coverage.mk

.PHONY: lint lint-mesh test elab synth-router model check-tools mutants

# Verilator takes about a minute on the whole 2x2x2 mesh but needs many minutes and gigabytes at
# 4x4x4, where every tile is its own parameter set, so CI lints one interior and one corner tile and
# the controller with its two trees at that size, and leaves the whole mesh to lint-mesh.
lint:
	$(VERILATOR_LINT) --top-module bn_noc $(MESH_2x2x2) -f rtl/bn_noc.f
	$(VERILATOR_LINT) --top-module bn_tile $(MESH_4x4x4) -GNODE_ID=$(ROUTER_NODE) -f rtl/bn_noc.f
	$(VERILATOR_LINT) --top-module bn_tile $(MESH_4x4x4) -GNODE_ID=0 -f rtl/bn_noc.f
	$(VERILATOR_LINT) --top-module bn_reconf $(MESH_4x4x4) -f rtl/ctrl/ctrl.f
	$(VERILATOR_LINT) --top-module bn_cfg_bcast $(MESH_4x4x4) -f rtl/ctrl/ctrl.f
	$(VERILATOR_LINT) --top-module bn_drain_tree $(MESH_4x4x4) -f rtl/ctrl/ctrl.f
	$(VERILATOR_LINT) --top-module bn_router -GNODE_ID=$(ROUTER_NODE) -f rtl/router/router.f
	$(SLANG) --top bn_noc $(SLANG_MESH_4x4x4) -f rtl/bn_noc.f -f rtl/checkers.f
	$(SLANG) --top bn_noc $(SLANG_MESH_2x2x2) -f rtl/bn_noc.f -f rtl/checkers.f
	$(SLANG) --top bn_router -G NODE_ID=$(ROUTER_NODE) -f rtl/router/router.f
	$(VERILATOR_LINT) --top-module bn_home -f rtl/home/home.f -f dv/ram/ram_models.f
	$(VERILATOR_LINT) --top-module bn_home $(HOME_SMALL) -f rtl/home/home.f -f dv/ram/ram_models.f
	$(SLANG) --top bn_home -f rtl/home/home.f -f rtl/home/home_checkers.f -f dv/ram/ram_models.f
	$(SLANG) --top bn_home $(SLANG_HOME_SMALL) -f rtl/home/home.f -f rtl/home/home_checkers.f -f dv/ram/ram_models.f
	$(VERILATOR_LINT) --top-module bn_d2d -f rtl/d2d/d2d.f -f dv/ram/ram_models.f
	$(VERILATOR_LINT) --top-module bn_d2d $(D2D_SMALL) -f rtl/d2d/d2d.f -f dv/ram/ram_models.f
	$(SLANG) --top bn_d2d -f rtl/d2d/d2d.f -f rtl/d2d/d2d_checkers.f -f dv/ram/ram_models.f
	$(SLANG) --top bn_d2d $(SLANG_D2D_SMALL) -f rtl/d2d/d2d.f -f rtl/d2d/d2d_checkers.f -f dv/ram/ram_models.f

lint-mesh:
	$(VERILATOR_LINT) --top-module bn_noc $(MESH_4x4x4) -f rtl/bn_noc.f

test:
	SIM=$(SIM) SIM_CACHE=$(BUILD)/sim_cache JOBS=$(JOBS) bash dv/run_tests.sh $(BUILD)/test

elab: elab-4x4x4 elab-2x2x2 elab-home elab-d2d

synth-router: synth-router-run

$(BUILD)/lib/%.lib:
	@mkdir -p $(@D)
	@if [ -f $(ASAP7_LIB_DIR)/$*.lib.gz ]; then gzip -dc $(ASAP7_LIB_DIR)/$*.lib.gz > $@; \
	else cp $(ASAP7_LIB_DIR)/$*.lib $@; fi

# units whose mutants run in CI
MUTANT_UNITS ?= input_unit alloc router planner ni ctrl \
  home_intake home_tt home_dir home_snoop home_rsp_in home_rsp_out home_mem home_lbuf home_regs \
  d2d_txq d2d_tx d2d_lanes d2d_rx d2d_ctl d2d_regs

mutants:
	JOBS=$(JOBS) bash dv/mutants/run.sh $(MUTANT_UNITS)

model:
	if [ -x model/run.sh ]; then model/run.sh; else $(MAKE) -C model; fi
