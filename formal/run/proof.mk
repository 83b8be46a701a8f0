# =============================================================================
# formal/run/proof.mk : every proof task, several at a time
# =============================================================================

PROOFS += formal-tasks

FORMAL_JOBS  ?= 4
FORMAL_ONLY  ?=
FORMAL_TASKS := $(THC_ROOT)/formal/run/tasks
FORMAL_KNOWN := $(THC_ROOT)/formal/known_failures

# One line per task with its result and run time, then the count. A task in
# the known-failure list that ends as its entry expects is reported as XFAIL
# and does not fail the target. A listed task that passes or ends in another
# way fails it.
.PHONY: formal-tasks
formal-tasks: $(THC_ROOT)/build/once/src/thc_pkg.sv
	@python3 $(THC_ROOT)/formal/run/formal_run.py --root $(THC_ROOT) \
	  --tasks $(FORMAL_TASKS) --known $(FORMAL_KNOWN) --build $(BUILD)/formal \
	  --jobs $(FORMAL_JOBS) $(if $(FORMAL_ONLY),--only $(FORMAL_ONLY))
