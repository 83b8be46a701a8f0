# =============================================================================
# coverage.mk : line, branch and cover point coverage of the RTL
# =============================================================================

COV_DIR        := $(BUILD)/coverage
COV_BIND       := $(THC_ROOT)/dv/coverage/thc_top_cover.sv $(THC_ROOT)/dv/coverage/thc_top_cover_bind.sv
COV_EXCLUSIONS := $(THC_ROOT)/dv/coverage/exclusions
COV_KNOWN      := $(THC_ROOT)/dv/coverage/known_failures
COV_LINE_MIN   ?= 90
COV_BRANCH_MIN ?= 90

# -----------------------------------------------------------------------------
# Builds: top, sources and defines of each testbench
# -----------------------------------------------------------------------------

# The in_trk bench is left out: Verilator 5.052 writes C++ for it that does
# not compile (a struct holding a queue, cleared by '{default: 0}), so in_trk
# and snp_retry are counted through the top-level and mesh benches alone.
COV_BUILDS ?= top top_reduced mesh link lane lane_pair llr handoff train \
              pack pack_reduced outtrk outtrk_reduced route csr ram ram_macros

# The coverage build compiles C harnesses as C++, so each one is also
# compiled through a wrapper that gives its functions the C linkage of their
# imports. The wrappers are written into the build folder.
cov_c_top         := $(THC_ROOT)/dv/top/tb_top_regs_dpi.c
cov_c_top_reduced := $(cov_c_top)
cov_c_mesh        := $(cov_c_top) $(THC_ROOT)/dv/mesh/tb_mesh_regs_dpi.c
cov_c_link        := $(THC_ROOT)/dv/common/crc_dpi.c
cov_c_llr         := $(THC_ROOT)/dv/llr/crc_dpi.c
cov_c_handoff     := $(cov_c_llr)
cov_c_csr         := $(THC_ROOT)/dv/csr/csr_regs_dpi.c

cov_top_top            := tb_top
cov_src_top            := -f $(TOP_FULL_F) $(COV_BIND)
cov_top_top_reduced    := tb_top
cov_src_top_reduced    := -f $(TOP_REDUCED_F) $(COV_BIND) $(COV_DEF)THC_REDUCED
cov_top_mesh           := tb_mesh
cov_src_mesh           := -f $(MESH_F) $(COV_BIND)
cov_top_link           := tb_link
cov_src_link           := -f $(THC_ROOT)/dv/link/tb_link.f $(COV_LIBZ)
cov_top_lane           := tb_lane
cov_src_lane           := -f $(THC_ROOT)/dv/lane/tb_lane.f
cov_top_lane_pair      := tb_lane_pair
cov_src_lane_pair      := -f $(THC_ROOT)/dv/lane/tb_lane_pair.f
cov_top_llr            := tb_llr
cov_src_llr            := $(LLR_RTL) -f $(THC_ROOT)/dv/llr/llr_tb.f $(COV_LIBZ)
cov_top_handoff        := tb_handoff
cov_src_handoff        := $(LLR_RTL) -f $(THC_ROOT)/dv/llr/handoff_tb.f $(COV_LIBZ)
cov_top_train          := tb_train
cov_src_train          := $(patsubst rtl/%,$(THC_ROOT)/rtl/%,$(patsubst dv/%,$(THC_ROOT)/dv/%,$(TRAIN_FILES)))
cov_top_intrk          := tb_intrk
cov_src_intrk          := -f $(THC_ROOT)/dv/intrk/tb_intrk.f
cov_top_intrk_reduced  := tb_intrk
cov_src_intrk_reduced  := -f $(THC_ROOT)/dv/intrk/tb_intrk.f $(COV_DEF)THC_REDUCED
cov_top_pack           := tb_pack
cov_src_pack           := -f $(THC_ROOT)/dv/pack/tb_pack.f
cov_top_pack_reduced   := tb_pack
cov_src_pack_reduced   := -f $(THC_ROOT)/dv/pack/tb_pack.f $(COV_DEF)THC_REDUCED
cov_top_outtrk         := tb_outtrk
cov_src_outtrk         := -f $(THC_ROOT)/dv/outtrk/tb_outtrk.f
cov_top_outtrk_reduced := tb_outtrk
cov_src_outtrk_reduced := -f $(THC_ROOT)/dv/outtrk/tb_outtrk.f $(COV_DEF)THC_REDUCED
cov_top_route          := tb_route
cov_src_route          := -f $(THC_ROOT)/dv/route/tb_route.f
cov_top_csr            := thc_csr_tb
cov_src_csr            := -f $(THC_ROOT)/dv/csr/thc_csr_tb.f
cov_top_ram            := thc_ram_tb
cov_src_ram            := -f $(THC_ROOT)/dv/macros/thc_ram_tb.f
cov_top_ram_macros     := thc_ram_tb
cov_src_ram_macros     := -f $(THC_ROOT)/dv/macros/thc_ram_tb.f $(COV_DEF)THC_ASAP7_MACROS

# -----------------------------------------------------------------------------
# Runs: the runs of make test, as build:name:seed:plusargs
# -----------------------------------------------------------------------------

cov_field = $(word $2,$(subst :, ,$1))

COV_RUNS := \
  $(foreach run,$(filter full:%,$(TOP_RUNS) $(TOP_FAILOVER_RUNS)),\
    top:$(call cov_field,$(run),2).$(call cov_field,$(run),3):$(call cov_field,$(run),3):+test=$(call cov_field,$(run),2)) \
  $(foreach run,$(filter reduced:%,$(TOP_RUNS) $(TOP_FAILOVER_RUNS)),\
    top_reduced:$(call cov_field,$(run),2).$(call cov_field,$(run),3):$(call cov_field,$(run),3):+test=$(call cov_field,$(run),2)) \
  $(foreach run,$(MESH_RUNS),\
    mesh:$(call cov_field,$(run),2).$(call cov_field,$(run),3):$(call cov_field,$(run),3):+test=$(call cov_field,$(run),2):$(subst $(eval) ,:,$(MESH_ARGS)):$(subst $(eval) ,:,$(wordlist 4,9,$(subst :, ,$(run))))) \
  $(foreach run,$(filter-out backplane:%,$(LINK_RUNS)),\
    link:$(call cov_field,$(run),1).$(call cov_field,$(run),2):$(call cov_field,$(run),2):+test=$(call cov_field,$(run),1):$(subst $(eval) ,:,$(wordlist 3,9,$(subst :, ,$(run))))) \
  $(foreach seed,$(LANE_SEEDS),lane:seed$(seed):$(seed) lane_pair:seed$(seed):$(seed)) \
  $(foreach seed,$(LLR_SEEDS),llr:seed$(seed):$(seed) handoff:seed$(seed):$(seed)) \
  $(foreach seed,$(TRAIN_SEEDS),train:seed$(seed):$(seed)) \
  $(foreach seed,$(INTRK_SEEDS),intrk:seed$(seed):$(seed)) \
  $(foreach seed,$(INTRK_REDUCED_SEEDS),intrk_reduced:seed$(seed):$(seed)) \
  $(foreach seed,$(PACK_SEEDS),pack:seed$(seed):$(seed)) \
  $(foreach seed,$(PACK_REDUCED_SEEDS),pack_reduced:seed$(seed):$(seed)) \
  $(foreach seed,$(OUTTRK_SEEDS),outtrk:seed$(seed):$(seed) outtrk_reduced:seed$(seed):$(seed)) \
  $(foreach seed,$(ROUTE_SEEDS),route:seed$(seed):$(seed)) \
  $(foreach seed,$(CSR_SEEDS),csr:seed$(seed):$(seed):+seed=$(seed)) \
  $(foreach seed,$(RAM_SEEDS),ram:seed$(seed):$(seed):+trace=seed$(seed).trace \
    ram_macros:seed$(seed):$(seed):+trace=seed$(seed).trace)

COV_RUNS_SELECTED = $(filter $(addsuffix :%,$(COV_BUILDS)),$(COV_RUNS))
cov_rc  = $(foreach run,$1,$(COV_DIR)/$(call cov_field,$(run),1)/$(call cov_field,$(run),2).rc)
cov_run = $(firstword $(foreach run,$(COV_RUNS),$(if $(filter $1,\
            $(call cov_field,$(run),1)/$(call cov_field,$(run),2)),$(run))))

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------

.PHONY: coverage cov-check cov-builds

$(COV_DIR)/%/obj/sim:
	@mkdir -p $(COV_DIR)/$*
	@for file in $(cov_c_$*); do \
	  printf 'extern "C" {\n#include "%s"\n}\n' $$file > $(COV_DIR)/$*/c_$$(basename $$file .c).cpp; \
	done
	@cd $(COV_DIR)/$* && $(COV_BUILD) --top-module $(cov_top_$*) $(cov_src_$*) \
	  $(foreach file,$(cov_c_$*),c_$(basename $(notdir $(file))).cpp) --Mdir obj -o sim \
	  > build.log 2>&1 || { echo "FAIL coverage build $*, see $(COV_DIR)/$*/build.log"; exit 1; }

# a run waits for its build; $(COV_DIR)/BUILD/NAME.rc
.SECONDEXPANSION:
$(COV_DIR)/%.rc: $$(COV_DIR)/$$(firstword $$(subst /, ,$$*))/obj/sim FORCE
	$(call sim_run,$(COV_DIR)/$*.log,$(COV_DIR)/$(firstword $(subst /, ,$*)),$(strip \
	  ./obj/sim $(COV_SEED)$(call cov_field,$(call cov_run,$*),3) \
	  $(COV_FILE)$(notdir $*).dat $(wordlist 4,20,$(subst :, ,$(call cov_run,$*)))))

cov-builds: $(foreach build,$(COV_BUILDS),$(COV_DIR)/$(build)/obj/sim)

cov-check: $(call cov_rc,$(COV_RUNS_SELECTED))
	@status=0; \
	for run in $(COV_RUNS_SELECTED); do \
	  build=$${run%%:*}; rest=$${run#*:}; name=$${rest%%:*}; \
	  log=$(COV_DIR)/$$build/$$name.log; \
	  rc=$$(cut -d' ' -f1 $(COV_DIR)/$$build/$$name.rc 2>/dev/null); \
	  known=$$(grep -v '^#' $(COV_KNOWN) | grep -c "^$$build:$$name " || true); \
	  if [ "$$rc" = 0 ] && grep -q '^PASS' $$log && ! grep -q '^FAIL' $$log; then \
	    if [ $$known -ne 0 ]; then echo "XPASS $$build $$name: listed in $(notdir $(COV_KNOWN)) but passes"; status=1; fi; \
	  elif [ $$known -ne 0 ]; then \
	    echo "XFAIL $$build $$name: known issue, exit $${rc:-none}"; \
	  else \
	    echo "FAIL $$build $$name: exit $${rc:-none}, see $$log"; status=1; \
	  fi; \
	done; \
	dats=$$(ls $(COV_DIR)/*/*.dat 2>/dev/null); \
	test -n "$$dats" || { echo "FAIL coverage: no coverage data written"; exit 1; }; \
	$(COV_MERGE) --write $(COV_DIR)/merged.dat $$dats || exit 1; \
	python3 $(THC_ROOT)/dv/coverage/cov_report.py --root $(THC_ROOT) --data $(COV_DIR)/merged.dat \
	  --exclusions $(COV_EXCLUSIONS) --line-min $(COV_LINE_MIN) --branch-min $(COV_BRANCH_MIN) \
	  --out $(COV_DIR)/report.txt || status=1; \
	echo "$$(ls $(COV_DIR)/*/*.rc | wc -l) runs on $(words $(COV_BUILDS)) builds, report in $(COV_DIR)/report.txt"; \
	if [ $$status -eq 0 ]; then echo "PASS coverage"; else echo "FAIL coverage"; fi; \
	exit $$status

coverage:
	@rm -rf $(COV_DIR) && mkdir -p $(COV_DIR)
	@$(MAKE) --no-print-directory $(RUN_JOBS) cov-check
