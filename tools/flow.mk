# simulator: tools/sim.sh FILELIST TOP SEED [WORDS...]
SIM := tools/sim.sh
SIM_VERSION_CMD := poppy --version

# synthesis
SYNTH := gatesyn
SYNTH_THREADS ?= 2

ELAB_OPTIONS := --rules chip --no-latches

# the macro models are read as trusted files, since synthesis takes the macros as black boxes
elab-home:
	$(SYNTH) lint $(ELAB_OPTIONS) --top bn_home $(RAM_MODELS:%=--ours %) -f rtl/home/home.f
	$(SYNTH) lint $(ELAB_OPTIONS) --top bn_home $(HOME_SMALL) $(RAM_MODELS:%=--ours %) -f rtl/home/home.f

elab-d2d:
	$(SYNTH) lint $(ELAB_OPTIONS) --top bn_d2d $(RAM_MODELS:%=--ours %) -f rtl/d2d/d2d.f
	$(SYNTH) lint $(ELAB_OPTIONS) --top bn_d2d $(D2D_SMALL) $(RAM_MODELS:%=--ours %) -f rtl/d2d/d2d.f

elab-%:
	$(SYNTH) lint $(ELAB_OPTIONS) --top bn_noc $(MESH_$*) -f rtl/bn_noc.f

# synthesize DIR TOP PARAMETERS SDC FILE_LIST
synthesize = mkdir -p $(1) && $(SYNTH) tools/synth.tcl $(1) $(2) "$(3)" $(4) $(5) \
  "$(SLOW_LIB_FILES)" "$(DONT_USE_CELLS)" $(SYNTH_THREADS)

# check_slack LOG, which fails on a negative or missing worst slack
check_slack = awk '/^worst slack:/ { found = 1; if ($$3 < 0) { print "negative slack"; exit 1 } } \
  END { if (!found) { print "missing slack"; exit 1 } }' $(1)

SYNTH_ROUTER_DIR = $(BUILD)/synth_router

synth-router-run: $(SLOW_LIB_FILES)
	@$(call synthesize,$(SYNTH_ROUTER_DIR),bn_router,NODE_ID=$(ROUTER_NODE),syn/bn_router.sdc,rtl/router/router.f) \
	  > $(SYNTH_ROUTER_DIR)/synth.log 2>&1 || { tail -n 20 $(SYNTH_ROUTER_DIR)/synth.log; exit 1; }
	@grep '^worst slack:' $(SYNTH_ROUTER_DIR)/synth.log; \
	$(call check_slack,$(SYNTH_ROUTER_DIR)/synth.log)

check-tools:
	@for tool in poppy gatesyn; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool (it comes with the machine)"; exit 1; }; \
	done
