# ============================================================================
# Makefile : lint, test, proof, synthesis and layout targets
# ============================================================================

BUILD       ?= build
PYTHON      ?= python3
JOBS        ?= $(shell nproc)
WORKERS     ?= -n $(JOBS)
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
STA         ?= sta

TOP         := epc_top
TOP_LIST    := rtl/epc_top.f
WAIVERS     := rtl/lint/waivers.vlt
SVA_WAIVERS := rtl/lint/checkers.vlt
CHECKERS    := $(sort $(wildcard dv/sva/*.sv))
UNITS       := $(patsubst dv/unit/%/sim.f,%,$(sort $(wildcard dv/unit/*/sim.f)))

VLT_LINT    := $(VERILATOR) --lint-only -Wall --top-module $(TOP) $(WAIVERS)

.PHONY: all lint lint-verilator lint-slang lint-checkers elab models test mutants synth clean

all: lint test elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint: lint-verilator lint-slang lint-checkers

lint-verilator:
	$(VLT_LINT) -f $(TOP_LIST)

lint-slang:
	$(SLANG) -q -Werror --top $(TOP) -f $(TOP_LIST)

lint-checkers:
	$(VLT_LINT) --assert $(SVA_WAIVERS) -f $(TOP_LIST) $(CHECKERS)

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------
# abc hangs on a long TMPDIR, so Yosys always gets /tmp
elab:
	@mkdir -p $(BUILD)
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab.log -s syn/elab.ys

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------
SIM_MODELS  := top chain $(UNITS)

# Both targets build and test through these two commands, so make coverage
# runs and checks exactly the tests of make test.
build_models = $(PYTHON) dv/sim.py --build $(1) --jobs $(JOBS) $(2) $(SIM_MODELS)
# Tests go out one at a time, so the long ones that dv/conftest.py lists
# first start on workers of their own.
run_tests    = cd dv && EPC_BUILD=$(abspath $(1)) $(2) $(PYTHON) -m pytest $(WORKERS) --maxschedchunk=1

# LINE_COVERAGE=1 builds the models with line coverage in a folder of their own
# and records the functional bins of every run there. The name keeps clear of
# COVERAGE, which cocotb reads from the environment as a request to measure
# its own Python code.
COV_BUILD   := $(BUILD)/cov
ifeq ($(LINE_COVERAGE),1)
TEST_BUILD  := $(COV_BUILD)
TEST_BUILD_ARGS := --coverage
TEST_ENV    := EPC_FCOV=$(abspath $(COV_BUILD))/fcov
else
TEST_BUILD  := $(BUILD)
TEST_BUILD_ARGS :=
TEST_ENV    :=
endif

models:
	$(call build_models,$(TEST_BUILD),$(TEST_BUILD_ARGS))

# Tests of a model that failed to build fail on their own, so pytest still
# runs after a failed build and the target fails if either step did.
test:
	status=0; \
	$(call build_models,$(TEST_BUILD),$(TEST_BUILD_ARGS)) || status=1; \
	( $(call run_tests,$(TEST_BUILD),$(TEST_ENV)) ) || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD) --jobs $(JOBS)

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------
# make coverage is make test on the coverage models followed by the report,
# so both run and check the same tests and CI runs the suite once. A coverage
# model took 1.6 times the processor time of a plain one to build and its
# tests ran 8 to 26 % slower, while a second build and run of the suite
# would take CI past half an hour. Old run
# folders are removed so that only this run is merged. A failed test and a
# failed report each fail the target.
.PHONY: coverage

coverage:
	rm -rf $(COV_BUILD)/run $(COV_BUILD)/fcov $(COV_BUILD)/annotate $(COV_BUILD)/coverage.dat
	mkdir -p $(COV_BUILD)/fcov
	status=0; \
	$(MAKE) --no-print-directory LINE_COVERAGE=1 test \
	    || { echo "error: make test failed on the coverage models" >&2; status=1; }; \
	$(PYTHON) dv/coverage/report.py --build $(COV_BUILD) \
	    || { echo "error: coverage report failed" >&2; status=1; }; \
	exit $$status

# ----------------------------------------------------------------------------
# Formal
# ----------------------------------------------------------------------------
# Every proof runs in sby. An undecided or failed proof fails the target.
FORMAL_JOBS ?= 3

.PHONY: formal

formal:
	$(PYTHON) dv/formal/run.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS)

# ----------------------------------------------------------------------------
# Synthesis and timing, outside CI
# ----------------------------------------------------------------------------
SYN_DIR     := $(BUILD)/syn

# Loop variables shared by several always blocks show up as multiply driven
# nets until they are removed as unused, which make elab checks, so those
# warnings stay in the log only.
synth:
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }
	@for tool in $(YOSYS) $(STA) gzip; do \
	    command -v $$tool >/dev/null || { echo "error: $$tool is not on PATH" >&2; exit 1; }; \
	done
	@mkdir -p $(SYN_DIR)
	TMPDIR=/tmp SYN_DIR=$(SYN_DIR) $(YOSYS) -q -w "multiple conflicting drivers" -l $(SYN_DIR)/synth.log -c syn/synth.tcl
	SYN_DIR=$(SYN_DIR) $(STA) -no_init -exit syn/sta.tcl > $(SYN_DIR)/timing.rpt
	$(PYTHON) syn/report.py $(SYN_DIR)

# ----------------------------------------------------------------------------
# Gate-level simulation of the synthesized netlist, outside CI
# ----------------------------------------------------------------------------
# make gatesim takes the netlist of make synth, starts it from X in Icarus
# through the reset sequence and runs one top-level cocotb test on it.
GATE_DIR    := $(BUILD)/gate
NETLIST     := $(SYN_DIR)/$(TOP).v
GATE_CELLS  := $(GATE_DIR)/cells.v
GATE_MACROS := $(sort $(wildcard dv/gate/macros/*.v))
GATE_TEST   := tests/test_cluster_path.py latency_ecal
GATE_TIME   := /usr/bin/time -f "%e s, %M kB peak"
GATE_IVL    := $(GATE_DIR)/ivl
IVL_LIB     ?= $(shell iverilog-vpi --install-dir 2>/dev/null)

.PHONY: gatesim gatesim-cells gatesim-reset gatesim-test

# Both checks run after a failure of either, and the target fails if one did.
# The nodangle pass of Icarus merges the identical clock events of the 55,000
# flops one at a time along the clock net and did not finish in 18 minutes,
# so the netlist is compiled with a copy of the Icarus setup without that
# pass. It only removes unused nets and events.
gatesim: gatesim-cells
	status=0; \
	$(MAKE) --no-print-directory gatesim-reset || status=1; \
	$(MAKE) --no-print-directory gatesim-test || status=1; \
	exit $$status

gatesim-cells:
	@for tool in $(YOSYS) iverilog iverilog-vpi vvp /usr/bin/time; do \
	    command -v $$tool >/dev/null || { echo "error: $$tool is not on PATH" >&2; exit 1; }; \
	done
	@test -f $(NETLIST) || { echo "error: no netlist $(NETLIST), run make synth first" >&2; exit 1; }
	@newer=$$(find rtl -type f -newer $(NETLIST) | head -n 1); \
	test -z "$$newer" || { echo "error: $$newer is newer than $(NETLIST), run make synth again" >&2; exit 1; }
	@test -f $(IVL_LIB)/vvp.conf || { echo "error: no Icarus vvp.conf in $(IVL_LIB), set IVL_LIB" >&2; exit 1; }
	@mkdir -p $(GATE_DIR)
	rm -rf $(GATE_IVL)
	mkdir -p $(GATE_IVL)
	ln -s $(IVL_LIB)/* $(GATE_IVL)/
	rm $(GATE_IVL)/vvp.conf
	grep -v "^functor:nodangle" $(IVL_LIB)/vvp.conf > $(GATE_IVL)/vvp.conf
	TMPDIR=/tmp SYN_DIR=$(SYN_DIR) GATE_DIR=$(GATE_DIR) $(GATE_TIME) \
	    $(YOSYS) -q -l $(GATE_DIR)/cells.log -c dv/gate/cells.tcl

gatesim-reset:
	$(GATE_TIME) iverilog -B $(GATE_IVL) -g2012 -s epc_gate_reset_tb -o $(GATE_DIR)/reset.vvp \
	    $(NETLIST) $(GATE_CELLS) $(GATE_MACROS) dv/gate/epc_gate_reset_tb.v
	$(GATE_TIME) vvp -n $(GATE_DIR)/reset.vvp > $(GATE_DIR)/reset.log 2>&1; \
	status=$$?; \
	cat $(GATE_DIR)/reset.log; \
	test $$status -eq 0 && grep -q "^PASS" $(GATE_DIR)/reset.log

gatesim-test:
	$(GATE_TIME) $(PYTHON) dv/gate/run.py --build $(GATE_DIR) --netlist $(NETLIST) \
	    --cells $(GATE_CELLS) --ivl-base $(GATE_IVL) $(GATE_TEST)

# ----------------------------------------------------------------------------
# Partition layout, outside CI
# ----------------------------------------------------------------------------
# make pnr lays out every partition in syn/pnr/units, or the one named by
# UNIT, into build/pnr/<partition>, times each at both corners and prints the
# summary of report.py. Partitions run side by side as memory allows.
PNR_DIR     := $(BUILD)/pnr
NUM_CORES   ?= $(shell nproc)
PNR_UNITS   := $(sort $(basename $(notdir $(wildcard syn/pnr/units/*.mk))))

.PHONY: pnr pnr-report pnr-boundary

pnr:
	$(PYTHON) syn/pnr/run.py --build $(PNR_DIR) --cores $(NUM_CORES) $(or $(UNIT),$(PNR_UNITS))

pnr-report:
	$(PYTHON) syn/pnr/report.py $(sort $(wildcard $(PNR_DIR)/*/))

# Unit outputs that are not driven by a flop, for the boundary budget
pnr-boundary:
	@mkdir -p $(PNR_DIR)
	TMPDIR=/tmp BOUNDARY_JSON=$(PNR_DIR)/boundary.json $(YOSYS) -q -l $(PNR_DIR)/boundary.log -c syn/pnr/boundary.tcl
	$(PYTHON) syn/pnr/boundary.py $(PNR_DIR)/boundary.json

clean:
	rm -rf $(BUILD)
