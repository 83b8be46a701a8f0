# =============================================================================
# bench.mk : training unit testbench targets
# =============================================================================

TESTS += test-train

TRAIN_SEEDS ?= 1 2 3 4 5 6 7 8
TRAIN_LOG   := build/test/train
TRAIN_FILES := -f rtl/common/common.f -f rtl/link/thc_train.f -f dv/train/train_tb.f

.PHONY: test-train
test-train:
	@mkdir -p $(TRAIN_LOG)
	@for seed in $(TRAIN_SEEDS); do \
	  log=$(TRAIN_LOG)/seed_$$seed.log; \
	  THC_ROOT=$(CURDIR) $(SIM) $(TRAIN_FILES) $(SIM_TOP) tb_train $(SIM_SEED) $$seed \
	    > $$log 2>&1; status=$$?; \
	  if [ $$status -ne 0 ] || ! tail -n 1 $$log | grep -q '^PASS train$$'; then \
	    echo "FAIL train: seed $$seed, see $$log"; exit 1; \
	  fi; \
	done; \
	echo "PASS train"
