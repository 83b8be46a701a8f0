# =============================================================================
# dv/csr/bench.mk : register block bench and header check
# =============================================================================

TESTS += test-csr

CSR_SEEDS ?= 1 2 3
CSR_LOGS  := $(THC_ROOT)/build/test/csr

.PHONY: test-csr
test-csr:
	@mkdir -p $(CSR_LOGS)
	@python3 $(THC_ROOT)/sw/gen_regs.py $(CSR_LOGS)/thc_regs.h
	@diff -u $(THC_ROOT)/sw/thc_regs.h $(CSR_LOGS)/thc_regs.h > $(CSR_LOGS)/header.diff || \
	  { echo "FAIL test-csr: sw/thc_regs.h differs from the register tables"; exit 1; }
	@for seed in $(CSR_SEEDS); do \
	  log=$(CSR_LOGS)/seed$$seed.log; \
	  (cd $(CSR_LOGS) && $(SIM) -f $(THC_ROOT)/dv/csr/thc_csr_tb.f $(SIM_TOP) thc_csr_tb \
	    $(SIM_SEED) $$seed +seed=$$seed) > $$log 2>&1; \
	  status=$$?; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS csr$$' $$log; then \
	    echo "FAIL test-csr: seed $$seed, see $$log"; \
	    exit 1; \
	  fi; \
	done; \
	echo "PASS test-csr"
