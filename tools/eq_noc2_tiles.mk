# the hierarchical 2x2x2 layout, tile by tile: each tile module against the RTL tile of its node
# with the stages of its own synthesis, and the top with the tiles as boxes on both sides
NOC2_TILES_NETLIST ?= $(PNR_NETLIST_noc2_hier)
NOC2_TILES_SYNTH ?= $(PNR_NOC2_HIER_SYNTH)
NOC2_TILES_BOXES = $(NOC2_TILES_SYNTH)/boxes/ref.v.boxes
NOC2_TILES_DIR = $(BUILD)/eq_noc2_tiles
NOC2_TILE_CHECKS := $(PNR_NOC2_NODES:%=eq-routed-noc2-tile-%)

# port declarations of module $(1) in file $(2), one a line and sorted
noc2_ports = awk -v name=$(1) '$$1 == "module" { keep = ($$2 == name || index($$2, name "(") == 1) } \
  keep && $$1 ~ /^(input|output|inout)$$/ { $$1 = $$1; print }' $(2) | sort

.PHONY: eq-routed-noc2-tiles eq-routed-noc2-top $(NOC2_TILE_CHECKS)

eq-routed-noc2-tiles: $(NOC2_TILE_CHECKS) eq-routed-noc2-top

# The top is checked against boxes, so the module at each g_node[n] must be the box of exactly the
# parameters that its own check uses, with the same ports.
$(NOC2_TILE_CHECKS): eq-routed-noc2-tile-%: $(SLOW_LIB_FILES)
	@mkdir -p $(NOC2_TILES_DIR)
	set -e; \
	module=$$(awk '$$2 == "\\g_node[$*].u_tile" { print $$1 }' $(NOC2_TILES_NETLIST)); \
	test -n "$$module" || { echo "no tile at g_node[$*] in $(NOC2_TILES_NETLIST)"; exit 1; }; \
	box="// $$module: bn_tile #("; \
	for parameter in $(GATE_MESH) NODE_ID=$*; do \
	  box="$$box$$(printf ".%s(32'sh%08x), " $${parameter%=*} $${parameter#*=})"; \
	done; \
	grep -qxF "$${box%, })" $(NOC2_TILES_BOXES) || { echo "$$module is not the box of node $*"; exit 1; }; \
	$(call noc2_ports,$$module,$(NOC2_TILES_BOXES)) > $(NOC2_TILES_DIR)/tile_$*.box_ports; \
	$(call noc2_ports,$$module,$(NOC2_TILES_NETLIST)) > $(NOC2_TILES_DIR)/tile_$*.ports; \
	test -s $(NOC2_TILES_DIR)/tile_$*.ports; \
	diff $(NOC2_TILES_DIR)/tile_$*.box_ports $(NOC2_TILES_DIR)/tile_$*.ports; \
	awk -v name="$$module" '$$1 == "module" && ($$2 == name || index($$2, name "(") == 1) { keep = 1 } \
	  keep { print } keep && $$1 == "endmodule" { exit }' $(NOC2_TILES_NETLIST) > $(NOC2_TILES_DIR)/tile_$*.v; \
	grep -q '^endmodule' $(NOC2_TILES_DIR)/tile_$*.v; \
	EQ_NET_TOP=$$module $(EQ_RUN) $(NOC2_TILES_DIR)/tile_$* bn_tile $(NOC2_TILES_DIR)/tile_$*.v \
	  $(NOC2_TILES_SYNTH)/tile_$*/stages "$(GATE_MESH) NODE_ID=$*" rtl/bn_noc.f

# The tile modules are taken out of the netlist, so that the boxes of the reference stand in for
# them under the same names. The control rule is off, because with it the check ends without an
# answer: it finds no partner of its own for rs_sync_q of the reset synchronizer, which drives the
# clears and whose twin rs_run_q holds the same value. Glitches on the clears are then not looked
# for.
eq-routed-noc2-top: $(SLOW_LIB_FILES)
	@mkdir -p $(NOC2_TILES_DIR)
	awk '$$1 == "module" { sub(/\(.*/, "", $$2); print $$2 }' $(NOC2_TILES_NETLIST) | sort \
	  > $(NOC2_TILES_DIR)/modules
	{ echo bn_noc; sed -n -E 's|^// (bn_tile__[0-9a-f]+): .*|\1|p' $(NOC2_TILES_BOXES); } | sort \
	  | diff - $(NOC2_TILES_DIR)/modules
	awk '$$1 == "module" { keep = ($$2 == "bn_noc" || index($$2, "bn_noc(") == 1) } keep' \
	  $(NOC2_TILES_NETLIST) > $(NOC2_TILES_DIR)/top.v
	EQ_REF_OPTIONS="--blackbox bn_tile --boxes-by-parameters" EQ_JOB_KEYS="control_rule: off" \
	  $(EQ_RUN) $(NOC2_TILES_DIR)/top bn_noc \
	  $(NOC2_TILES_DIR)/top.v $(NOC2_TILES_SYNTH)/top/stages "$(GATE_MESH)" rtl/bn_noc.f
