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

TESTS     :=
BENCHES   :=
TEST_LONG :=
PROOFS    :=
MODELS    :=
include $(wildcard dv/*/bench.mk)
include $(wildcard formal/*/proof.mk)
include $(wildcard model/model.mk)
include dv/coverage/coverage.mk

.PHONY: all lint lint-one test elab formal model mutants compile compile-full synth tools-check clean coverage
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

# A caller's make that already shares out job slots keeps its own limit.
own_jobs = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$1)

# Each configuration is checked by both tools, and the checks run side by side,
# LINT_PARALLEL at a time. Verilator takes about a minute for each build,
# most of it in the CRC's constant functions, and slang about a second.
LINT_PARALLEL ?= 4
LINT_INDEX    := $(shell seq 1 $(words $(LINT_JOBS)))
LINT_CHECKS   := $(foreach tool,verilator slang,$(addprefix lint-$(tool)-,$(LINT_INDEX)))
LINT_DIR      := $(BUILD)/lint

lint:
	@test -n "$(LINT_JOBS)" || { echo "lint: no file list to check"; exit 1; }
	@rm -rf $(LINT_DIR) && mkdir -p $(LINT_DIR)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -Otarget $(call own_jobs,$(LINT_PARALLEL)) $(LINT_CHECKS); \
	end=$$(date +%s); status=0; \
	for check in $(LINT_CHECKS); do \
	  result=$$(cat $(LINT_DIR)/$$check 2>/dev/null || echo "failed, no result"); \
	  echo "$$result"; \
	  case $$result in passed*) ;; *) status=1 ;; esac; \
	done; \
	echo "lint wall time $$((end - start)) s, $(if $(call own_jobs,1),$(LINT_PARALLEL),caller's) jobs"; \
	exit $$status

# one tool on one configuration: lint-verilator-N or lint-slang-N, N counting
# the entries of LINT_JOBS
lint_job = $(word $(lastword $(subst -, ,$1)),$(LINT_JOBS))

define lint_check
@start=$$(date +%s); \
echo "$(strip $2)"; \
if $2; then result=passed; else result=failed; fi; \
echo "$$result $1 $(call lint_job,$@), $$(( $$(date +%s) - start )) s" > $(LINT_DIR)/$@; \
test $$result = passed
endef

lint-verilator-%: FORCE
	$(call lint_check,verilator,$(VLINT) --top-module $(call lint_top,$(call lint_job,$@)) $(call lint_args,$(call lint_job,$@)))

lint-slang-%: FORCE
	$(call lint_check,slang,$(SLANG) --top $(call lint_top,$(call lint_job,$@)) $(call lint_args,$(call lint_job,$@)))

# both tools on one configuration: make lint-one JOB=thc_top:rtl/thc_full.f
lint-one:
	$(VLINT) --top-module $(call lint_top,$(JOB)) $(call lint_args,$(JOB))
	$(SLANG) --top $(call lint_top,$(JOB)) $(call lint_args,$(JOB))

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

# Every simulation is a target of its own, so that make runs them TEST_JOBS
# at a time across all benches. Each bench target X depends on its runs
# through check-X, which judges the logs and writes X's result.
TEST_JOBS ?= 6
TEST_DIR  := $(BUILD)/test

RUN_JOBS = $(call own_jobs,$(TEST_JOBS))

# one simulation from DIR: $(call sim_run,LOG,DIR,COMMAND)
# LOG's .rc file holds the exit status, the start and end times in ms and
# the processor seconds, which a loaded machine does not stretch
define sim_run
@mkdir -p $(dir $1)
@start=$$(date +%s%3N); \
TIMEFORMAT='%3U %3S'; { time { (cd $2 && $3) > $1 2>&1; }; } 2> $(basename $1).cpu; \
rc=$$?; \
echo "$$rc $$start $$(date +%s%3N) $$(awk '{ print $$1 + $$2 }' $(basename $1).cpu)" > $(basename $1).rc
endef

# closing lines of a check: $(call bench_close,TARGET,RC_FILES)
# prints the result, the wall time and the longest run, and records them
define bench_close
times=$$(awk 'FNR == 1 { if (first == "" || $$2 < first) first = $$2; if ($$3 > last) last = $$3; \
  cpu += $$4; if ($$3 - $$2 > longest) { longest = $$3 - $$2; name = FILENAME; longest_cpu = $$4 } } \
  END { sub(".*/", "", name); sub("[.]rc$$", "", name); \
  printf "%.1f s (%.1f processor s), longest run %.1f s (%s, %.1f processor s)", \
    (last - first) / 1000, cpu, longest / 1000, name, longest_cpu }' $2 2>/dev/null); \
mkdir -p $(TEST_DIR)/result; \
if [ $$status -eq 0 ]; then result=passed; echo "PASS $1"; else result=failed; echo "FAIL $1"; fi; \
echo "$1: $$times"; \
echo "$$result $$times" > $(TEST_DIR)/result/$1; \
exit $$status
endef

.PHONY: FORCE $(BENCHES) $(addprefix check-,$(BENCHES))
FORCE:

# One pool over the runs of every bench. The runs that each bench lists in
# TEST_LONG start first, longest first, and the short runs and the other
# benches fill the slots beside them.
TEST_FIRST ?= test-mesh test-top-failover test-top test-link
TEST_ORDER := $(foreach target,$(TEST_FIRST),$(filter $(target),$(TESTS))) $(filter-out $(TEST_FIRST),$(TESTS))

# one bench target on its own, its runs side by side
$(BENCHES):
	@$(MAKE) --no-print-directory -Otarget $(RUN_JOBS) check-$@

test:
	@rm -rf $(TEST_DIR)/result && mkdir -p $(TEST_DIR)/result
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -Otarget $(RUN_JOBS) $(TEST_LONG) $(addprefix check-,$(TEST_ORDER)); \
	end=$$(date +%s); \
	for target in $(TESTS); do \
	  result=$$(cat $(TEST_DIR)/result/$$target 2>/dev/null || echo "failed, no result"); \
	  printf '%-24s %s\n' $$target "$$result"; \
	done > $(TEST_DIR)/summary.txt; \
	echo; cat $(TEST_DIR)/summary.txt; \
	cpu=$$(sed -n 's/.* (\([0-9.]*\) processor s), longest .*/\1/p' $(TEST_DIR)/summary.txt | awk '{ total += $$1 } END { printf "%.0f", total }'); \
	echo "wall time $$((end - start)) s, $$cpu processor s, $(if $(RUN_JOBS),$(TEST_JOBS),caller's) jobs"; \
	passed=$$(grep -c '^[^ ]* *passed' $(TEST_DIR)/summary.txt || true); \
	failed=$$(grep -c '^[^ ]* *failed' $(TEST_DIR)/summary.txt || true); \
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

# Rows run MUTANT_JOBS at a time, each row's test MUTANT_TEST_JOBS at a time.
MUTANT_JOBS      ?= 2
MUTANT_TEST_JOBS ?= 2

mutants:
	python3 dv/mutants/mutants.py --table dv/mutants/mutants.tsv run \
	  --units dv/mutants/units_in_ci --jobs $(MUTANT_JOBS) --test-jobs $(MUTANT_TEST_JOBS)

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
