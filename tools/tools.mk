# =============================================================================
# tools.mk : tool commands used by the make targets
# =============================================================================

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------

# usage: $(SIM) -f LIST.f harness.c $(SIM_TOP) tb $(SIM_SEED) 3 $(SIM_DEF)NAME
# One thread a run, because the test targets run many simulations side by
# side: a smoke run of the top bench took 51 processor seconds on one thread
# and 107 on the default threads, with the same log.
SIM_THREADS ?= 1
SIM         ?= poppy sim --timescale 1ns/1ps --threads $(SIM_THREADS) --build-threads $(SIM_THREADS)
SIM_TOP     ?= --top
SIM_SEED    ?= --seed
SIM_DEF     ?= +define+

# a run whose named modules start from random two-state values, seed N:
# $(SIM_RANDOM_START)N $(SIM_RANDOM_MODULE) MODULE
SIM_RANDOM_START  ?= --two-state=random:
SIM_RANDOM_MODULE ?= --two-state-module

# zlib for the CRC reference through DPI-C
SIM_ZLIB ?= -sv_lib $(basename $(shell $(CC) -print-file-name=libz.so))

# compile without a run, for the mutant build check
SIM_COMPILE ?= poppy sim --lint-only --timescale 1ns/1ps

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------

# usage: $(COV_BUILD) --top-module tb -f LIST.f harness.c $(COV_DEF)NAME --Mdir obj -o sim
# ENUMVALUE is kept a warning, because testbenches clear structs with enum
# fields by a plain '0.
COV_BUILD ?= verilator --binary --timing --assert --coverage-line --coverage-user \
             -Wno-fatal -Wno-lint -Wno-style -Wno-ENUMVALUE
COV_DEF   ?= +define+
COV_LIBZ  ?= -LDFLAGS -lz

# usage: ./obj/sim $(COV_SEED)3 $(COV_FILE)run.dat +test=NAME
COV_SEED  ?= +verilator+seed+
COV_FILE  ?= +verilator+coverage+file+

# usage: $(COV_MERGE) --write merged.dat RUN.dat..
COV_MERGE ?= verilator_coverage

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

VLINT    ?= verilator --lint-only -Wall --timing --quiet $(THC_ROOT)/lint/verilator.vlt
SLANG    ?= slang --quiet -f $(THC_ROOT)/lint/slang.f

# -----------------------------------------------------------------------------
# Elaboration check and synthesis
# -----------------------------------------------------------------------------

# usage: $(ELAB) TOP LOG_DIR LIST.f..
ELAB     ?= $(THC_ROOT)/tools/elab.sh

# usage: SYN_DEFINES=NAME $(SYN) TOP OUT_DIR SDC LIB_DIR LIST.f..
SYN      ?= gatesyn $(THC_ROOT)/tools/synth.tcl

# -----------------------------------------------------------------------------
# Commands that CI needs on PATH
# -----------------------------------------------------------------------------

TOOL_COMMANDS ?= poppy gatesyn verilator verilator_coverage slang sby yosys

# -----------------------------------------------------------------------------
# Gate-level simulation, layout and equivalence
# -----------------------------------------------------------------------------

# usage: $(SIM_GLS) -f LIST.f NETLIST.v $(SIM_GLS_CELLS) $(SIM_TOP) tb ..
# The kit's cell models run without their specify blocks. An unknown that
# reaches the RAM models reports on every edge, so the run ends at the 200th
# error rather than fill the disk; the target then fails.
SIM_GLS_THREADS ?= 1
SIM_GLS       ?= $(SIM) -nospecify --threads $(SIM_GLS_THREADS) --build-threads $(SIM_GLS_THREADS) \
                 --stop-after-errors 200
SIM_GLS_CELLS ?= $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
                 $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# pnr, pnr-synth, eqcheck and the netlist that gls simulates
include $(THC_ROOT)/tools/pnr.mk
