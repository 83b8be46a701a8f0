# =============================================================================
# bench.mk : link bench of train, lane and llr over one plane
# =============================================================================

TESTS += test-link

LINK_DIR   := $(THC_ROOT)/build/test/link
LINK_C     := $(THC_ROOT)/dv/common/crc_dpi.c

# test:seed pairs, one log each
LINK_RUNS  ?= backplane:1 \
              clean:1 flips:2 flips:3 heavy:4 heavy:5 wrap:6 \
              ones1:7 ones100:8 trans:9 reverse:10 \
              reset:11 reset:12 first:13 kill:14 killzero:15

.PHONY: test-link
test-link:
	@rm -rf $(LINK_DIR) && mkdir -p $(LINK_DIR)
	@status=0; \
	for run in $(LINK_RUNS); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(LINK_DIR)/$$test.$$seed.log; \
	  if [ $$test = backplane ]; then \
	    files="-f $(THC_ROOT)/dv/common/tb_backplane.f"; top=tb_backplane; \
	  else \
	    files="-f $(THC_ROOT)/dv/link/tb_link.f $(LINK_C) $(SIM_ZLIB)"; top=tb_link; \
	  fi; \
	  $(SIM) $$files $(SIM_TOP) $$top $(SIM_SEED) $$seed +test=$$test > $$log 2>&1; \
	  rc=$$?; \
	  result=$$(grep -E "^(PASS|FAIL) $$test" $$log | tail -n 1); \
	  if [ $$rc -eq 0 ] && [ "$$result" = "PASS $$test" ]; then \
	    echo "PASS $$test (seed $$seed)"; \
	  else \
	    echo "FAIL $$test (seed $$seed): $${result:-no result line}, see $$log"; status=1; \
	  fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS test-link"; else echo "FAIL test-link"; fi; \
	exit $$status
