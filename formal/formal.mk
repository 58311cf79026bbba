# property proofs, included from the top Makefile
FORMAL_DIR ?= $(BUILD)/formal
FORMAL_TIME_LIMIT ?= 420

FORMAL_JOBS := \
  alloc:prove \
  alloc:cover \
  router:flow \
  router:bank \
  router:mark \
  router:cover

# the 2x2x2 mesh jobs take far longer and stay outside CI
FORMAL_MESH_JOBS := \
  noc:drain \
  noc:drain_reach \
  noc:drain_deep \
  noc:drain_body_reach \
  noc:mcast \
  noc:mcast_reach \
  noc:mcast_stall \
  noc:mcast_stall_reach

.PHONY: formal formal-mesh

formal: JOBS_LIST = $(FORMAL_JOBS)
formal-mesh: JOBS_LIST = $(FORMAL_MESH_JOBS)
formal-mesh: FORMAL_TIME_LIMIT = 1800

formal formal-mesh:
	@mkdir -p $(FORMAL_DIR)
	@failed=0; \
	for job in $(JOBS_LIST); do \
	  formal/run_job.sh formal/$${job%%:*}.sby $${job##*:} $(FORMAL_DIR) $(FORMAL_TIME_LIMIT) || failed=1; \
	done; \
	exit $$failed
