# =============================================================================
# bench.mk : training unit testbench targets
# =============================================================================

TESTS   += test-train
BENCHES += test-train

TRAIN_SEEDS ?= 1 2 3 4 5 6 7 8
TRAIN_LOG   := $(THC_ROOT)/build/test/train
TRAIN_FILES := -f rtl/common/common.f -f rtl/link/thc_train.f -f dv/train/train_tb.f

TRAIN_RC = $(foreach seed,$(TRAIN_SEEDS),$(TRAIN_LOG)/seed_$(seed).rc)

$(TRAIN_LOG)/seed_%.rc: FORCE
	$(call sim_run,$(TRAIN_LOG)/seed_$*.log,$(THC_ROOT),$(SIM) $(TRAIN_FILES) $(SIM_TOP) tb_train $(SIM_SEED) $*)

check-test-train: $(TRAIN_RC)
	@status=0; \
	for seed in $(TRAIN_SEEDS); do \
	  log=$(TRAIN_LOG)/seed_$$seed.log; \
	  rc=$$(cut -d' ' -f1 $(TRAIN_LOG)/seed_$$seed.rc 2>/dev/null); \
	  if [ "$$rc" != 0 ] || ! tail -n 1 $$log | grep -q '^PASS train$$'; then \
	    echo "FAIL train: seed $$seed, see $$log"; status=1; \
	  fi; \
	done; \
	$(call bench_close,test-train,$(TRAIN_RC))
