# =============================================================================
# formal/once/proof.mk : out_trk completes every accepted request once
# =============================================================================

# make formal runs these tasks from formal/run/tasks; formal-once runs them alone.

ONCE_PROOF_DIR := $(THC_ROOT)/build/once
ONCE_ENTRIES   := 4

# out_trk takes its size from the package constant OutTrkEntries and has no
# parameter for it, so the proof compiles a copy of the package with that
# constant set to ONCE_ENTRIES. Four entries leave one row per bank half,
# whose row number is one bit wide and always zero.
$(ONCE_PROOF_DIR)/src/thc_pkg.sv: $(THC_ROOT)/rtl/common/thc_pkg.sv $(THC_ROOT)/formal/once/proof.mk
	@mkdir -p $(dir $@)
	sed 's/^\(\s*localparam int unsigned OutTrkEntries = \)[0-9]*;/\1$(ONCE_ENTRIES);/' $< > $@
	@test $$(grep -c 'OutTrkEntries = $(ONCE_ENTRIES);' $@) -eq 2 || \
	  { echo "FAIL formal-once (OutTrkEntries not found in the package)"; rm -f $@; exit 1; }

# The properties are proved in nine tasks, each cutting away the state it
# does not need (Proofs and equivalence, section 4.4). The link group takes
# five tasks (link_window, link_out, link_rows, link_die and link_grant),
# each of which takes the others as held in the cycle before. They and the
# tags task are k-induction strengthened by the invariants of section 4.3.
# The epoch group takes two tasks: counts proves its invariants and epoch
# proves the properties with them as given, both by k-induction. The wait
# task is abc pdr. Only a PASS is a proof, and an unbounded one. The target passes only
# when all nine pass. A failed property, a time-out or an engine error fails
# it. The tasks run one after the other, each under its own limit in
# seconds. The wait task runs in the timed environment of the harness, where
# the die returns its COMP_ACKs. Its reach tasks show a writeback completed
# there and a COMP_ACK handle returned. The cover task shows a
# read answered across a failover and a request completed with ERR after a
# peer loss.
ONCE_TASKS  := link_window link_out link_rows link_die link_grant counts epoch tags wait
ONCE_LIMITS := link_window:900 link_out:900 link_rows:900 link_die:900 link_grant:900 counts:900 epoch:600 tags:900 wait:1300

.PHONY: formal-once formal-once-cover
formal-once: $(ONCE_PROOF_DIR)/src/thc_pkg.sv
	@rm -rf $(addprefix $(ONCE_PROOF_DIR)/run_,$(ONCE_TASKS))
	-cd $(THC_ROOT)/formal/once && for entry in $(ONCE_LIMITS); do \
	  timeout $${entry##*:} sby -f --prefix $(ONCE_PROOF_DIR)/run once.sby $${entry%%:*}; done
	@failed=0; for task in $(ONCE_TASKS); do \
	  status=$$(cat $(ONCE_PROOF_DIR)/run_$$task/status 2>/dev/null || echo "no status"); \
	  echo "formal-once $$task: $$status"; \
	  echo "$$status" | grep -q "^PASS" || failed=1; \
	done; \
	test $$failed -eq 0 || { echo "FAIL formal-once (a task has no proof)"; exit 1; }
	@echo "PASS formal-once (unbounded, $(ONCE_ENTRIES) entries, tasks $(ONCE_TASKS))"

formal-once-cover: $(ONCE_PROOF_DIR)/src/thc_pkg.sv
	@rm -rf $(ONCE_PROOF_DIR)/run_cover
	-cd $(THC_ROOT)/formal/once && timeout 1500 sby -f --prefix $(ONCE_PROOF_DIR)/run once.sby cover
	@grep -q "^PASS" $(ONCE_PROOF_DIR)/run_cover/status 2>/dev/null || \
	  { echo "FAIL formal-once-cover"; exit 1; }
	@echo "PASS formal-once-cover"
