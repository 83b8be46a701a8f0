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
	if [ $$status -eq 0 ]; then echo "PASS test-llr"; else echo "FAIL test-llr"; fi; \
	exit $$status
