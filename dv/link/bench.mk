# =============================================================================
# bench.mk : link bench of train, lane and llr over one plane
# =============================================================================

TESTS   += test-link
BENCHES += test-link

LINK_DIR   := $(THC_ROOT)/build/test/link
LINK_C     := $(THC_ROOT)/dv/common/crc_dpi.c

# Runs that fail on the current design, each with the FAIL line it must
# print and its reason (format in the file). They still run; a listed run
# that passes or fails in another way fails the target.
LINK_KNOWN := $(THC_ROOT)/dv/link/known_failures

# test:seed or test:seed:plusarg, one log each, named by test and seed
LINK_RUNS  ?= backplane:1 \
              clean:1 flips:2 flips:3 heavy:4 heavy:5 wrap:6 \
              ones1:7 ones100:8 trans:9 reverse:10 \
              reset:11 reset:12 first:13 kill:14 killzero:15 \
              nak:21 nak:22 masked:23:+lane=9 masked:24:+lane=3 \
              masked_rows:25:+lane=3 masked_rows:26:+lane=12 \
              ones1:31:+lane=0 ones1:32:+lane=7 ones1:33:+lane=16 \
              trans1:34:+lane=0 trans1:35:+lane=7 trans1:36:+lane=16 \
              stuck:37:+lane=0 stuck:38:+lane=7 stuck:39:+lane=16 trans100:40:+lane=7 \
              masked_rows:41:+lane=8 masked_rows:42:+lane=15 masked_rows:43:+lane=16 \
              noise:44 noise:45 width_s1:46 width_ack:47 width_kill:48 width_turns:49 \
              width_resume:50 \
              twolane:1001 twolane:1002 twolane:1003 twolane:1004 twolane:1005 \
              twolane:1006 twolane:1007 twolane:1008 twolane:1009 twolane:1010

# fields of a run: test, seed and plusargs
link_field = $(word $2,$(subst :, ,$1))
link_name  = $(call link_field,$1,1).$(call link_field,$1,2)
link_run   = $(firstword $(foreach run,$(LINK_RUNS),$(if $(filter $1,$(call link_name,$(run))),$(run))))
link_files = $(if $(filter backplane,$1),-f $(THC_ROOT)/dv/common/tb_backplane.f $(SIM_TOP) tb_backplane,\
               -f $(THC_ROOT)/dv/link/tb_link.f $(LINK_C) $(SIM_ZLIB) $(SIM_TOP) tb_link)
link_sim   = $(SIM) $(call link_files,$(call link_field,$1,1)) $(SIM_SEED) $(call link_field,$1,2) \
             +test=$(call link_field,$1,1) $(wordlist 3,9,$(subst :, ,$1))
LINK_RC    = $(foreach run,$(LINK_RUNS),$(LINK_DIR)/$(call link_name,$(run)).rc)

$(LINK_DIR)/%.rc: FORCE
	$(call sim_run,$(LINK_DIR)/$*.log,$(THC_ROOT),$(call link_sim,$(call link_run,$*)))

check-test-link: $(LINK_RC)
	@status=0; \
	for run in $(LINK_RUNS); do \
	  test=$${run%%:*}; rest=$${run#*:}; seed=$${rest%%:*}; args=; \
	  case $$rest in *:*) args=$${rest#*:} ;; esac; \
	  name=$(LINK_DIR)/$$test.$$seed; \
	  python3 $(THC_ROOT)/dv/common/run_check.py --known $(LINK_KNOWN) --key $$test:$$seed \
	    --log $$name.log --rc $$name.rc --result $$test --label "$$test (seed $$seed$${args:+ $$args})" \
	    || status=1; \
	done; \
	$(call bench_close,test-link,$(LINK_RC))

# -----------------------------------------------------------------------------
# Target 3, two faulty lanes
# -----------------------------------------------------------------------------

# Not in TESTS. A case ends once both lanes are localized in half width and
# the plane has drained, or after 65,536 flits and the slack for the last
# change. Cases run TARGET3_JOBS at a time, and each miss is printed with its
# seed, lanes and fault kinds.
TARGET3_DIR   := $(THC_ROOT)/build/test/target3
TARGET3_CASES ?= 1000
TARGET3_FIRST ?= 1001
TARGET3_JOBS  ?= 6
TARGET3_SEEDS  = $(shell seq $(TARGET3_FIRST) $$(( $(TARGET3_FIRST) + $(TARGET3_CASES) - 1 )))

.PHONY: target3
target3:
	@rm -rf $(TARGET3_DIR) && mkdir -p $(TARGET3_DIR)
	@for seed in $(TARGET3_SEEDS); do echo $$seed; done | \
	  xargs -P $(TARGET3_JOBS) -I SEED sh -c '$(SIM) -f $(THC_ROOT)/dv/link/tb_link.f $(LINK_C) \
	    $(SIM_ZLIB) $(SIM_TOP) tb_link $(SIM_SEED) SEED +test=twolane \
	    > $(TARGET3_DIR)/twolane.SEED.log 2>&1; echo $$? > $(TARGET3_DIR)/twolane.SEED.rc'
	@hits=0; misses=0; \
	for seed in $(TARGET3_SEEDS); do \
	  log=$(TARGET3_DIR)/twolane.$$seed.log; \
	  rc=$$(cat $(TARGET3_DIR)/twolane.$$seed.rc 2>/dev/null || echo none); \
	  if [ "$$rc" = 0 ] && grep -q "^PASS twolane$$" $$log; then \
	    hits=$$((hits + 1)); \
	  else \
	    misses=$$((misses + 1)); \
	    faults=$$(grep -o 'faults on lane .*, 1% of flits each' $$log | head -n 1); \
	    result=$$(grep -E '^FAIL twolane' $$log | tail -n 1); \
	    echo "miss seed $$seed: $${faults:-no fault line}; $${result:-no result line}"; \
	  fi; \
	done; \
	total=$$((hits + misses)); \
	echo "target3: $$hits of $$total two-lane cases localized in half width" \
	  "($$((hits * 1000 / (total > 0 ? total : 1))) per mille), 95% wanted"; \
	if [ $$total -gt 0 ] && [ $$((hits * 100)) -ge $$((total * 95)) ]; then \
	  echo "PASS target3"; \
	else \
	  echo "FAIL target3"; exit 1; \
	fi
