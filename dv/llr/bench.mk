# =============================================================================
# bench.mk : llr unit benches, retry and plane handoff
# =============================================================================

TESTS   += test-llr
BENCHES += test-llr

LLR_DIR   := $(THC_ROOT)/build/test/llr
LLR_SEEDS ?= 1 2 3
LLR_RTL   := -f $(THC_ROOT)/rtl/common/common.f \
             -f $(THC_ROOT)/rtl/link/thc_llr.f
LLR_BENCH := tb_llr:llr:$(THC_ROOT)/dv/llr/llr_tb.f \
             tb_handoff:handoff:$(THC_ROOT)/dv/llr/handoff_tb.f
LLR_BENCH += tb_tsrc:tsrc:$(THC_ROOT)/dv/llr/tsrc_tb.f

# runs are named NAME.SEED after the bench's second field
llr_bench = $(firstword $(foreach bench,$(LLR_BENCH),$(if $(filter $1,$(word 2,$(subst :, ,$(bench)))),$(bench))))
LLR_RC    = $(foreach bench,$(LLR_BENCH),$(foreach seed,$(LLR_SEEDS),\
              $(LLR_DIR)/$(word 2,$(subst :, ,$(bench))).$(seed).rc))

$(LLR_DIR)/%.rc: FORCE
	$(call sim_run,$(LLR_DIR)/$*.log,$(THC_ROOT),$(SIM) $(LLR_RTL) \
	  -f $(word 3,$(subst :, ,$(call llr_bench,$(basename $*)))) $(THC_ROOT)/dv/llr/crc_dpi.c $(SIM_ZLIB) \
	  $(SIM_TOP) $(word 1,$(subst :, ,$(call llr_bench,$(basename $*)))) $(SIM_SEED) $(patsubst .%,%,$(suffix $*)))


# Handoff phases that run alone, phase:seed. Runs listed in known_failures
# fail on the current design with the FAIL line given there; they still run,
# and a listed run that passes or fails in another way fails the target.
LLR_PHASE_RUNS ?= carrier_wrap:1 carrier_wrap:2 carrier_part:1 carrier_part:2 \
                  carrier_both:1 carrier_both:2 carrier_again:1 carrier_again:2 \
                  relink_in_tunnel:1 relink_in_tunnel:2 peer_lost_clear:1 peer_lost_clear:2 \
                  carrier_cut_header:1 carrier_cut_header:2 park_at_once:1 park_at_once:2 \
                  nested_empty:1 nested_empty:2 empty_replay:1 empty_replay:2 \
                  abandoned_renew:1 abandoned_renew:2
LLR_KNOWN      := $(THC_ROOT)/dv/llr/known_failures
LLR_PHASE_RC    = $(foreach run,$(LLR_PHASE_RUNS),$(LLR_DIR)/phase.$(subst :,.,$(run)).rc)

$(LLR_DIR)/phase.%.rc: FORCE
	$(call sim_run,$(LLR_DIR)/phase.$*.log,$(THC_ROOT),$(SIM) $(LLR_RTL) \
	  -f $(THC_ROOT)/dv/llr/handoff_tb.f $(THC_ROOT)/dv/llr/crc_dpi.c $(SIM_ZLIB) \
	  $(SIM_TOP) tb_handoff $(SIM_SEED) $(patsubst .%,%,$(suffix $*)) +phase=$(basename $*))

check-test-llr: $(LLR_RC) $(LLR_PHASE_RC)
	@status=0; \
	for bench in $(LLR_BENCH); do \
	  top=$${bench%%:*}; rest=$${bench#*:}; name=$${rest%%:*}; \
	  for seed in $(LLR_SEEDS); do \
	    log=$(LLR_DIR)/$$name.$$seed.log; \
	    rc=$$(cut -d' ' -f1 $(LLR_DIR)/$$name.$$seed.rc 2>/dev/null); \
	    result=$$(grep -E "^(PASS|FAIL) test-$$name" $$log 2>/dev/null | tail -n 1); \
	    if [ "$$rc" = 0 ] && [ "$$result" = "PASS test-$$name" ]; then \
	      echo "PASS test-$$name (seed $$seed)"; \
	    else \
	      echo "FAIL test-$$name (seed $$seed): $${result:-no result line}, see $$log"; status=1; \
	    fi; \
	  done; \
	done; \
	for run in $(LLR_PHASE_RUNS); do \
	  phase=$${run%%:*}; seed=$${run#*:}; \
	  name=$(LLR_DIR)/phase.$$phase.$$seed; \
	  python3 $(THC_ROOT)/dv/common/run_check.py --known $(LLR_KNOWN) --key $$phase:$$seed \
	    --log $$name.log --rc $$name.rc --result test-handoff --label "$$phase (seed $$seed)" \
	    || status=1; \
	done; \
	$(call bench_close,test-llr,$(LLR_RC) $(LLR_PHASE_RC))
