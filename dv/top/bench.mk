# =============================================================================
# bench.mk : two-socket top-level bench
# =============================================================================

TESTS   += test-top test-top-failover
BENCHES += test-top test-top-failover test-top-extra test-top-model test-top-quick test-top-prelink \
           test-top-limit test-top-park test-top-snoop test-top-storm

TOP_DIR      := $(THC_ROOT)/build/test/top
TOP_FULL_F   := $(THC_ROOT)/dv/top/tb_top.f
TOP_REDUCED_F := $(THC_ROOT)/dv/top/tb_top_reduced.f
TOP_MODEL_F  := $(THC_ROOT)/dv/top/tb_top_model_check.f

# build:test:seed[:plusargs], one log each. The credit runs use up one link
# credit class of each stream, lane_train and lane_detect move lanes to the
# spare and to half width, and the sr8 runs measure the outcomes of design
# review SR-8 at the ports. The throughput runs warm up for
# 20,000 cycles and measure data slots busy over 100,000 by default. The
# target1_both and even_mix runs warm up for 30,000 and measure over 40,000,
# which cuts each run from 120,000 cycles of traffic to 70,000. On their
# seeds every printed figure of the shorter window was within 0.4 points of
# the 100,000-cycle figure (target1_both 0.2, even_mix 0.4, even_mix_both 0.4),
# and these runs sit 7 to 37 points below the 90% target. target1 keeps the
# full window: its socket 1 direction wanders between 89.6% and 98.1% over
# windows of 5,000 cycles of its measuring window and passes 3.8 points
# above the target. The train runs reset the bridges on each of a set of
# backplane wirings, drawn from the wiring seed, and need both planes up
# on both sides every time.
TOP_RUNS ?= full:smoke:1 \
            full:smoke_one_plane:1 \
            full:random:2 \
            full:random:3 \
            full:latency:4 \
            full:latency_snoop:4 \
            full:target1:5 \
            full:target1_both:5:+warmup=30000:+window=40000 \
            full:even_mix:6:+warmup=30000:+window=40000 \
            full:even_mix_both:6:+warmup=30000:+window=40000 \
            full:reset_mid_traffic:7 \
            full:reset_alone:61 \
            full:reset_first_access:61 \
            full:reset_peer_mid:62 \
            full:reset_ports_alone:71 \
            full:reset_ports_mid:72 \
            full:reset_ports_short:73 \
            full:reset_ports_cut:74 \
            reduced:reset_ports_mid:75 \
            full:retrain_alone:63 \
            full:retrain_mid:64 \
            full:plane_disable_mid:69 \
            full:plane_disable_alone:76 \
            full:dr1_wb_burst:8 \
            full:dr2_snp_id_reuse:9 \
            reduced:smoke:11 \
            reduced:random:12 \
            reduced:dr2_snp_id_reuse:13 \
            full:credit_req:81 \
            full:credit_snp:82 \
            full:credit_rsp:83 \
            full:credit_rdat:84 \
            full:credit_wdat:85 \
            reduced:credit_snp:82 \
            full:err_rsp:86 \
            full:lane_train:88 \
            full:lane_train_report:88 \
            full:lane_detect:89 \
            full:lane_detect_w512:89 \
            full:sr8_apb:92 \
            full:sr8_det_zero:93 \
            full:err_log:101 \
            full:latency_all:102 \
            reduced:latency_all:102 \
            full:train_sweep:121:+wiring_seed=121 \
            reduced:train_sweep:121:+wiring_seed=221 \
            full:train_traffic:122:+wiring_seed=121:+wiring_first=3 \
            full:train_relink:123:+wiring_seed=123

# Random storms of plane events under heavy traffic (cuts of one or both
# ways, planes back, noise and drop bursts), drawn from the seed, 60,000
# cycles long unless a run sets storm_cycles. Each takes 2 to 10 minutes
# with two runs at once. Seed 203 is a known failure. Seed 204 ends on a
# design assertion, which no known-failure entry covers, so it runs only
# in make test-top-storm and the other runs are also in test-top-failover.
TOP_STORM_RUNS ?= full:plane_storm:201 \
                  full:plane_storm:202 \
                  full:plane_storm:203 \
                  full:plane_storm:204 \
                  full:plane_storm:205 \
                  full:plane_storm:206 \
                  full:plane_storm:207 \
                  full:plane_storm:208 \
                  full:plane_storm:209 \
                  full:plane_storm:232:+storm_cycles=20000 \
                  reduced:plane_storm:301 \
                  reduced:plane_storm:302 \
                  reduced:plane_storm:331:+storm_cycles=20000

# Runs of two minutes or more, longest first, so that make test starts them
# ahead of the short ones (TEST_LONG, below)
TOP_LONG ?= full:plane_storm:204 full:plane_storm:206 full:plane_storm:203 full:plane_storm:201 \
            full:plane_storm:205 full:plane_storm:202 full:plane_storm:207 full:plane_storm:208 \
            full:plane_storm:209 full:plane_storm:232 reduced:plane_storm:301 reduced:plane_storm:302 \
            reduced:plane_storm:331 \
            full:target1:5 full:dr1_wb_burst:8 full:snoop_race_dirty:35 \
            full:even_mix_both:6 full:target1_both:5 full:even_mix:6 full:plane_disable_mid:69 \
            full:random:2 full:random:3 full:reset_mid_traffic:7 full:retry_meets_answer:66 \
            full:reset_peer_mid:62 full:restore:34 full:dr2_snp_id_reuse:9 full:reset_ports_mid:72 \
            full:reset_ports_cut:74 full:ft3_stale_copy:52 full:peer_lost:44 \
            full:both_down_report:40 full:both_down_01:40 full:both_down_10:40 \
            full:both_back_cut0:55 full:plane_disable_alone:76 full:both_back_cut1:56 \
            full:t2_control:31 full:reset_ports_short:73 full:ft3b_carrier_down:54 \
            full:retrain_mid:64 full:retrain_replay:39 full:t2_kill_p1:32 \
            full:peer_lost_wb_queue:68 full:reset_ports_alone:71 reduced:random:12 \
            full:hold_stream1_slow:65 reduced:reset_ports_mid:75 full:hold_stream1:65 \
            full:relink_tunnel:101 full:ack_hang_both:109 full:ack_hang:108 \
            full:park_meets_link:157 reduced:park_meets_link:158

# Runs that fail on the current design, each with the FAIL line it must
# print and its reason (format in the file). They still run; a listed run
# that passes or fails in another way fails the target.
TOP_KNOWN := $(THC_ROOT)/dv/top/known_failures

# short set for the mutants of the top-level modules
TOP_QUICK_RUNS ?= full:smoke:1 full:random:2 reduced:smoke:11

# written, not yet in the default run; the t2_long runs measure target 2
# over 100,000 cycles on the survivor, and train_sweep 124 is wiring 3 of
# the full build's train_sweep alone
TOP_EXTRA_RUNS ?= full:failover:21 full:lane_fault:22 \
                  full:t2_long_p0:41 full:t2_long_p1:42 full:t2_long_one_way:43 \
                  full:train_sweep:124:+wiring_seed=121:+wiring_first=3:+wiring_count=1

# plane failover, restore, outages of both planes and peer lost; the
# control, snoop_race and prelink runs need no failover. The ft runs are the
# directed tests of the failover model (Thurso-CCB protocol models, section 4.1).
# replay_limit takes a plane down by its replay limit, snoop_retry_planes
# retries snoops on each plane and two in one cycle, tunnel_p1 kills plane 1.
# In the t2_wb_dirty runs and wb_dirty_one_plane the caches write back the
# lines that their own stores made dirty. retry_snoop_hold snoops dirty lines
# at SNP_TIMEOUT 67 (256 in reduced seed 126), so retries cross SNP_DATA.
# report_meets_undec sweeps socket 0's UNDEC_LIMIT, and report_meets_replay
# the kill against socket 0's replay limit, across the cycle of the peer's report.
TOP_FAILOVER_RUNS ?= full:t2_control:31 \
                     full:t2_kill_p0:31 \
                     full:t2_kill_p1:32 \
                     full:t2_kill_one_way:33 \
                     full:restore:34 \
                     full:snoop_race:35 \
                     full:snoop_race_dirty:35 \
                     full:snoop_race_failover:36 \
                     full:replay_full:37 \
                     full:wb_snoop_failover:38 \
                     full:retrain_replay:39 \
                     full:both_down_01:40 \
                     full:both_down_10:40 \
                     full:both_down_report:40 \
                     full:peer_lost:44 \
                     full:recovery_timeout:45 \
                     full:prelink:46 \
                     reduced:prelink:47 \
                     full:ft6_early_retrain:48 \
                     full:ft1_held_report:49 \
                     full:ft4_snoop_retry:50 \
                     full:ft2_nested_copy:51 \
                     full:ft3_stale_copy:52 \
                     full:ft3b_carrier_down:54 \
                     full:ft5_retry_order:53 \
                     full:peer_lost_wb_queue:68 \
                     full:retry_meets_answer:66 \
                     full:kill_slow_detect:67 \
                     full:hold_stream1:65 \
                     full:hold_stream1_slow:65 \
                     full:both_back_cut0:55 \
                     full:both_back_cut1:56 \
                     full:resend_meets_answer:66 \
                     full:replay_limit:87 \
                     full:snoop_retry_planes:90 \
                     full:tunnel_p1:91 \
                     full:t2_wb_p0:103 \
                     full:t2_wb_p0:104 \
                     full:t2_wb_p1:103 \
                     full:t2_wb_p1:104 \
                     full:wb_one_plane:105 \
                     full:wb_one_plane:106 \
                     full:t2_wb_flood_p0:111 \
                     full:t2_wb_flood_p1:112 \
                     full:t2_wb_dirty_p0:113 \
                     full:t2_wb_dirty_p0:114 \
                     full:t2_wb_dirty_p0:115 \
                     full:t2_wb_dirty_p0:116 \
                     full:t2_wb_dirty_p1:117 \
                     full:wb_dirty_one_plane:118 \
                     full:t2_answer_p0:121 \
                     full:t2_answer_p0:122 \
                     full:answer_one_plane:123 \
                     full:answer_snoop_wait:124 \
                     full:retry_snoop_hold:125 \
                     reduced:retry_snoop_hold:125 \
                     reduced:retry_snoop_hold:126:+snoop_timeout=256 \
                     full:relink_tunnel:101 \
                     full:lost_relink_01:102 \
                     reduced:lost_relink_01:102 \
                     full:lost_relink_10:103 \
                     full:lost_relink_both:104 \
                     full:reset_skew:105:+skew_delay=12 \
                     full:reset_skew:106:+skew_delay=30 \
                     full:reset_skew:107:+skew_delay=45 \
                     full:ack_hang:108 \
                     full:ack_hang_both:109 \
                     full:ack_cross:110 \
                     reduced:ack_cross:110 \
                     full:ack_stale_release:113 \
                     reduced:ack_stale_release:113 \
                     reduced:relink_tunnel:111:+plane0_delay=32:+relink_first=60:+relink_last=200:+relink_step=10 \
                     reduced:ack_hang:112 \
                     reduced:reset_skew:105:+skew_delay=12 \
                     full:report_meets_undec:131 \
                     reduced:report_meets_undec:132 \
                     full:report_meets_replay:127 \
                     reduced:report_meets_replay:128 \
                     full:park_meets_link:157 \
                     reduced:park_meets_link:158:+park_repeats=8

# Snoops of dirty lines from both homes over a 96-cycle wire, SNP_TIMEOUT from
# the smallest that section 3.5 allows to three snoop round trips, and an
# outage of both planes longer than the reset SNP_TIMEOUT under that load.
TOP_SNOOP_RUNS ?= full:snoop_long_wire:141 full:snoop_long_wire:142:+snoop_timeout=120 \
                  full:snoop_long_wire:143:+snoop_timeout=176 full:snoop_long_wire:144:+snoop_timeout=256 \
                  full:snoop_long_wire:145:+snoop_timeout=768 reduced:snoop_long_wire:146 \
                  reduced:snoop_long_wire:147:+snoop_timeout=40 reduced:snoop_long_wire:148:+snoop_timeout=96 \
                  reduced:snoop_long_wire:149:+snoop_timeout=256 reduced:snoop_long_wire:150:+snoop_timeout=768 \
                  full:snoop_long_outage:151
TOP_FAILOVER_RUNS += $(TOP_SNOOP_RUNS)
TOP_FAILOVER_RUNS += $(filter-out full:plane_storm:204,$(TOP_STORM_RUNS))
TOP_LONG += full:snoop_long_outage:151 full:snoop_long_wire:143 full:snoop_long_wire:144 \
            full:snoop_long_wire:141 reduced:snoop_long_wire:148 full:snoop_long_wire:142

# the prelink runs alone (a request before the first link-up, then a short
# outage of both planes), for the mutants of the peer state
TOP_PRELINK_RUNS ?= full:prelink:46 reduced:prelink:47

# plane 0 lost in the cycle in which plane 1 links after training
TOP_PARK_RUNS ?= full:park_meets_link:157 reduced:park_meets_link:158:+park_repeats=8

# the undecodable or replay limit of one side against the peer's report,
# for the mutants of route's forced plane-down
TOP_LIMIT_RUNS ?= full:report_meets_undec:131 reduced:report_meets_undec:132 \
                  full:report_meets_replay:127 reduced:report_meets_replay:128

.PHONY: test-top test-top-extra test-top-model test-top-quick test-top-failover test-top-prelink \
        test-top-limit test-top-park test-top-snoop test-top-storm

# Faults 1 to 5 are deliberate errors of the transaction-level stand-in that
# the reference model must report; fault 6 is a legal snoop retry.
TOP_MODEL_RUNS ?= 0:pass 6:pass 1:fail 2:fail 3:fail 4:fail 5:fail

TOP_MODEL_RC = $(foreach run,$(TOP_MODEL_RUNS),$(TOP_DIR)/model_check.$(firstword $(subst :, ,$(run))).rc)

$(TOP_DIR)/model_check.%.rc: FORCE
	$(call sim_run,$(TOP_DIR)/model_check.$*.log,$(TOP_DIR),$(SIM) -f $(TOP_MODEL_F) \
	  $(SIM_TOP) tb_top_model_check $(SIM_SEED) 1 +fault=$*)

check-test-top-model: $(TOP_MODEL_RC)
	@status=0; \
	for run in $(TOP_MODEL_RUNS); do \
	  fault=$${run%%:*}; want=$${run##*:}; log=$(TOP_DIR)/model_check.$$fault.log; \
	  rc=$$(cut -d' ' -f1 $(TOP_DIR)/model_check.$$fault.rc 2>/dev/null); \
	  if [ "$$rc" = 0 ] && grep -q '^PASS model_check$$' $$log; then got=pass; \
	  elif [ -n "$$rc" ] && [ "$$rc" != 0 ] && grep -q '^FAIL model_check' $$log; then got=fail; \
	  else got=broken; fi; \
	  if [ $$got != $$want ]; then \
	    echo "FAIL model_check: fault $$fault expected $$want, got $$got, see $$log"; status=1; \
	  fi; \
	done; \
	$(call bench_close,test-top-model,$(TOP_MODEL_RC))

# Runs are named build.test.seed, and a run's plusargs are found by its name
# in the lists, so a name must not appear with two sets of plusargs.
TOP_LISTS = $(TOP_RUNS) $(TOP_FAILOVER_RUNS) $(TOP_EXTRA_RUNS) $(TOP_QUICK_RUNS) $(TOP_PRELINK_RUNS) \
            $(TOP_LIMIT_RUNS) $(TOP_PARK_RUNS) $(TOP_SNOOP_RUNS) $(TOP_STORM_RUNS)
top_name  = $(subst $(eval) ,.,$(wordlist 1,3,$(subst :, ,$1)))
top_rc    = $(foreach run,$1,$(TOP_DIR)/$(call top_name,$(run)).rc)
top_args  = $(wordlist 4,9,$(subst :, ,$(firstword $(foreach run,$(TOP_LISTS),$(if $(filter $1,$(call top_name,$(run))),$(run))))))
top_build = $(firstword $(subst ., ,$1))
top_sim   = $(SIM) -f $(if $(filter reduced,$(call top_build,$1)),$(TOP_REDUCED_F),$(TOP_FULL_F)) \
            $(SIM_TOP) tb_top $(SIM_SEED) $(patsubst .%,%,$(suffix $1)) \
            $(if $(filter reduced,$(call top_build,$1)),$(SIM_DEF)THC_REDUCED) \
            +test=$(word 2,$(subst ., ,$1)) $(call top_args,$1)

TEST_LONG += $(call top_rc,$(filter $(foreach run,$(TOP_RUNS) $(TOP_FAILOVER_RUNS),$(call top_name,$(run))),\
               $(foreach run,$(TOP_LONG),$(call top_name,$(run)))))

$(TOP_DIR)/%.rc: FORCE
	@test -f $(THC_ROOT)/rtl/thc_$(call top_build,$*).f \
	  || { echo "rtl/thc_$(call top_build,$*).f missing" > $(TOP_DIR)/$*.log; exit 0; }
	$(call sim_run,$(TOP_DIR)/$*.log,$(TOP_DIR),$(call top_sim,$*))

# judges the runs of one target: $(call top_check,RUNS,NAME)
define top_check
@status=0; \
for run in $1; do \
  build=$$(echo $$run | cut -d: -f1); test=$$(echo $$run | cut -d: -f2); \
  seed=$$(echo $$run | cut -d: -f3); name=$(TOP_DIR)/$$build.$$test.$$seed; \
  python3 $(THC_ROOT)/dv/common/run_check.py --known $(TOP_KNOWN) --key $$build:$$test:$$seed \
    --log $$name.log --rc $$name.rc --result $$test --label "$$test ($$build, seed $$seed)" \
    || status=1; \
done; \
$(call bench_close,$2,$(call top_rc,$1))
endef

check-test-top: check-test-top-model $(call top_rc,$(TOP_RUNS))
	$(call top_check,$(TOP_RUNS),test-top)

check-test-top-extra: $(call top_rc,$(TOP_EXTRA_RUNS))
	$(call top_check,$(TOP_EXTRA_RUNS),test-top-extra)

check-test-top-quick: $(call top_rc,$(TOP_QUICK_RUNS))
	$(call top_check,$(TOP_QUICK_RUNS),test-top-quick)

check-test-top-failover: $(call top_rc,$(TOP_FAILOVER_RUNS))
	$(call top_check,$(TOP_FAILOVER_RUNS),test-top-failover)

check-test-top-prelink: $(call top_rc,$(TOP_PRELINK_RUNS))
	$(call top_check,$(TOP_PRELINK_RUNS),test-top-prelink)

check-test-top-limit: $(call top_rc,$(TOP_LIMIT_RUNS))
	$(call top_check,$(TOP_LIMIT_RUNS),test-top-limit)

check-test-top-park: $(call top_rc,$(TOP_PARK_RUNS))
	$(call top_check,$(TOP_PARK_RUNS),test-top-park)

check-test-top-snoop: $(call top_rc,$(TOP_SNOOP_RUNS))
	$(call top_check,$(TOP_SNOOP_RUNS),test-top-snoop)

check-test-top-storm: $(call top_rc,$(TOP_STORM_RUNS))
	$(call top_check,$(TOP_STORM_RUNS),test-top-storm)
