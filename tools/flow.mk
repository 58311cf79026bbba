# simulator: tools/sim.sh FILELIST TOP SEED [WORDS...]
SIM := tools/sim.sh
SIM_VERSION_CMD := poppy --version

# synthesis
SYNTH := gatesyn
SYNTH_THREADS ?= 2

ELAB_OPTIONS := --rules chip --no-latches

elab-%:
	$(SYNTH) lint $(ELAB_OPTIONS) --top bn_noc $(MESH_$*) -f rtl/bn_noc.f

synth-router-run: $(SLOW_LIB_FILES)
	mkdir -p $(BUILD)/synth_router
	$(SYNTH) tools/synth_router.tcl $(BUILD)/synth_router $(ROUTER_NODE) syn/bn_router.sdc \
	  rtl/router/router.f "$(SLOW_LIB_FILES)" "$(DONT_USE_CELLS)" $(SYNTH_THREADS)

check-tools:
	@for tool in poppy gatesyn; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool (it comes with the machine)"; exit 1; }; \
	done
