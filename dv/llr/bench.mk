# =============================================================================
# bench.mk : llr unit benches, retry and plane handoff
# =============================================================================

TESTS += test-llr

LLR_DIR   := $(THC_ROOT)/build/test/llr
LLR_SEEDS ?= 1 2 3
LLR_RTL   := -f $(THC_ROOT)/rtl/common/common.f \
             -f $(THC_ROOT)/rtl/link/thc_llr.f
LLR_BENCH := tb_llr:llr:$(THC_ROOT)/dv/llr/llr_tb.f \
             tb_handoff:handoff:$(THC_ROOT)/dv/llr/handoff_tb.f

# Handoff phases that run alone, phase:seed. Runs listed in known_failures
# fail on the current design; they still run, and a listed run that passes
# fails the target until it is taken off the list.
LLR_PHASE_RUNS ?= carrier_wrap:1 carrier_wrap:2
LLR_KNOWN      := $(THC_ROOT)/dv/llr/known_failures

.PHONY: test-llr
test-llr:
	@rm -rf $(LLR_DIR) && mkdir -p $(LLR_DIR)
	@status=0; \
	for bench in $(LLR_BENCH); do \
	  top=$${bench%%:*}; rest=$${bench#*:}; name=$${rest%%:*}; list=$${rest#*:}; \
	  for seed in $(LLR_SEEDS); do \
	    log=$(LLR_DIR)/$$name.$$seed.log; \
	    $(SIM) $(LLR_RTL) -f $$list $(THC_ROOT)/dv/llr/crc_dpi.c $(SIM_ZLIB) \
	      $(SIM_TOP) $$top $(SIM_SEED) $$seed > $$log 2>&1; \
	    rc=$$?; \
	    result=$$(grep -E "^(PASS|FAIL) test-$$name" $$log | tail -n 1); \
	    if [ $$rc -eq 0 ] && [ "$$result" = "PASS test-$$name" ]; then \
	      echo "PASS test-$$name (seed $$seed)"; \
	    else \
	      echo "FAIL test-$$name (seed $$seed): $${result:-no result line}, see $$log"; status=1; \
	    fi; \
	  done; \
	done; \
	for run in $(LLR_PHASE_RUNS); do \
	  phase=$${run%%:*}; seed=$${run#*:}; \
	  log=$(LLR_DIR)/$$phase.$$seed.log; \
	  $(SIM) $(LLR_RTL) -f $(THC_ROOT)/dv/llr/handoff_tb.f $(THC_ROOT)/dv/llr/crc_dpi.c $(SIM_ZLIB) \
	    $(SIM_TOP) tb_handoff $(SIM_SEED) $$seed +phase=$$phase > $$log 2>&1; \
	  rc=$$?; \
	  result=$$(grep -E "^(PASS|FAIL) test-handoff" $$log | tail -n 1); \
	  known=$$(grep -v '^#' $(LLR_KNOWN) | grep -c "^$$phase:$$seed " || true); \
	  if [ $$rc -eq 0 ] && [ "$$result" = "PASS test-handoff" ]; then \
	    if [ $$known -ne 0 ]; then \
	      echo "XPASS $$phase (seed $$seed): listed in known_failures but passes"; status=1; \
	    else \
	      echo "PASS $$phase (seed $$seed)"; \
	    fi; \
	  elif [ $$known -ne 0 ]; then \
	    echo "XFAIL $$phase (seed $$seed): known issue, $${result:-no result line}"; \
	  else \
	    echo "FAIL $$phase (seed $$seed): $${result:-no result line}, see $$log"; status=1; \
	  fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS test-llr"; else echo "FAIL test-llr"; fi; \
	exit $$status
