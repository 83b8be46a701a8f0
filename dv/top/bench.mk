# =============================================================================
# bench.mk : two-socket top-level bench
# =============================================================================

TESTS += test-top test-top-failover

TOP_DIR      := $(THC_ROOT)/build/test/top
TOP_FULL_F   := $(THC_ROOT)/dv/top/tb_top.f
TOP_REDUCED_F := $(THC_ROOT)/dv/top/tb_top_reduced.f
TOP_MODEL_F  := $(THC_ROOT)/dv/top/tb_top_model_check.f

# build:test:seed, one log each
TOP_RUNS ?= full:smoke:1 \
            full:smoke_one_plane:1 \
            full:random:2 \
            full:random:3 \
            full:latency:4 \
            full:target1:5 \
            full:target1_both:5 \
            full:even_mix:6 \
            full:even_mix_both:6 \
            full:reset_mid_traffic:7 \
            full:reset_alone:61 \
            full:reset_first_access:61 \
            full:reset_peer_mid:62 \
            full:retrain_alone:63 \
            full:retrain_mid:64 \
            full:plane_disable_mid:69 \
            full:dr1_wb_burst:8 \
            full:dr2_snp_id_reuse:9 \
            reduced:smoke:11 \
            reduced:random:12 \
            reduced:dr2_snp_id_reuse:13

# Runs that fail on the current design, each with its reason. They still run;
# a listed run that passes fails the target until it is taken off the list.
TOP_KNOWN := $(THC_ROOT)/dv/top/known_failures

# short set for the mutants of the top-level modules
TOP_QUICK_RUNS ?= full:smoke:1 full:random:2 reduced:smoke:11

# written, not yet in the default run; the t2_long runs measure target 2
# over 100,000 cycles on the survivor
TOP_EXTRA_RUNS ?= full:failover:21 full:lane_fault:22 \
                  full:t2_long_p0:41 full:t2_long_p1:42 full:t2_long_one_way:43

# plane failover, restore, outages of both planes and peer lost; the
# control, snoop_race and prelink runs need no failover. The ft runs are the
# directed tests of the failover model (Thurso-CCB protocol models, section 4.1).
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
                     full:both_back_cut0:55 \
                     full:both_back_cut1:56 \
                     full:peer_lost_wb_queue:68 \
                     full:retry_meets_answer:66 \
                     full:kill_slow_detect:67 \
                     full:hold_stream1:65 \
                     full:hold_stream1_slow:65

# the prelink runs alone (a request before the first link-up, then a short
# outage of both planes), for the mutants of the peer state
TOP_PRELINK_RUNS ?= full:prelink:46 reduced:prelink:47

.PHONY: test-top test-top-extra test-top-model test-top-quick test-top-failover test-top-prelink

# Faults 1 to 5 are deliberate errors of the transaction-level stand-in that
# the reference model must report; fault 6 is a legal snoop retry.
TOP_MODEL_RUNS ?= 0:pass 6:pass 1:fail 2:fail 3:fail 4:fail 5:fail

test-top-model:
	@mkdir -p $(TOP_DIR)
	@status=0; \
	for run in $(TOP_MODEL_RUNS); do \
	  fault=$${run%%:*}; want=$${run##*:}; log=$(TOP_DIR)/model_check.$$fault.log; \
	  (cd $(TOP_DIR) && $(SIM) -f $(TOP_MODEL_F) $(SIM_TOP) tb_top_model_check $(SIM_SEED) 1 \
	    +fault=$$fault) > $$log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^PASS model_check$$' $$log; then got=pass; \
	  elif [ $$rc -ne 0 ] && grep -q '^FAIL model_check' $$log; then got=fail; \
	  else got=broken; fi; \
	  if [ $$got != $$want ]; then \
	    echo "FAIL model_check: fault $$fault expected $$want, got $$got, see $$log"; status=1; \
	  fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS model_check"; fi; \
	exit $$status

# one run: $(call top_run,build:test:seed)
define top_run_script
build=$$(echo $$run | cut -d: -f1); test=$$(echo $$run | cut -d: -f2); \
seed=$$(echo $$run | cut -d: -f3); log=$(TOP_DIR)/$$build.$$test.$$seed.log; \
if [ $$build = reduced ]; then \
  list=$(TOP_REDUCED_F); defs="$(SIM_DEF)THC_REDUCED"; \
  test -f $(THC_ROOT)/rtl/thc_reduced.f || { echo "FAIL $$test ($$build): rtl/thc_reduced.f missing"; status=1; continue; }; \
else \
  list=$(TOP_FULL_F); defs=""; \
  test -f $(THC_ROOT)/rtl/thc_full.f || { echo "FAIL $$test ($$build): rtl/thc_full.f missing"; status=1; continue; }; \
fi; \
(cd $(TOP_DIR) && $(SIM) -f $$list $(SIM_TOP) tb_top $(SIM_SEED) $$seed $$defs +test=$$test) > $$log 2>&1; \
rc=$$?; \
result=$$(grep -E "^(PASS|FAIL) $$test" $$log | tail -n 1); \
asserts=$$(grep -c '^ERROR: .*assertion' $$log); \
known=$$(grep -v '^#' $(TOP_KNOWN) | grep -c "^$$build:$$test:$$seed " || true); \
if [ $$rc -eq 0 ] && [ "$$result" = "PASS $$test" ]; then \
  if [ $$known -ne 0 ]; then \
    echo "XPASS $$test ($$build, seed $$seed): listed in $(notdir $(TOP_KNOWN)) but passes"; status=1; \
  else \
    echo "PASS $$test ($$build, seed $$seed)"; \
  fi; \
elif [ $$known -ne 0 ]; then \
  echo "XFAIL $$test ($$build, seed $$seed): known issue, $${result:-no result line}, exit $$rc"; \
else \
  echo "FAIL $$test ($$build, seed $$seed): $${result:-no result line}, exit $$rc, $$asserts assertion failures, see $$log"; \
  status=1; \
fi
endef

test-top: test-top-model
	@mkdir -p $(TOP_DIR)
	@status=0; \
	for run in $(TOP_RUNS); do \
	  $(top_run_script); \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS test-top"; else echo "FAIL test-top"; fi; \
	exit $$status

test-top-extra:
	@mkdir -p $(TOP_DIR)
	@status=0; \
	for run in $(TOP_EXTRA_RUNS); do \
	  $(top_run_script); \
	done; \
	exit $$status

test-top-quick:
	@mkdir -p $(TOP_DIR)
	@status=0; \
	for run in $(TOP_QUICK_RUNS); do \
	  $(top_run_script); \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS test-top-quick"; else echo "FAIL test-top-quick"; fi; \
	exit $$status

test-top-failover:
	@mkdir -p $(TOP_DIR)
	@status=0; \
	for run in $(TOP_FAILOVER_RUNS); do \
	  $(top_run_script); \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS test-top-failover"; else echo "FAIL test-top-failover"; fi; \
	exit $$status

test-top-prelink:
	@mkdir -p $(TOP_DIR)
	@status=0; \
	for run in $(TOP_PRELINK_RUNS); do \
	  $(top_run_script); \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS test-top-prelink"; else echo "FAIL test-top-prelink"; fi; \
	exit $$status
