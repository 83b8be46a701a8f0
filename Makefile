# =============================================================================
# Makefile : lint, test, elaboration and synthesis targets
# =============================================================================

export THC_ROOT := $(CURDIR)
include tools/tools.mk

SHELL        := bash
BUILD        := $(THC_ROOT)/build
TOP          := thc_top
BUILDS       := rtl/thc_full.f rtl/thc_reduced.f
COMMON_F     := rtl/common/common.f
MACRO_F      := dv/macros/macros.f
RAMS_F       := syn/asap7_rams.f
SDC          := syn/thc_top.sdc
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7

export ASAP7_MACROS := fakeram7_256x256 fakeram7_64x256 \
                       fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

TESTS   :=
PROOFS  :=
MODELS  :=
include $(wildcard dv/*/bench.mk)
include $(wildcard formal/*/proof.mk)
include $(wildcard model/model.mk)

.PHONY: all lint lint-one test elab formal model mutants compile compile-full synth tools-check clean
all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

# The shipped builds once they exist, else each unit on its own with the
# common files and its area package lists.
ifneq ($(wildcard rtl/thc_full.f),)
LINT_JOBS := $(foreach list,$(BUILDS),$(TOP):$(list) $(TOP):$(list):macros)
else
UNIT_LISTS := $(filter-out %_pkg.f,$(wildcard rtl/link/*.f rtl/txn/*.f rtl/top/*.f))
LINT_JOBS  := $(foreach list,$(UNIT_LISTS),$(basename $(notdir $(list))):$(list))
endif

lint_top     = $(word 1,$(subst :, ,$1))
lint_list    = $(word 2,$(subst :, ,$1))
lint_package = $(if $(filter $(BUILDS),$2),,$(COMMON_F) $(wildcard $(dir $2)*_pkg.f))
lint_lists   = $(addprefix -f ,$(call lint_package,$1,$(call lint_list,$1)) $(call lint_list,$1))
lint_macros  = $(if $(findstring :macros,$1),+define+THC_ASAP7_MACROS -f $(MACRO_F))
lint_args    = $(call lint_lists,$1) $(call lint_macros,$1)

lint:
	@test -n "$(LINT_JOBS)" || { echo "lint: no file list to check"; exit 1; }
	@status=0; \
	for job in $(LINT_JOBS); do \
	  echo "lint $$job"; \
	  $(MAKE) --no-print-directory lint-one JOB=$$job || status=1; \
	done; \
	exit $$status

lint-one:
	$(VLINT) --top-module $(call lint_top,$(JOB)) $(call lint_args,$(JOB))
	$(SLANG) --top $(call lint_top,$(JOB)) $(call lint_args,$(JOB))

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

test:
	@mkdir -p $(BUILD)/test
	@rm -f $(BUILD)/test/summary.txt
	@for target in $(TESTS); do \
	  if $(MAKE) --no-print-directory $$target; then result=passed; else result=failed; fi; \
	  printf '%-32s %s\n' $$target $$result >> $(BUILD)/test/summary.txt; \
	done; \
	touch $(BUILD)/test/summary.txt; \
	echo; cat $(BUILD)/test/summary.txt; \
	passed=$$(grep -c ' passed$$' $(BUILD)/test/summary.txt || true); \
	failed=$$(grep -c ' failed$$' $(BUILD)/test/summary.txt || true); \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0 && test $$passed -gt 0

# -----------------------------------------------------------------------------
# Elaboration, formal and model checks
# -----------------------------------------------------------------------------

ELAB_TOP ?= $(TOP)
ELAB_F   ?= rtl/thc_full.f

elab:
	$(ELAB) $(ELAB_TOP) $(BUILD)/elab $(ELAB_F)

formal:
	@test -n "$(PROOFS)" || { echo "formal: no proofs"; exit 1; }
	$(MAKE) --no-print-directory -k $(PROOFS)

model:
	@test -n "$(MODELS)" || { echo "model: no models"; exit 1; }
	$(MAKE) --no-print-directory -k $(MODELS)

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------

mutants:
	python3 dv/mutants/mutants.py --table dv/mutants/mutants.tsv run \
	  --units dv/mutants/units_in_ci

# build check of one mutated unit: make compile UNIT_TOP=thc_llr UNIT_F=rtl/link/thc_llr.f
compile:
	$(SIM_COMPILE) $(addprefix -f ,$(COMMON_F) $(wildcard $(dir $(UNIT_F))*_pkg.f) $(UNIT_F)) \
	  $(SIM_TOP) $(UNIT_TOP)

# build check of the whole design, as a mutated copy is compiled
compile-full:
	$(SIM_COMPILE) -f rtl/thc_full.f $(SIM_TOP) $(TOP)

# -----------------------------------------------------------------------------
# Synthesis, full size at the slow corner
# -----------------------------------------------------------------------------

SYN_TOP ?= $(TOP)
SYN_F   ?= rtl/thc_full.f

synth:
	@rm -rf $(BUILD)/synth && mkdir -p $(BUILD)/synth
	SYN_DEFINES=THC_ASAP7_MACROS $(SYN) $(SYN_TOP) $(BUILD)/synth $(SDC) \
	  $(PLATFORM_DIR)/lib/NLDM $(SYN_F) $(RAMS_F) 2>&1 | tee $(BUILD)/synth/synth.log; \
	  exit $${PIPESTATUS[0]}

# -----------------------------------------------------------------------------
# Housekeeping
# -----------------------------------------------------------------------------

tools-check:
	@for command in $(TOOL_COMMANDS) make python3 cc shuf; do \
	  command -v $$command > /dev/null || { echo "missing command: $$command"; exit 1; }; \
	done

clean:
	rm -rf $(BUILD)
