# =============================================================================
# bench.mk : three-socket mesh bench
# =============================================================================

TESTS   += test-mesh
BENCHES += test-mesh test-mesh-long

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

# runs are named build.test.seed
mesh_name = $(subst $(eval) ,.,$(wordlist 1,3,$(subst :, ,$1)))
mesh_find = $(firstword $(foreach run,$2,$(if $(filter $1,$(call mesh_name,$(run))),$(run))))
mesh_rc   = $(foreach run,$1,$(MESH_DIR)/$(call mesh_name,$(run)).rc)
mesh_sim  = $(SIM) -f $(MESH_F) $(SIM_TOP) tb_mesh $(SIM_SEED) $(word 3,$(subst :, ,$1)) \
            +test=$(word 2,$(subst :, ,$1)) $2 $(wordlist 4,9,$(subst :, ,$1))

$(MESH_DIR)/%.rc: FORCE
	@test -f $(THC_ROOT)/rtl/thc_full.f || { echo "rtl/thc_full.f missing" > $(MESH_DIR)/$*.log; exit 0; }
	$(call sim_run,$(MESH_DIR)/$*.log,$(MESH_DIR),$(if $(call mesh_find,$*,$(MESH_RUNS)),\
	  $(call mesh_sim,$(call mesh_find,$*,$(MESH_RUNS)),$(MESH_ARGS)),\
	  $(call mesh_sim,$(call mesh_find,$*,$(MESH_LONG_RUNS)),$(MESH_LONG_ARGS))))

.PHONY: test-mesh test-mesh-long

# $(call mesh_check,RUNS,NAME)
define mesh_check
@status=0; \
for run in $1; do \
  build=$$(echo $$run | cut -d: -f1); test=$$(echo $$run | cut -d: -f2); \
  seed=$$(echo $$run | cut -d: -f3); name=$(MESH_DIR)/$$build.$$test.$$seed; \
  figures=$$(grep -E '^reference:' $$name.log 2>/dev/null | tail -n 1 | sed 's/^reference: //'); \
  python3 $(THC_ROOT)/dv/common/run_check.py --known $(MESH_KNOWN) --key $$build:$$test:$$seed \
    --log $$name.log --rc $$name.rc --result $$test --label "$$test ($$build, seed $$seed)" \
    --note "$$figures" || status=1; \
done; \
$(call bench_close,$2,$(call mesh_rc,$1))
endef

check-test-mesh: $(call mesh_rc,$(MESH_RUNS))
	$(call mesh_check,$(MESH_RUNS),test-mesh)

check-test-mesh-long: $(call mesh_rc,$(MESH_LONG_RUNS))
	$(call mesh_check,$(MESH_LONG_RUNS),test-mesh-long)
