# =============================================================================
# formal/equiv/proof.mk : equivalence of the surviving mutants
# =============================================================================

# make formal runs these tasks from formal/run/tasks; formal-equiv runs them alone.

EQUIV_DIR     := $(THC_ROOT)/build/equiv
EQUIV_MUTANTS := m24

# Each mutant row is applied to a copy under the build folder and proved
# equal to the unchanged design at the ports of thc_top.
.PHONY: formal-equiv
formal-equiv:
	@rm -rf $(EQUIV_DIR) && mkdir -p $(EQUIV_DIR)
	@status=0; \
	for id in $(EQUIV_MUTANTS); do \
	  dir=$(EQUIV_DIR)/$$id; \
	  if ! python3 $(THC_ROOT)/formal/equiv/mutate.py --root $(THC_ROOT) \
	         --table $(THC_ROOT)/dv/mutants/mutants.tsv --id $$id --out $$dir; then \
	    echo "FAIL formal-equiv $$id: mutant not applied"; status=1; continue; \
	  fi; \
	  ( cd $$dir && eqy -f -d work $(THC_ROOT)/formal/equiv/$$id.eqy ) > $$dir/eqy.log 2>&1; \
	  if [ $$? -eq 0 ] && grep -q 'Successfully proved designs equivalent' $$dir/eqy.log && \
	     grep -q 'DONE (PASS' $$dir/eqy.log; then \
	    echo "PASS formal-equiv $$id (equivalent)"; \
	  else \
	    echo "FAIL formal-equiv $$id: see $$dir/eqy.log"; status=1; \
	  fi; \
	done; \
	exit $$status
