# property proofs, included from the top Makefile
FORMAL_DIR ?= $(BUILD)/formal
FORMAL_TIME_LIMIT ?= 420

FORMAL_JOBS := \
  alloc:prove \
  alloc:cover \
  router:flow \
  router:bank \
  router:mark \
  router:cover \
  home:intake_prove \
  home:snoop_flow \
  home:snoop_flow_reach \
  home:snoop_popcount \
  home:core_pipe \
  home:core_floor \
  home:core_room \
  home:core_wake \
  home:core_lines \
  home:core_lines_reach \
  home:core_acks \
  home:core_acks_reach \
  home:core_cover \
  d2d:tx_prove \
  d2d:tx_crc \
  d2d:tx_cover \
  d2d:link_order \
  d2d:link_cover \
  d2d:link_bound \
  d2d:link_bound_reach \
  d2d:txq_prove \
  d2d:txq_cover \
  d2d:pair_credit \
  d2d:pair_cover \
  d2d:pair_down \
  d2d:pair_down_cover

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

# the home jobs that take longer than CI allows, at the small size
FORMAL_HOME_JOBS := \
  home:core_lines_deep \
  home:core_lines_any \
  home:core_acks_deep \
  home:core_ports \
  home:core_ports_reach \
  home:core_rsp_owed \
  home:core_wake_bound

# the adapter jobs that take longer than CI allows, at the small size
FORMAL_D2D_JOBS := \
  d2d:tx_crc_burst \
  d2d:link_bound_deep \
  d2d:pair_credit_deep \
  d2d:pair_down_deep

.PHONY: formal formal-mesh formal-home formal-d2d

# A mesh job holds about 3.5 GB, so FORMAL_MESH_PAR of them run side by side.
FORMAL_MESH_PAR ?= 1
FORMAL_HOME_PAR ?= 1
FORMAL_D2D_PAR ?= 1

formal: JOBS_LIST = $(FORMAL_JOBS)
formal: FORMAL_PAR = 1
formal-mesh: JOBS_LIST = $(FORMAL_MESH_JOBS)
formal-mesh: FORMAL_PAR = $(FORMAL_MESH_PAR)
formal-mesh: FORMAL_TIME_LIMIT = 1800
formal-home: JOBS_LIST = $(FORMAL_HOME_JOBS)
formal-home: FORMAL_PAR = $(FORMAL_HOME_PAR)
formal-home: FORMAL_TIME_LIMIT = 1800
formal-d2d: JOBS_LIST = $(FORMAL_D2D_JOBS)
formal-d2d: FORMAL_PAR = $(FORMAL_D2D_PAR)
formal-d2d: FORMAL_TIME_LIMIT = 1800

# every job runs even when one fails, and the target fails if any did
formal formal-mesh formal-home formal-d2d:
	@mkdir -p $(FORMAL_DIR)
	@printf '%s\n' $(JOBS_LIST) | xargs -P $(FORMAL_PAR) -I @ sh -c \
	  'job=@; formal/run_job.sh formal/$${job%%:*}.sby $${job##*:} $(FORMAL_DIR) $(FORMAL_TIME_LIMIT)'
