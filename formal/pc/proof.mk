# =============================================================================
# formal/pc/proof.mk : product-code proofs at full flit size
# =============================================================================

# make formal runs these tasks from formal/run/tasks; formal-pc runs them alone.

PC_TASKS ?= enc dec enc_cover dec_cover
PC_LOGS  := $(THC_ROOT)/build/formal/pc

.PHONY: formal-pc
formal-pc:
	@rm -rf $(PC_LOGS) && mkdir -p $(PC_LOGS)
	@status=0; \
	for task in $(PC_TASKS); do \
	  log=$(PC_LOGS)/$$task.log; \
	  ( cd $(THC_ROOT)/formal/pc && sby -f -d $(PC_LOGS)/$$task pc.sby $$task ) > $$log 2>&1; \
	  if [ $$? -eq 0 ] && grep -q 'DONE (PASS' $$log; then \
	    echo "PASS formal-pc $$task"; \
	  else \
	    echo "FAIL formal-pc $$task: see $$log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
