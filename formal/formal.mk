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
  noc:drain_long \
  noc:drain_reach \
  noc:drain_deep \
  noc:drain_body_reach \
  noc:mcast \
  noc:mcast_reach \
  noc:mcast_stall \
  noc:mcast_stall_reach

.PHONY: formal formal-mesh

# A mesh job holds about 3.5 GB, so FORMAL_MESH_PAR of them run side by side.
FORMAL_MESH_PAR ?= 1

formal: JOBS_LIST = $(FORMAL_JOBS)
formal: FORMAL_PAR = 1
formal-mesh: JOBS_LIST = $(FORMAL_MESH_JOBS)
formal-mesh: FORMAL_PAR = $(FORMAL_MESH_PAR)
formal-mesh: FORMAL_TIME_LIMIT = 1800

# every job runs even when one fails, and the target fails if any did
formal formal-mesh:
	@mkdir -p $(FORMAL_DIR)
	@printf '%s\n' $(JOBS_LIST) | xargs -P $(FORMAL_PAR) -I @ sh -c \
	  'job=@; formal/run_job.sh formal/$${job%%:*}.sby $${job##*:} $(FORMAL_DIR) $(FORMAL_TIME_LIMIT)'
