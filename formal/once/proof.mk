# =============================================================================
# formal/once/proof.mk : out_trk completes every accepted request once
# =============================================================================

PROOFS += formal-once

ONCE_PROOF_DIR := $(THC_ROOT)/build/once
ONCE_ENTRIES   := 8

# out_trk takes its size from the package constant OutTrkEntries and has no
# parameter for it, so the proof compiles a copy of the package with that
# constant set to ONCE_ENTRIES. Four entries leave one row per bank half,
# which the free-row queue and the bank index do not elaborate.
$(ONCE_PROOF_DIR)/src/thc_pkg.sv: $(THC_ROOT)/rtl/common/thc_pkg.sv $(THC_ROOT)/formal/once/proof.mk
	@mkdir -p $(dir $@)
	sed 's/^\(\s*localparam int unsigned OutTrkEntries = \)[0-9]*;/\1$(ONCE_ENTRIES);/' $< > $@
	@test $$(grep -c 'OutTrkEntries = $(ONCE_ENTRIES);' $@) -eq 2 || \
	  { echo "FAIL formal-once (OutTrkEntries not found in the package)"; rm -f $@; exit 1; }

# The prove task is abc pdr, so only its PASS is a proof, and an unbounded
# one. A failed property, a time-out or an engine error fails the target. The
# cover task shows a read answered across a failover and a request completed
# with ERR after a peer loss.
.PHONY: formal-once formal-once-cover
formal-once: $(ONCE_PROOF_DIR)/src/thc_pkg.sv
	@rm -rf $(ONCE_PROOF_DIR)/run_prove
	-cd $(THC_ROOT)/formal/once && timeout 1500 sby -f --prefix $(ONCE_PROOF_DIR)/run once.sby prove
	@grep -q "^PASS" $(ONCE_PROOF_DIR)/run_prove/status 2>/dev/null || \
	  { echo "FAIL formal-once (no proof: $$(cat $(ONCE_PROOF_DIR)/run_prove/status 2>/dev/null || echo no status))"; exit 1; }
	@echo "PASS formal-once (unbounded, abc pdr, $(ONCE_ENTRIES) entries)"

formal-once-cover: $(ONCE_PROOF_DIR)/src/thc_pkg.sv
	@rm -rf $(ONCE_PROOF_DIR)/run_cover
	-cd $(THC_ROOT)/formal/once && timeout 1500 sby -f --prefix $(ONCE_PROOF_DIR)/run once.sby cover
	@grep -q "^PASS" $(ONCE_PROOF_DIR)/run_cover/status 2>/dev/null || \
	  { echo "FAIL formal-once-cover"; exit 1; }
	@echo "PASS formal-once-cover"
