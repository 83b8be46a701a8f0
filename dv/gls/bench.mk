# =============================================================================
# bench.mk : gate-level run of the reduced build
# =============================================================================

# The top bench on the synthesized netlist of the reduced build, started from
# unknown values. Not part of make test, because it needs synthesis first.

GLS_DIR  := $(THC_ROOT)/build/test/gls
GLS_F    := $(THC_ROOT)/dv/gls/tb_gls.f
GLS_RUN  ?= smoke:11

.PHONY: gls

gls: $(PNR_NETLIST)
	@mkdir -p $(GLS_DIR)
	@test=$$(echo $(GLS_RUN) | cut -d: -f1); seed=$$(echo $(GLS_RUN) | cut -d: -f2); \
	log=$(GLS_DIR)/reduced.$$test.$$seed.log; start=$$(date +%s); \
	(cd $(GLS_DIR) && $(SIM_GLS) -f $(GLS_F) $(PNR_NETLIST) $(SIM_GLS_CELLS) \
	  $(SIM_TOP) tb_top $(SIM_SEED) $$seed +test=$$test) > $$log 2>&1; \
	rc=$$?; seconds=$$(( $$(date +%s) - start )); \
	result=$$(grep -E "^(PASS|FAIL) $$test" $$log | tail -n 1); \
	known=$$(grep -c '^PASS gls xcheck' $$log); \
	unknown=$$(grep -c '^FAIL gls xcheck' $$log); \
	grep '^gls: ' $$log | head -n 4; \
	if [ $$rc -eq 0 ] && [ "$$result" = "PASS $$test" ] && [ $$known -eq 2 ] && [ $$unknown -eq 0 ]; then \
	  echo "PASS gls $$test (reduced, seed $$seed), control outputs known after reset, $$seconds s"; \
	else \
	  echo "FAIL gls $$test (reduced, seed $$seed): $${result:-no result line}, exit $$rc," \
	    "$$known of 2 sockets with known control outputs until the run ended, $$seconds s, see $$log"; \
	  exit 1; \
	fi
