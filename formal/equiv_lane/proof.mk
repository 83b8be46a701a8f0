# =============================================================================
# proof.mk : lane control against its reset-value mutant
# =============================================================================

# make formal runs these tasks from formal/run/tasks; formal-equiv-lane runs them alone.

EQUIV_LANE_DIR    := $(THC_ROOT)/build/formal/equiv_lane
EQUIV_LANE_MUTANT := m25

# The mutated copy is made from the mutant table under build/, never in rtl/.
.PHONY: formal-equiv-lane
formal-equiv-lane:
	@rm -rf $(EQUIV_LANE_DIR) && mkdir -p $(EQUIV_LANE_DIR)/gold $(EQUIV_LANE_DIR)/gate
	@for dir in gold gate; do \
	  cp $(THC_ROOT)/rtl/common/thc_assert.svh $(THC_ROOT)/rtl/common/thc_pkg.sv \
	     $(THC_ROOT)/rtl/link/thc_lane_pkg.sv $(EQUIV_LANE_DIR)/$$dir/ || exit 1; \
	done
	@cp $(THC_ROOT)/rtl/link/thc_lane_ctl.sv $(EQUIV_LANE_DIR)/gold/
	python3 $(THC_ROOT)/dv/mutants/mutants.py --root $(THC_ROOT) --table $(THC_ROOT)/dv/mutants/mutants.tsv \
	  apply --ids $(EQUIV_LANE_MUTANT) --out $(EQUIV_LANE_DIR)/gate
	@! cmp -s $(EQUIV_LANE_DIR)/gold/thc_lane_ctl.sv $(EQUIV_LANE_DIR)/gate/thc_lane_ctl.sv || \
	  { echo "FAIL formal-equiv-lane: mutated copy equals the original"; exit 1; }
	cd $(EQUIV_LANE_DIR) && eqy -f -j 2 -d run $(THC_ROOT)/formal/equiv_lane/lane_ctl.eqy
	@test -e $(EQUIV_LANE_DIR)/run/PASS || { echo "FAIL formal-equiv-lane: see $(EQUIV_LANE_DIR)/run"; exit 1; }
	@echo "PASS formal-equiv-lane ($(EQUIV_LANE_MUTANT) equivalent to thc_lane_ctl)"
