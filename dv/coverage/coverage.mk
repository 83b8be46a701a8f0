# =============================================================================
# coverage.mk : line, branch and cover point coverage of the RTL
# =============================================================================

COV_DIR        := $(BUILD)/coverage
COV_INC        := +incdir+$(THC_ROOT)/dv/coverage
COV_BIND       := $(COV_INC) $(THC_ROOT)/dv/coverage/thc_top_cover.sv $(THC_ROOT)/dv/coverage/thc_top_cover_bind.sv
COV_BIND_LINK  := $(COV_INC) $(addprefix $(THC_ROOT)/dv/coverage/,thc_llr_cover.sv thc_lane_cover.sv \
                  thc_train_cover.sv thc_link_cover_bind.sv)
COV_BIND_PACK  := $(COV_INC) $(THC_ROOT)/dv/coverage/thc_pack_cover.sv $(THC_ROOT)/dv/coverage/thc_pack_cover_bind.sv
COV_GROUPS     := $(THC_ROOT)/dv/coverage/thc_cover_link.svh $(THC_ROOT)/dv/coverage/thc_cover_txn.svh
COV_EXCLUSIONS := $(THC_ROOT)/dv/coverage/exclusions
COV_KNOWN      := $(THC_ROOT)/dv/coverage/known_failures
COV_LINE_MIN   ?= 90
COV_BRANCH_MIN ?= 90
COVERAGE_JOBS  ?= $(TEST_JOBS)

# Each build compiles on its own jobs, started without this make's job
# server, which it would otherwise share with the runs. Loops are kept rolled
# (--unroll-count 1): unrolled with line coverage, the lane testbench's
# checking loops made one function of 670,000 lines (40 MB of C++) that the
# compiler had not finished after 72 minutes. Unrolling adds no coverage
# point, it only copies the counters. Module inlining is turned off, so that
# every module is compiled once however often it is instantiated. The
# top-level and mesh testbenches also keep their tasks as functions, which
# read module variables (IMPURE); inlined, every call of a register access
# is copied into one function of 35 MB. The C++ is compiled at -O1, and its
# constructors at -O0: the default -Os took the lane build from 48 s to 69 s
# and saved 1 s of its 9 s run.
COV_BUILD_JOBS     ?= 1
COV_TOP_BUILD_JOBS ?= 1
COV_BUILD_OPTS     ?= -fno-inline --unroll-count 1 --output-split 20000 --output-split-cfuncs 2000 \
                      --output-groups 24 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0
cov_jobs = $(if $(filter top_reduced mesh_reduced,$1),$(COV_TOP_BUILD_JOBS),$(COV_BUILD_JOBS))
COV_TASK_OPTS  ?= -fno-inline-funcs -Wno-IMPURE
COV_REDUCED_NOTE := the top-level and mesh runs and so every cover point are on the reduced build \
                    (THC_REDUCED, smaller trackers), not the full build

# -----------------------------------------------------------------------------
# Builds: top, sources and defines of each testbench
# -----------------------------------------------------------------------------

# The top-level and mesh benches are built on the reduced build only: with
# the cover points bound in, the full build does not finish compiling within
# the CI time, and the reduced build is the same RTL with smaller trackers.
# Their runs are named in COV_TOP_RUNS and COV_MESH_RUNS below.
COV_BUILDS ?= top_reduced mesh_reduced link lane lane_pair llr handoff train \
              intrk intrk_reduced pack pack_reduced outtrk outtrk_reduced route csr ram ram_macros

# The coverage build compiles C harnesses as C++, so each one is also
# compiled through a wrapper that gives its functions the C linkage of their
# imports. The wrappers are written into the build folder.
cov_c_top         := $(THC_ROOT)/dv/top/tb_top_regs_dpi.c
cov_c_top_reduced := $(cov_c_top)
cov_c_mesh_reduced := $(cov_c_top) $(THC_ROOT)/dv/mesh/tb_mesh_regs_dpi.c
cov_c_link        := $(THC_ROOT)/dv/common/crc_dpi.c
cov_c_llr         := $(THC_ROOT)/dv/llr/crc_dpi.c
cov_c_handoff     := $(cov_c_llr)
cov_c_csr         := $(THC_ROOT)/dv/csr/csr_regs_dpi.c

cov_top_top            := tb_top
cov_src_top            := -f $(TOP_FULL_F) $(COV_BIND) $(COV_TASK_OPTS)
cov_top_top_reduced    := tb_top
cov_src_top_reduced    := -f $(TOP_REDUCED_F) $(COV_BIND) $(COV_DEF)THC_REDUCED $(COV_TASK_OPTS)
cov_top_mesh_reduced   := tb_mesh
cov_src_mesh_reduced   := -f $(MESH_F) $(COV_BIND) $(COV_DEF)THC_REDUCED $(COV_TASK_OPTS)
cov_top_link           := tb_link
cov_src_link           := -f $(THC_ROOT)/dv/link/tb_link.f $(COV_BIND_LINK) $(COV_LIBZ)
cov_top_lane           := tb_lane
cov_src_lane           := -f $(THC_ROOT)/dv/lane/tb_lane.f $(COV_BIND_LINK)
cov_top_lane_pair      := tb_lane_pair
cov_src_lane_pair      := -f $(THC_ROOT)/dv/lane/tb_lane_pair.f $(COV_BIND_LINK)
cov_top_llr            := tb_llr
cov_src_llr            := $(LLR_RTL) -f $(THC_ROOT)/dv/llr/llr_tb.f $(COV_BIND_LINK) $(COV_LIBZ)
cov_top_handoff        := tb_handoff
cov_src_handoff        := $(LLR_RTL) -f $(THC_ROOT)/dv/llr/handoff_tb.f $(COV_BIND_LINK) $(COV_LIBZ)
cov_top_train          := tb_train
cov_src_train          := $(patsubst rtl/%,$(THC_ROOT)/rtl/%,$(patsubst dv/%,$(THC_ROOT)/dv/%,$(TRAIN_FILES))) $(COV_BIND_LINK)
cov_top_intrk          := tb_intrk
cov_src_intrk          := -f $(THC_ROOT)/dv/intrk/tb_intrk.f
cov_top_intrk_reduced  := tb_intrk
cov_src_intrk_reduced  := -f $(THC_ROOT)/dv/intrk/tb_intrk.f $(COV_DEF)THC_REDUCED
cov_top_pack           := tb_pack
cov_src_pack           := -f $(THC_ROOT)/dv/pack/tb_pack.f $(COV_BIND_PACK)
cov_top_pack_reduced   := tb_pack
cov_src_pack_reduced   := -f $(THC_ROOT)/dv/pack/tb_pack.f $(COV_BIND_PACK) $(COV_DEF)THC_REDUCED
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

# Coverage runs a share of make test's runs, so that the whole target fits
# in the CI time: every top-level run named below (test:seed, from the full
# and failover lists of make test, on the reduced build), the mesh runs
# named (test:seed[:plusargs], on the reduced build), the link runs named
# (test:seed[:plusargs]) and every run of the other benches, the handoff
# phases that run alone among them. The top-level
# and mesh runs are those that reach cover points the others do not.
# target1, dr1_wb_burst and replay_full are left out: their checks hold the
# full build's figures (90% of data slots busy, 256 dirty lines before the
# burst, 255 unacknowledged flits within 2,000 cycles), which the reduced
# build's smaller trackers do not reach in either simulator. Of the credit
# runs only credit_snp is taken, because the others stop at once on the
# reduced build with their class out of reach.
COV_TOP_RUNS ?= smoke:1 random:2 latency:4 reset_mid_traffic:7 reset_peer_mid:62 \
                retrain_mid:64 plane_disable_mid:69 dr2_snp_id_reuse:9 \
                t2_kill_p0:31 t2_kill_p1:32 t2_kill_one_way:33 restore:34 snoop_race_failover:36 \
                wb_snoop_failover:38 retrain_replay:39 both_down_report:40 peer_lost:44 \
                recovery_timeout:45 prelink:46 ft4_snoop_retry:50 ft3_stale_copy:52 \
                ft3b_carrier_down:54 ft5_retry_order:53 hold_stream1:65 retry_meets_answer:66 \
                kill_slow_detect:67 both_back_cut0:55 credit_snp:82 err_rsp:86 replay_limit:87 \
                lane_train:88 lane_detect:89 snoop_retry_planes:90 tunnel_p1:91 sr8_apb:92 \
                sr8_det_zero:93 err_log:101
COV_MESH_RUNS ?= lane_faults:3:+fault_ppm=100000 random:1 plane_kill:2 reset_socket:4
COV_LINK_RUNS ?= clean:1 flips:2 heavy:4 wrap:6 ones1:7 ones100:8 trans:9 reverse:10 reset:11 first:13 \
                 kill:14 killzero:15 nak:21 masked:23:+lane=9 masked_rows:25:+lane=3 stuck:37:+lane=0 \
                 trans100:40:+lane=7 noise:44 width_s1:46 width_ack:47 width_kill:48 twolane:1001

COV_RUNS := \
  $(foreach run,$(COV_TOP_RUNS),\
    top_reduced:$(call cov_field,$(run),1).$(call cov_field,$(run),2):$(call cov_field,$(run),2):+test=$(call cov_field,$(run),1)) \
  $(foreach run,$(COV_MESH_RUNS),\
    mesh_reduced:$(call cov_field,$(run),1).$(call cov_field,$(run),2):$(call cov_field,$(run),2):+test=$(call cov_field,$(run),1):$(subst $(eval) ,:,$(MESH_ARGS)):$(subst $(eval) ,:,$(wordlist 3,9,$(subst :, ,$(run))))) \
  $(foreach run,$(COV_LINK_RUNS),\
    link:$(call cov_field,$(run),1).$(call cov_field,$(run),2):$(call cov_field,$(run),2):+test=$(call cov_field,$(run),1):$(subst $(eval) ,:,$(wordlist 3,9,$(subst :, ,$(run))))) \
  $(foreach seed,$(LANE_SEEDS),lane:seed$(seed):$(seed) lane_pair:seed$(seed):$(seed)) \
  $(foreach seed,$(LLR_SEEDS),llr:seed$(seed):$(seed) handoff:seed$(seed):$(seed)) \
  $(foreach run,$(LLR_PHASE_RUNS),handoff:$(subst :,.,$(run)):$(lastword $(subst :, ,$(run))):+phase=$(firstword $(subst :, ,$(run)))) \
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

.PHONY: coverage cov-check cov-builds cov-runs cov-report

$(COV_DIR)/%/obj/sim:
	@mkdir -p $(COV_DIR)/$*
	@for file in $(cov_c_$*); do \
	  printf 'extern "C" {\n#include "%s"\n}\n' $$file > $(COV_DIR)/$*/c_$$(basename $$file .c).cpp; \
	done
	@cd $(COV_DIR)/$* && start=$$(date +%s); TIMEFORMAT='%3U %3S'; \
	{ time env -u MAKEFLAGS -u MFLAGS $(COV_BUILD) --verilate-jobs $(call cov_jobs,$*) --build-jobs $(call cov_jobs,$*) \
	  $(COV_BUILD_OPTS) --top-module $(cov_top_$*) $(cov_src_$*) \
	  $(foreach file,$(cov_c_$*),c_$(basename $(notdir $(file))).cpp) --Mdir obj -o sim \
	  > build.log 2>&1; } 2> build.cpu; \
	echo "$$? $$(( $$(date +%s) - start )) $$(awk '{ print $$1 + $$2 }' build.cpu)" > build.rc; \
	test -x obj/sim || echo "FAIL coverage build $*, see $(COV_DIR)/$*/build.log"

# a run waits for its build; $(COV_DIR)/BUILD/NAME.rc
.SECONDEXPANSION:
$(COV_DIR)/%.rc: $$(COV_DIR)/$$(firstword $$(subst /, ,$$*))/obj/sim FORCE
	$(call sim_run,$(COV_DIR)/$*.log,$(COV_DIR)/$(firstword $(subst /, ,$*)),$(strip \
	  ./obj/sim $(COV_SEED)$(call cov_field,$(call cov_run,$*),3) \
	  $(COV_FILE)$(notdir $*).dat $(wordlist 4,20,$(subst :, ,$(call cov_run,$*)))))

cov-builds: $(foreach build,$(COV_BUILDS),$(COV_DIR)/$(build)/obj/sim)

cov-runs: $(call cov_rc,$(COV_RUNS_SELECTED))

# judges the runs of a finished cov-runs and writes the report
cov-report:
	@status=0; \
	for build in $(COV_BUILDS); do \
	  test -x $(COV_DIR)/$$build/obj/sim || { echo "FAIL coverage build $$build, see $(COV_DIR)/$$build/build.log"; status=1; }; \
	done; \
	for run in $(COV_RUNS_SELECTED); do \
	  build=$${run%%:*}; rest=$${run#*:}; name=$${rest%%:*}; \
	  log=$(COV_DIR)/$$build/$$name.log; \
	  rc=$$(cut -d' ' -f1 $(COV_DIR)/$$build/$$name.rc 2>/dev/null); \
	  expect=$$(awk -v key="$$build:$$name" '/^[^ #]/ { listed = ($$1 == key) } \
	    listed && $$1 == "expect" { sub(/^ *expect /, ""); print; exit }' $(COV_KNOWN)); \
	  last=$$(grep '^FAIL' $$log 2>/dev/null | tail -n 1); \
	  if [ "$$rc" = 0 ] && grep -q '^PASS' $$log && ! grep -q '^FAIL' $$log; then \
	    if [ -n "$$expect" ]; then echo "XPASS $$build $$name: listed in $(notdir $(COV_KNOWN)) but passes"; status=1; fi; \
	  elif [ -n "$$expect" ] && [ -n "$$rc" ] && [ "$$rc" != 0 ] && printf '%s\n' "$$last" | grep -Eqx -- "$$expect"; then \
	    echo "XFAIL $$build $$name: known issue, $$last"; \
	  else \
	    echo "FAIL $$build $$name: exit $${rc:-none}, see $$log"; status=1; \
	  fi; \
	done; \
	dats=$$(ls $(COV_DIR)/*/*.dat 2>/dev/null); \
	test -n "$$dats" || { echo "FAIL coverage: no coverage data written"; exit 1; }; \
	$(COV_MERGE) --write $(COV_DIR)/merged.dat $$dats || exit 1; \
	python3 $(THC_ROOT)/dv/coverage/cov_report.py --root $(THC_ROOT) --data $(COV_DIR)/merged.dat \
	  --exclusions $(COV_EXCLUSIONS) --line-min $(COV_LINE_MIN) --branch-min $(COV_BRANCH_MIN) \
	  $(addprefix --cover-source ,$(COV_GROUPS)) \
	  --note "builds: $(COV_BUILDS)" \
	  $(if $(filter top_reduced mesh_reduced,$(COV_BUILDS)),--note "$(COV_REDUCED_NOTE)") \
	  --out $(COV_DIR)/report.txt || status=1; \
	for build in $(COV_BUILDS); do \
	  printf 'build %-16s %s\n' $$build "$$(awk '{ printf "%d s, %.0f processor s", $$2, $$3 }' $(COV_DIR)/$$build/build.rc 2>/dev/null)"; \
	done; \
	awk 'FNR == 1 { cpu += $$4; if (first == "" || $$2 < first) first = $$2; if ($$3 > last) last = $$3 } \
	  END { printf "runs: %.0f processor s, %.0f s from the first start to the last end\n", cpu, (last - first) / 1000 }' \
	  $(wildcard $(call cov_rc,$(COV_RUNS_SELECTED))) /dev/null; \
	echo "$(words $(COV_RUNS_SELECTED)) runs on $(words $(COV_BUILDS)) builds, report in $(COV_DIR)/report.txt"; \
	if [ $$status -eq 0 ]; then echo "PASS coverage"; else echo "FAIL coverage"; fi; \
	exit $$status

cov-check: cov-runs
	@$(MAKE) --no-print-directory cov-report

coverage:
	@rm -rf $(COV_DIR) && mkdir -p $(COV_DIR)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(COVERAGE_JOBS)) cov-runs; \
	$(MAKE) --no-print-directory cov-report; status=$$?; \
	echo "coverage wall time $$(( $$(date +%s) - start )) s, $(COVERAGE_JOBS) jobs"; \
	exit $$status
