# =============================================================================
# bench.mk : three-socket mesh bench
# =============================================================================

TESTS += test-mesh

MESH_DIR   := $(THC_ROOT)/build/test/mesh
MESH_F     := $(THC_ROOT)/dv/mesh/tb_mesh.f
MESH_KNOWN := $(THC_ROOT)/dv/mesh/known_failures

# build:test:seed[:plusargs], one log each. The short runs end a hang after
# 3,000 quiet cycles and the long ones after 20,000, past the default snoop
# timeout. Lane faults hit 10% of flits in the short run and 1% in the long.
# The corrupt run flips a data bit at a die port and passes only when the
# reference model reports that line. The fault_kill and kill_fault runs put
# a 1% lane fault on plane 1 of sockets 0 and 1 before or after plane 0 of
# that pair is killed, and kill_among_faults faults the other two pairs.
MESH_ARGS ?= +traffic=2000 +stall=3000 +drain=10000
MESH_RUNS ?= full:lane_faults:3:+fault_ppm=100000 \
             full:random:1 \
             full:plane_kill:2 \
             full:reset_socket:4 \
             full:corrupt:5 \
             full:fault_kill_ones:21 \
             full:kill_fault_trans:24 \
             full:peer_lost_wb_queue:6

MESH_LONG_ARGS ?= +traffic=20000 +stall=20000 +drain=40000
MESH_LONG_RUNS ?= full:lane_faults:14 \
                  full:random:11 \
                  full:random:12 \
                  full:plane_kill:13 \
                  full:reset_socket:15 \
                  full:fault_kill_ones:41 \
                  full:fault_kill_trans:42 \
                  full:kill_fault_ones:43 \
                  full:kill_fault_trans:44 \
                  full:kill_among_faults:45

# two simulations at a time
MESH_JOBS ?= 2

.PHONY: test-mesh test-mesh-long

# $(call mesh_runs,RUNS,ARGS,NAME)
define mesh_runs
@mkdir -p $(MESH_DIR)
@test -f $(THC_ROOT)/rtl/thc_full.f || { echo "FAIL $3: rtl/thc_full.f missing"; exit 1; }
@for run in $1; do \
  test=$$(echo $$run | cut -d: -f2); seed=$$(echo $$run | cut -d: -f3); \
  extra=$$(echo $$run | cut -s -d: -f4- | tr : ' '); \
  log=$(MESH_DIR)/$$(echo $$run | cut -d: -f1-3 | tr : .).log; \
  (cd $(MESH_DIR) && $(SIM) -f $(MESH_F) $(SIM_TOP) tb_mesh $(SIM_SEED) $$seed +test=$$test $2 $$extra; \
   echo "exit $$?") > $$log 2>&1 & \
  while [ $$(jobs -r | wc -l) -ge $(MESH_JOBS) ]; do sleep 1; done; \
done; wait
@status=0; \
for run in $1; do \
  build=$$(echo $$run | cut -d: -f1); test=$$(echo $$run | cut -d: -f2); \
  seed=$$(echo $$run | cut -d: -f3); log=$(MESH_DIR)/$$(echo $$run | cut -d: -f1-3 | tr : .).log; \
  rc=$$(sed -n 's/^exit \([0-9]*\)$$/\1/p' $$log | tail -n 1); \
  result=$$(grep -E "^(PASS|FAIL) $$test" $$log | tail -n 1); \
  figures=$$(grep -E '^reference:' $$log | tail -n 1 | sed 's/^reference: //'); \
  known=$$(grep -v '^#' $(MESH_KNOWN) | grep -c "^$$build:$$test:$$seed " || true); \
  if [ "$$rc" = 0 ] && [ "$$result" = "PASS $$test" ]; then \
    if [ $$known -ne 0 ]; then \
      echo "XPASS $$test ($$build, seed $$seed): listed in $(notdir $(MESH_KNOWN)) but passes"; status=1; \
    else \
      echo "PASS $$test ($$build, seed $$seed): $$figures"; \
    fi; \
  elif [ $$known -ne 0 ]; then \
    echo "XFAIL $$test ($$build, seed $$seed): known issue, $${result:-no result line}, exit $${rc:-none}"; \
  else \
    echo "FAIL $$test ($$build, seed $$seed): $${result:-no result line}, exit $${rc:-none}, see $$log"; \
    status=1; \
  fi; \
done; \
if [ $$status -eq 0 ]; then echo "PASS $3"; else echo "FAIL $3"; fi; \
exit $$status
endef

test-mesh:
	$(call mesh_runs,$(MESH_RUNS),$(MESH_ARGS),test-mesh)

test-mesh-long:
	$(call mesh_runs,$(MESH_LONG_RUNS),$(MESH_LONG_ARGS),test-mesh-long)
