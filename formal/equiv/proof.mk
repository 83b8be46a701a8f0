# =============================================================================
# formal/equiv/proof.mk : equivalence of the surviving mutants
# =============================================================================

# make formal runs these tasks from formal/run/tasks; formal-equiv runs them alone.

EQUIV_DIR     := $(THC_ROOT)/build/equiv
EQUIV_MUTANTS := m24 m36 m39

# Each mutant row is applied to a copy under the build folder and proved
# equal to the unchanged design at the ports of the module its .eqy file
# names. formal-equiv-ID proves one row, in a folder of its own.
.PHONY: formal-equiv
formal-equiv:
	@status=0; \
	for id in $(EQUIV_MUTANTS); do \
	  $(MAKE) --no-print-directory formal-equiv-$$id || status=1; \
	done; \
	exit $$status

formal-equiv-%: FORCE
	@dir=$(EQUIV_DIR)/$*; rm -rf $$dir && mkdir -p $$dir; \
	if [ ! -f $(THC_ROOT)/formal/equiv/$*.eqy ]; then \
	  echo "FAIL formal-equiv $*: no proof file $*.eqy"; exit 1; \
	fi; \
	if ! python3 $(THC_ROOT)/formal/equiv/mutate.py --root $(THC_ROOT) \
	       --table $(THC_ROOT)/dv/mutants/mutants.tsv --id $* --out $$dir; then \
	  echo "FAIL formal-equiv $*: mutant not applied"; exit 1; \
	fi; \
	( cd $$dir && eqy -f -j 2 -d work $(THC_ROOT)/formal/equiv/$*.eqy ) > $$dir/eqy.log 2>&1; \
	if [ $$? -eq 0 ] && grep -q 'Successfully proved designs equivalent' $$dir/eqy.log && \
	   grep -q 'DONE (PASS' $$dir/eqy.log; then \
	  echo "PASS formal-equiv $* (equivalent)"; \
	else \
	  echo "FAIL formal-equiv $*: see $$dir/eqy.log"; exit 1; \
	fi
