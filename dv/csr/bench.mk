# =============================================================================
# dv/csr/bench.mk : register block bench and header check
# =============================================================================

TESTS   += test-csr
BENCHES += test-csr

CSR_SEEDS ?= 1 2 3
CSR_LOGS  := $(THC_ROOT)/build/test/csr

CSR_RC = $(foreach seed,$(CSR_SEEDS),$(CSR_LOGS)/seed$(seed).rc)

$(CSR_LOGS)/seed%.rc: FORCE
	$(call sim_run,$(CSR_LOGS)/seed$*.log,$(CSR_LOGS),$(SIM) -f $(THC_ROOT)/dv/csr/thc_csr_tb.f \
	  $(SIM_TOP) thc_csr_tb $(SIM_SEED) $* +seed=$*)

check-test-csr: $(CSR_RC)
	@status=0; \
	python3 $(THC_ROOT)/sw/gen_regs.py $(CSR_LOGS)/thc_regs.h; \
	diff -u $(THC_ROOT)/sw/thc_regs.h $(CSR_LOGS)/thc_regs.h > $(CSR_LOGS)/header.diff || \
	  { echo "FAIL test-csr: sw/thc_regs.h differs from the register tables"; status=1; }; \
	for seed in $(CSR_SEEDS); do \
	  log=$(CSR_LOGS)/seed$$seed.log; \
	  rc=$$(cut -d' ' -f1 $(CSR_LOGS)/seed$$seed.rc 2>/dev/null); \
	  if [ "$$rc" != 0 ] || ! grep -q '^PASS csr$$' $$log; then \
	    echo "FAIL test-csr: seed $$seed, see $$log"; status=1; \
	  fi; \
	done; \
	$(call bench_close,test-csr,$(CSR_RC))
