# =============================================================================
# pnr.mk : layout, equivalence and gate-level netlist of the reduced build
# =============================================================================

# Included at the end of tools.mk, before the Makefile sets BUILD, so every
# path here is deferred or built from THC_ROOT.

# The reduced build is laid out unit by unit, and then the top with each unit
# as a block: make pnr runs every unit of PNR_UNITS through synthesis, the
# flow, its abstract, the report check and equivalence, PNR_JOBS units at a
# time, then the top, and fails if any of them fails. make pnr-one takes one
# unit or the top by PNR_TOP and PNR_NAME (PNR_F picks the file list).
PNR_UNITS   ?= thc_plane thc_plane_1 thc_pack thc_unpack thc_fab_port \
               thc_snp_retry thc_out_trk thc_in_trk
PNR_JOBS    ?= 2
PNR_TOP     ?= thc_top
PNR_F       ?= $(THC_ROOT)/rtl/thc_reduced.f
PNR_NAME    ?= $(PNR_TOP)

# A unit whose name is not its module names the module and its parameters.
# Plane 1 differs from plane 0 in logic, so each plane has a layout.
PNR_MODULE_thc_plane_1 = thc_plane
PNR_PARAMS_thc_plane   = Plane=0
PNR_PARAMS_thc_plane_1 = Plane=1
PNR_PARAMS  ?= $(PNR_PARAMS_$(PNR_NAME))

# The top takes every unit as a block (PNR_BLOCKS= lays it out whole).
PNR_BLOCKS  ?= $(if $(filter thc_top,$(PNR_NAME)),$(PNR_UNITS))
PNR_BLACKBOX = $(sort $(foreach unit,$(PNR_BLOCKS),$(or $(PNR_MODULE_$(unit)),$(unit))))

PNR_DIR      = $(THC_ROOT)/build/pnr/$(PNR_NAME)
PNR_NETLIST  = $(PNR_DIR)/synth/$(PNR_TOP).v
PNR_FLOW     = $(PNR_DIR)/flow
PNR_VARIANT  = asap7/$(PNR_NAME)/base
PNR_RESULTS  = $(PNR_FLOW)/results/$(PNR_VARIANT)
PNR_REPORTS  = $(PNR_FLOW)/reports/$(PNR_VARIANT)
PNR_LOGS     = $(PNR_FLOW)/logs/$(PNR_VARIANT)
PNR_CORES   ?= 3
PNR_EXE     ?= $(shell command -v laypnr)
PNR_PLATFORM = $(FLOW_HOME)/platforms/asap7

EQ_DIR       = $(PNR_DIR)/eqcheck
EQ_WALL_S   ?= 3000
EQ_NETLIST  ?= $(PNR_RESULTS)/6_final.v

.PHONY: pnr pnr-one pnr-synth pnr-flow pnr-abstract pnr-blocks pnr-report eqcheck

# -----------------------------------------------------------------------------
# Synthesis of the reduced build
# -----------------------------------------------------------------------------

# The slack gate is off here: the layout repairs the netlist and the report
# of the routed design decides.
pnr-synth:
	@rm -rf $(PNR_DIR)/synth && mkdir -p $(PNR_DIR)/synth
	SYN_DEFINES=THC_ASAP7_MACROS SYN_SLACK_GATE=0 SYN_THREADS=$(PNR_CORES) \
	  SYN_PARAMETERS="$(PNR_PARAMS)" SYN_BLACKBOX="$(PNR_BLACKBOX)" \
	  gatesyn $(THC_ROOT)/tools/synth.tcl $(PNR_TOP) $(PNR_DIR)/synth \
	  $(THC_ROOT)/syn/thc_top.sdc $(PNR_PLATFORM)/lib/NLDM \
	  $(PNR_F) $(THC_ROOT)/syn/asap7_rams.f \
	  2>&1 | tee $(PNR_DIR)/synth/synth.log; \
	  exit $${PIPESTATUS[0]}

$(PNR_NETLIST):
	$(MAKE) --no-print-directory pnr-synth

# -----------------------------------------------------------------------------
# Place and route
# -----------------------------------------------------------------------------

# The flow's own synthesis step is skipped: the netlist and the SDC are put
# in its place and kept by -o, and every later stage runs anew. The virtual
# clock of the port delays follows the clock tree's insertion delay.
PNR_FLOW_MAKE = $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(THC_ROOT)/syn/config.mk WORK_HOME=$(PNR_FLOW) \
  DESIGN_NAME=$(PNR_TOP) DESIGN_NICKNAME=$(PNR_NAME) \
  FLOW_VARIANT=base OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
  POST_SYNTH_TCL=$(THC_ROOT)/tools/pnr_align.tcl \
  SYNTH_NETLIST_FILES=$(PNR_NETLIST) $(PNR_BLOCK_VARS) $(PNR_FLOW_VARS) \
  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

# PNR_FLOW_TARGET=$(PNR_RESULTS)/3_2_place_iop.odb, say, stops at that stage.
PNR_FLOW_TARGET ?= $(PNR_LOGS)/6_report.log

pnr-flow: $(PNR_NETLIST)
	@rm -rf $(PNR_FLOW) && mkdir -p $(PNR_RESULTS) $(PNR_LOGS)
	cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	cp $(THC_ROOT)/syn/thc_top.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	$(PNR_FLOW_MAKE) $(PNR_FLOW_TARGET)

# A unit's abstract for the top: its LEF and one Liberty timing model for each
# corner, from the routed layout or from the stage in PNR_ABSTRACT_SOURCE.
PNR_ABSTRACT_SOURCE ?=
PNR_ABSTRACT = $(PNR_RESULTS)/$(PNR_TOP).lef $(PNR_RESULTS)/$(PNR_TOP)_WC.lib \
               $(PNR_RESULTS)/$(PNR_TOP)_BC.lib

pnr-abstract:
	@rm -f $(PNR_ABSTRACT)
	$(PNR_FLOW_MAKE) $(if $(PNR_ABSTRACT_SOURCE),ABSTRACT_SOURCE=$(PNR_ABSTRACT_SOURCE)) \
	  do-generate_abstract
	@for view in $(PNR_ABSTRACT); do \
	  test -s $$view || { echo "FAIL abstract: no $$view"; exit 1; }; done

# -----------------------------------------------------------------------------
# Abstracts of the units for the top
# -----------------------------------------------------------------------------

# Each unit's LEF and corner views go into one folder under the cell name
# that the top netlist gives the unit, and the flow reads that folder.
PNR_BLOCK_DIR  = $(PNR_DIR)/blocks
PNR_BLOCK_VARS = $(if $(PNR_BLOCKS),THC_BLOCKS=$(PNR_BLOCK_DIR))
pnr_comma     := ,
pnr_empty     :=
pnr_space     := $(pnr_empty) $(pnr_empty)
pnr_unit_view  = $(1):$(or $(PNR_MODULE_$(1)),$(1)):$(THC_ROOT)/build/pnr/$(1)/flow/results/asap7/$(1)/base:$(subst $(pnr_space),$(pnr_comma),$(strip $(PNR_PARAMS_$(1))))

pnr-blocks: $(PNR_NETLIST)
	@test -n "$(PNR_BLOCKS)" || { echo "FAIL pnr-blocks: PNR_BLOCKS is empty"; exit 1; }
	@rm -rf $(PNR_BLOCK_DIR)
	python3 $(THC_ROOT)/tools/pnr_blocks.py --log $(PNR_DIR)/synth/synth.log \
	  --netlist $(PNR_NETLIST) --out $(PNR_BLOCK_DIR) \
	  $(foreach unit,$(PNR_BLOCKS),$(call pnr_unit_view,$(unit)))

pnr-report:
	python3 $(THC_ROOT)/syn/pnr_report.py $(PNR_REPORTS)

# -----------------------------------------------------------------------------
# Every unit and the top, and one of them from netlist to equivalence
# -----------------------------------------------------------------------------

PNR_STATUS = $(THC_ROOT)/build/pnr/status

# The top needs every unit's abstract, and is laid out once all units have
# run, whether they passed or not.
pnr:
	@rm -rf $(PNR_STATUS) && mkdir -p $(PNR_STATUS)
	-$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-unit-,$(PNR_UNITS))
	-$(MAKE) --no-print-directory pnr-unit-thc_top
	@failed=0; for unit in $(PNR_UNITS) thc_top; do \
	  if [ -f $(PNR_STATUS)/$$unit ]; then line=$$(cat $(PNR_STATUS)/$$unit); \
	  else line="FAIL no result"; fi; \
	  printf '%-16s %s\n' $$unit "$$line"; \
	  case "$$line" in PASS*) ;; *) failed=1 ;; esac; \
	done; \
	if [ $$failed -ne 0 ]; then echo "FAIL pnr"; exit 1; fi; echo "PASS pnr"

pnr-unit-%:
	@mkdir -p $(THC_ROOT)/build/pnr/$*
	@echo "pnr: $* started, log build/pnr/$*/pnr.log"
	@$(MAKE) --no-print-directory -S pnr-one PNR_TOP=$(or $(PNR_MODULE_$*),$*) PNR_NAME=$* \
	  > $(THC_ROOT)/build/pnr/$*/pnr.log 2>&1; status=$$?; \
	  tail -n 30 $(THC_ROOT)/build/pnr/$*/pnr.log; exit $$status

# Each step writes the unit's status before it runs, so a crash leaves the
# step that did not finish.
pnr-one:
	@mkdir -p $(PNR_STATUS)
	@echo "FAIL synthesis" > $(PNR_STATUS)/$(PNR_NAME)
	$(MAKE) --no-print-directory pnr-synth
ifneq ($(PNR_BLOCKS),)
	@echo "FAIL unit abstracts" > $(PNR_STATUS)/$(PNR_NAME)
	$(MAKE) --no-print-directory pnr-blocks
endif
	@echo "FAIL layout flow" > $(PNR_STATUS)/$(PNR_NAME)
	$(MAKE) --no-print-directory pnr-flow
ifneq ($(filter $(PNR_NAME),$(PNR_UNITS)),)
	@echo "FAIL abstract" > $(PNR_STATUS)/$(PNR_NAME)
	$(MAKE) --no-print-directory pnr-abstract
endif
	@echo "FAIL report check" > $(PNR_STATUS)/$(PNR_NAME)
	$(MAKE) --no-print-directory pnr-report
	@echo "FAIL equivalence" > $(PNR_STATUS)/$(PNR_NAME)
	$(MAKE) --no-print-directory eqcheck
	@echo "PASS" > $(PNR_STATUS)/$(PNR_NAME)

# -----------------------------------------------------------------------------
# Equivalence of the routed netlist and the RTL
# -----------------------------------------------------------------------------

# The routed netlist by default; EQ_NETLIST=$(PNR_NETLIST) checks the
# synthesized one. The checker refuses inputs in its working folder, so they
# go one folder below it. Macros, and in the top the units, are compared at
# their pins.
EQ_MACRO_LIBS = $(foreach macro,$(ASAP7_MACROS),$(PNR_PLATFORM)/lib/NLDM/$(macro).lib)
EQ_CELL_LIBS  = $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                  SIMPLE_RVT_SS_nldm_211120.lib.gz,$(PNR_PLATFORM)/lib/NLDM/asap7sc7p5t_$(group))

eqcheck:
	@test -f $(EQ_NETLIST) || { echo "FAIL eqcheck: no netlist $(EQ_NETLIST), run make pnr"; exit 1; }
	@test -d $(PNR_DIR)/synth/stages || { echo "FAIL eqcheck: no synthesis stages"; exit 1; }
	@rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)/in
	gatesyn ref --top $(PNR_TOP) -D THC_ASAP7_MACROS $(addprefix --lib ,$(EQ_MACRO_LIBS)) \
	  $(addprefix -G ,$(PNR_PARAMS)) $(addprefix --blackbox ,$(PNR_BLACKBOX)) \
	  $(if $(PNR_BLACKBOX),--boxes-by-parameters) \
	  --findings $(EQ_DIR)/in/ref.findings -o $(EQ_DIR)/in/ref.v \
	  $(addprefix -f ,$(PNR_F)) -f $(THC_ROOT)/syn/asap7_rams.f \
	  > $(EQ_DIR)/ref.log 2>&1 || { cat $(EQ_DIR)/ref.log; exit 1; }
	cp $(EQ_NETLIST) $(EQ_DIR)/in/net.v
	cp -r $(PNR_DIR)/synth/stages $(EQ_DIR)/in/stages
	python3 $(THC_ROOT)/tools/eq_job.py --top $(PNR_TOP) --findings $(EQ_DIR)/in/ref.findings \
	  --wall $(EQ_WALL_S) --threads $(PNR_CORES) $(EQ_CELL_LIBS) $(EQ_MACRO_LIBS) \
	  > $(EQ_DIR)/job.yaml
	cd $(EQ_DIR) && eqcheck --config job.yaml > eqcheck.log 2>&1; \
	  status=$$?; tail -n 20 eqcheck.log; \
	  if [ $$status -eq 0 ]; then echo "PASS eqcheck"; else echo "FAIL eqcheck: exit $$status"; fi; \
	  exit $$status
