# ============================================================================
# Makefile : lint, elaboration and simulation targets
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
MODELS      := $(PYTHON) dv/sim.py --build $(BUILD) --jobs $(JOBS) top chain $(UNITS)
# Tests go out one at a time, so the long ones that dv/conftest.py lists
# first start on workers of their own.
PYTEST      := cd dv && EPC_BUILD=$(abspath $(BUILD)) $(PYTHON) -m pytest $(WORKERS) --maxschedchunk=1

models:
	$(MODELS)

# Tests of a model that failed to build fail on their own, so pytest still
# runs after a failed build and the target fails if either step did.
test:
	status=0; \
	$(MODELS) || status=1; \
	$(PYTEST) || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD) --jobs $(JOBS)

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------
# The whole test run on models built with line coverage, in a build folder of
# their own. Old run folders are removed so that only this run is merged.
COV_BUILD   := $(BUILD)/cov
COV_MODELS  := $(PYTHON) dv/sim.py --build $(COV_BUILD) --jobs $(JOBS) --coverage top chain $(UNITS)
COV_PYTEST  := cd dv && EPC_BUILD=$(abspath $(COV_BUILD)) EPC_FCOV=$(abspath $(COV_BUILD))/fcov \
               $(PYTHON) -m pytest $(WORKERS) --maxschedchunk=1

.PHONY: coverage

coverage:
	rm -rf $(COV_BUILD)/run $(COV_BUILD)/fcov $(COV_BUILD)/annotate
	mkdir -p $(COV_BUILD)/fcov
	status=0; \
	$(COV_MODELS) || status=1; \
	( $(COV_PYTEST) ) || status=1; \
	$(PYTHON) dv/coverage/report.py --build $(COV_BUILD) || status=1; \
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
# Layout of one partition, outside CI
# ----------------------------------------------------------------------------
# make pnr UNIT=<partition> runs the OpenROAD flow on syn/pnr/units/<partition>.mk
# into build/pnr/<partition>, times it per corner and prints its summary.
PNR_DIR     := $(BUILD)/pnr
NUM_CORES   ?= $(shell nproc)
PNR_WORK     = $(abspath $(PNR_DIR)/$(UNIT))
PNR_FLOW     = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(abspath syn/pnr/config.mk) UNIT=$(UNIT) \
               WORK_HOME=$(PNR_WORK) NUM_CORES=$(NUM_CORES)

.PHONY: pnr pnr-report pnr-boundary

pnr:
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }
	@test -f syn/pnr/units/$(UNIT).mk || { echo "error: no partition syn/pnr/units/$(UNIT).mk" >&2; exit 1; }
	@mkdir -p $(PNR_WORK)
	$(PNR_FLOW) > $(PNR_WORK)/flow.log 2>&1 || { tail -n 20 $(PNR_WORK)/flow.log; exit 1; }
	$(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr/corners.tcl) RUN_LOG_NAME_STEM=6_corners > $(PNR_WORK)/corners.log 2>&1 \
	    || { tail -n 20 $(PNR_WORK)/corners.log; exit 1; }
	$(PYTHON) syn/pnr/report.py $(PNR_WORK)

pnr-report:
	$(PYTHON) syn/pnr/report.py $(sort $(wildcard $(PNR_DIR)/*/))

# Unit outputs that are not driven by a flop, for the boundary budget
pnr-boundary:
	@mkdir -p $(PNR_DIR)
	TMPDIR=/tmp BOUNDARY_JSON=$(PNR_DIR)/boundary.json $(YOSYS) -q -l $(PNR_DIR)/boundary.log -c syn/pnr/boundary.tcl
	$(PYTHON) syn/pnr/boundary.py $(PNR_DIR)/boundary.json

clean:
	rm -rf $(BUILD)
