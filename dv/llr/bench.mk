# =============================================================================
# bench.mk : llr unit bench, two units over lossy channels
# =============================================================================

TESTS += test-llr

LLR_DIR   := $(THC_ROOT)/build/test/llr
LLR_SEEDS ?= 1 2 3
LLR_FILES := -f $(THC_ROOT)/rtl/common/common.f \
             -f $(THC_ROOT)/rtl/link/thc_llr.f \
             -f $(THC_ROOT)/dv/llr/llr_tb.f \
             $(THC_ROOT)/dv/llr/crc_dpi.c

.PHONY: test-llr
test-llr:
	@rm -rf $(LLR_DIR) && mkdir -p $(LLR_DIR)
	@status=0; \
	for seed in $(LLR_SEEDS); do \
	  log=$(LLR_DIR)/llr.$$seed.log; \
	  $(SIM) $(LLR_FILES) $(SIM_ZLIB) $(SIM_TOP) tb_llr $(SIM_SEED) $$seed > $$log 2>&1; \
	  rc=$$?; \
	  result=$$(grep -E "^(PASS|FAIL) test-llr" $$log | tail -n 1); \
	  if [ $$rc -eq 0 ] && [ "$$result" = "PASS test-llr" ]; then \
	    echo "PASS test-llr (seed $$seed)"; \
	  else \
	    echo "FAIL test-llr (seed $$seed): $${result:-no result line}, see $$log"; status=1; \
	  fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS test-llr"; else echo "FAIL test-llr"; fi; \
	exit $$status
