# =============================================================================
# model.mk : rumur protocol models
# =============================================================================

MODEL_OUT     := build/model
MODEL_NAMES   := thc_msg_plane thc_msg_retry thc_msg_wb thc_msg_failover thc_msg_carrier \
                 thc_intrk_pipe
MODEL_LIMIT   ?= 300
RUMUR         ?= rumur
MODEL_CC      ?= cc

# generated C must not be built with -march=native
MODEL_CFLAGS  := -O2 -mcx16

# Every verifier runs on MODEL_THREADS threads, because rumur takes every
# processor of the machine by default. The failover models end every run at
# rest, so only a stuck state is a deadlock.
MODEL_THREADS ?= 2
RUMUR_FLAGS_thc_msg_failover := --deadlock-detection stuck
RUMUR_FLAGS_thc_msg_carrier  := --deadlock-detection stuck

MODELS += $(MODEL_NAMES:%=model-%)

# static pattern, because make skips implicit rules for phony targets
.PHONY: $(MODEL_NAMES:%=model-%)
$(MODEL_NAMES:%=model-%): model-%: $(MODEL_OUT)/%.bin
	sh model/run_model.sh $* $(MODEL_OUT) $(MODEL_LIMIT)

$(MODEL_OUT)/%.c: model/%.m
	@mkdir -p $(MODEL_OUT)
	$(RUMUR) --pack-state off --threads $(MODEL_THREADS) $(RUMUR_FLAGS_$*) --output $@ $<

$(MODEL_OUT)/%.bin: $(MODEL_OUT)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread
