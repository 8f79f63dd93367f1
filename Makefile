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

TOP         := epc_top
TOP_LIST    := rtl/epc_top.f
WAIVERS     := rtl/lint/waivers.vlt
SVA_WAIVERS := rtl/lint/checkers.vlt
CHECKERS    := $(sort $(wildcard dv/sva/*.sv))
UNITS       := $(patsubst dv/unit/%/sim.f,%,$(sort $(wildcard dv/unit/*/sim.f)))

VLT_LINT    := $(VERILATOR) --lint-only -Wall --top-module $(TOP) $(WAIVERS)

.PHONY: all lint lint-verilator lint-slang lint-checkers elab models test clean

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
PYTEST      := cd dv && EPC_BUILD=$(abspath $(BUILD)) $(PYTHON) -m pytest $(WORKERS)

models:
	$(MODELS)

# Tests of a model that failed to build fail on their own, so pytest still
# runs after a failed build and the target fails if either step did.
test:
	status=0; \
	$(MODELS) || status=1; \
	$(PYTEST) || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)
