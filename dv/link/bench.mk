# =============================================================================
# bench.mk : link bench of train, lane and llr over one plane
# =============================================================================

TESTS += test-link

LINK_DIR   := $(THC_ROOT)/build/test/link
LINK_C     := $(THC_ROOT)/dv/common/crc_dpi.c

# Runs that fail on the current design, each with its reason. They still run;
# a listed run that passes fails the target until it is taken off the list.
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
              stuck:37:+lane=0 stuck:38:+lane=7 stuck:39:+lane=16 trans100:40:+lane=7

.PHONY: test-link
test-link:
	@rm -rf $(LINK_DIR) && mkdir -p $(LINK_DIR)
	@status=0; \
	for run in $(LINK_RUNS); do \
	  test=$${run%%:*}; rest=$${run#*:}; seed=$${rest%%:*}; args=; \
	  case $$rest in *:*) args=$${rest#*:} ;; esac; \
	  log=$(LINK_DIR)/$$test.$$seed.log; \
	  if [ $$test = backplane ]; then \
	    files="-f $(THC_ROOT)/dv/common/tb_backplane.f"; top=tb_backplane; \
	  else \
	    files="-f $(THC_ROOT)/dv/link/tb_link.f $(LINK_C) $(SIM_ZLIB)"; top=tb_link; \
	  fi; \
	  $(SIM) $$files $(SIM_TOP) $$top $(SIM_SEED) $$seed +test=$$test $$args > $$log 2>&1; \
	  rc=$$?; \
	  result=$$(grep -E "^(PASS|FAIL) $$test" $$log | tail -n 1); \
	  known=$$(grep -v '^#' $(LINK_KNOWN) | grep -c "^$$test:$$seed " || true); \
	  if [ $$rc -eq 0 ] && [ "$$result" = "PASS $$test" ]; then \
	    if [ $$known -ne 0 ]; then \
	      echo "XPASS $$test (seed $$seed): listed in $(notdir $(LINK_KNOWN)) but passes"; status=1; \
	    else \
	      echo "PASS $$test (seed $$seed$${args:+ $$args})"; \
	    fi; \
	  elif [ $$known -ne 0 ]; then \
	    echo "XFAIL $$test (seed $$seed$${args:+ $$args}): known issue, $${result:-no result line}"; \
	  else \
	    echo "FAIL $$test (seed $$seed$${args:+ $$args}): $${result:-no result line}, see $$log"; status=1; \
	  fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS test-link"; else echo "FAIL test-link"; fi; \
	exit $$status

# -----------------------------------------------------------------------------
# Target 3, two faulty lanes
# -----------------------------------------------------------------------------

# Not in TESTS. Each case runs up to 65,536 flits plus slack, about 6 s, so
# the 1,000 cases take close to two hours on one core. Half width is not built
# yet, so every case ends as a miss until it is.
TARGET3_DIR   := $(THC_ROOT)/build/test/target3
TARGET3_CASES ?= 1000
TARGET3_FIRST ?= 1001

.PHONY: target3
target3:
	@rm -rf $(TARGET3_DIR) && mkdir -p $(TARGET3_DIR)
	@hits=0; misses=0; \
	for seed in $$(seq $(TARGET3_FIRST) $$(( $(TARGET3_FIRST) + $(TARGET3_CASES) - 1 ))); do \
	  log=$(TARGET3_DIR)/twolane.$$seed.log; \
	  $(SIM) -f $(THC_ROOT)/dv/link/tb_link.f $(LINK_C) $(SIM_ZLIB) $(SIM_TOP) tb_link \
	    $(SIM_SEED) $$seed +test=twolane > $$log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "^PASS twolane$$" $$log; then \
	    hits=$$((hits + 1)); \
	  else \
	    misses=$$((misses + 1)); \
	    result=$$(grep -E '^FAIL twolane' $$log | tail -n 1); \
	    echo "miss seed $$seed: $${result:-no result line}, see $$log"; \
	  fi; \
	done; \
	total=$$((hits + misses)); \
	echo "target3: $$hits of $$total two-lane cases localized in half width, 95% wanted"; \
	if [ $$total -gt 0 ] && [ $$((hits * 100)) -ge $$((total * 95)) ]; then \
	  echo "PASS target3"; \
	else \
	  echo "FAIL target3"; exit 1; \
	fi
