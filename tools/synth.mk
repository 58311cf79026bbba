# full mesh: each tile alone, then the top with the tiles as boxes
SYNTH_DIR = $(BUILD)/synth
SYNTH_NODES ?= $(shell seq 0 63)
SYNTH_TILE_KEEP := bn_router bn_ni bn_route_cfg
SYNTH_TOP_KEEP := bn_reconf bn_cfg_bcast bn_drain_tree bn_reset_sync
SYNTH_ROUTER_KEEP := bn_input_unit bn_fifo bn_alloc bn_rr_arb bn_output_unit bn_route_set

# synthesize_groups DIR TOP PARAMETERS SDC FILE_LIST KEEP BOXES [MACRO_LIBS]
synthesize_groups = mkdir -p $(1) && $(SYNTH) tools/synth_groups.tcl $(1) $(2) "$(3)" $(4) $(5) \
  "$(SLOW_LIB_FILES) $(8)" "$(DONT_USE_CELLS)" $(SYNTH_THREADS) "$(6)" "$(7)" > $(1)/synth.log 2>&1 \
  && grep '^worst slack:' $(1)/synth.log || { tail -n 20 $(1)/synth.log; exit 1; }

.PHONY: synth

# The router is synthesized once more with its units kept, for their cell counts only. Keeping
# them costs area and slack, so the mesh figures come from the tile runs.
synth: $(SLOW_LIB_FILES)
	@start=$$(date +%s); \
	for node in $(SYNTH_NODES); do \
	  printf 'tile %s: ' $$node; \
	  $(call synthesize_groups,$(SYNTH_DIR)/tile_$$node,bn_tile,NODE_ID=$$node,syn/bn_tile.sdc,rtl/bn_noc.f,$(SYNTH_TILE_KEEP),); \
	done; \
	printf 'top: '; \
	$(call synthesize_groups,$(SYNTH_DIR)/top,bn_noc,,syn/bn_noc.sdc,rtl/bn_noc.f,$(SYNTH_TOP_KEEP),bn_tile); \
	printf 'router units: '; \
	$(call synthesize_groups,$(SYNTH_DIR)/router_units,bn_router,NODE_ID=$(ROUTER_NODE),syn/bn_router.sdc,rtl/router/router.f,$(SYNTH_ROUTER_KEEP),); \
	$(SYNTH) tools/synth_summary.tcl $(SYNTH_DIR)/summary.rpt \
	  $(SYNTH_NODES:%=$(SYNTH_DIR)/tile_%) $(SYNTH_DIR)/top > $(SYNTH_DIR)/summary.log 2>&1; \
	status=$$?; \
	cat $(SYNTH_DIR)/summary.rpt; \
	grep 'missing slack' $(SYNTH_DIR)/summary.log; \
	echo "run time: $$(( $$(date +%s) - start )) s"; \
	exit $$status

# home node, with the RAMs as macros and its units kept
SYNTH_HOME_DIR = $(BUILD)/synth_home
HOME_MACRO_NAMES := fakeram_256x128 fakeregfile_128x64 fakeregfile_32x46
HOME_MACRO_LIB_FILES := $(HOME_MACRO_NAMES:%=$(BUILD)/lib/%.lib)
SYNTH_HOME_KEEP := bn_reset_sync bn_home_intake bn_home_tt bn_home_dir bn_home_sf bn_home_snoop \
  bn_home_rsp_in bn_home_rsp_out bn_home_lbuf bn_home_mem bn_home_regs

.PHONY: synth-home

# The macro libraries count time in ns and the cells in ps. They are read last, because the first
# library read sets the units of the whole run.
synth-home: $(SLOW_LIB_FILES) $(HOME_MACRO_LIB_FILES)
	@printf 'home: '; \
	$(call synthesize_groups,$(SYNTH_HOME_DIR),bn_home,,syn/bn_home.sdc,rtl/home/home.f, \
	  $(SYNTH_HOME_KEEP),,$(HOME_MACRO_LIB_FILES)); \
	cat $(SYNTH_HOME_DIR)/groups.rpt; \
	$(call check_slack,$(SYNTH_HOME_DIR)/synth.log)

# die-to-die adapter, with the TX queue and replay buffer as macros and its units kept
SYNTH_D2D_DIR = $(BUILD)/synth_d2d
D2D_MACRO_NAMES := fakeregfile_64x64 fakeram_32x46
D2D_MACRO_LIB_FILES := $(D2D_MACRO_NAMES:%=$(BUILD)/lib/%.lib)
SYNTH_D2D_KEEP := bn_reset_sync_clk bn_d2d_txq bn_d2d_tx bn_d2d_lanes bn_d2d_rx bn_d2d_ctl bn_d2d_regs

.PHONY: synth-d2d

synth-d2d: $(SLOW_LIB_FILES) $(D2D_MACRO_LIB_FILES)
	@printf 'd2d: '; \
	$(call synthesize_groups,$(SYNTH_D2D_DIR),bn_d2d,,syn/bn_d2d.sdc,rtl/d2d/d2d.f, \
	  $(SYNTH_D2D_KEEP),,$(D2D_MACRO_LIB_FILES)); \
	cat $(SYNTH_D2D_DIR)/groups.rpt; \
	$(call check_slack,$(SYNTH_D2D_DIR)/synth.log)
