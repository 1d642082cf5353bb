# =============================================================================
# Makefile : lint, elaboration, tests and measurements
# =============================================================================

PYTHON ?= python3
VENV   ?= build/venv
VBIN   := $(abspath $(VENV))/bin
export TMPDIR := /tmp
export PATH := $(VBIN):$(PATH)

# Every script takes its jobs from make's slots, so JOBS bounds the whole run.
export JOBS ?= $(shell nproc)
MAKEFLAGS += -j$(JOBS) --output-sync=target

# Verilator's C++ goes through ccache, so that builds of the same sources in
# other folders (configurations, coverage builds, mutant copies) share their
# objects. The cache lives under build/ and is keyed on paths below the root.
export OBJCACHE := $(shell command -v ccache)
export CCACHE_DIR := $(abspath build/ccache)
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_NOHASHDIR := 1

# blocks of the repository, one data file each under dv/
BLOCKS ?= $(basename $(notdir $(wildcard dv/*.toml)))

# Keep BLOCKS off the command line that the OpenROAD flow inherits, because
# the flow reads BLOCKS as its own list of macros to harden first.
MAKEOVERRIDES := $(filter-out BLOCKS=%,$(MAKEOVERRIDES))
unexport BLOCKS

block_value = $(shell $(PYTHON) scripts/block.py $(1) $(2))$(if $(filter 0,$(.SHELLSTATUS)),,$(error cannot read $(2) of block $(1)))

.PHONY: all lint elab test test-model test-unit test-top coverage formal mutants synth pnr faultcov model \
	venv clean

all: lint elab test

# -----------------------------------------------------------------------------
# Python environment
# -----------------------------------------------------------------------------
venv: $(VENV)/.installed

$(VENV)/.installed: dv/requirements.txt
	$(PYTHON) -m venv $(VENV)
	$(VBIN)/python -m pip install --no-cache-dir --quiet -r dv/requirements.txt
	touch $@

# -----------------------------------------------------------------------------
# Per-block targets
# -----------------------------------------------------------------------------
# Each runner is a target of its own, so that the runners of every block
# share the job slots.
define block_rules
.PHONY: lint-$(1) elab-$(1) test-model-$(1) test-unit-$(1) test-top-$(1) coverage-$(1) formal-$(1) mutants-$(1) \
	synth-$(1) pnr-$(1)

lint-$(1):
	bash scripts/lint.sh $(1)

elab-$(1):
	bash scripts/elab.sh $(1)

test-model-$(1): venv
	$$(VBIN)/python -m pytest -q -p no:cacheprovider --import-mode=importlib $(call block_value,$(1),test.model)

test-unit-$(1): $(addprefix run/,$(call block_value,$(1),test.unit))

test-top-$(1): $(addprefix run/,$(call block_value,$(1),test.top))

coverage-$(1): venv
	$$(VBIN)/python scripts/code_coverage.py $(1)

formal-$(1):
	bash dv/formal/run_formal.sh $(1)

mutants-$(1): venv
	$$(VBIN)/python scripts/mutants.py --block $(1) run

synth-$(1):
	bash scripts/synth.sh $(1)

pnr-$(1): venv
	bash scripts/pnr.sh $(1)
	VENV=$$(VENV) bash scripts/netlist_sim.sh $(1)

RUNNERS += $(call block_value,$(1),test.unit) $(call block_value,$(1),test.top)
endef

define runner_rule
.PHONY: run/$(1)
run/$(1): venv
	$$(VBIN)/python $(1)
endef

$(foreach block,$(BLOCKS),$(eval $(call block_rules,$(block))))
$(foreach runner,$(sort $(RUNNERS)),$(eval $(call runner_rule,$(runner))))

# -----------------------------------------------------------------------------
# Static checks
# -----------------------------------------------------------------------------
lint: $(addprefix lint-,$(BLOCKS))

elab: $(addprefix elab-,$(BLOCKS))

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
test: test-model test-unit test-top

test-model: $(addprefix test-model-,$(BLOCKS))

test-unit: $(addprefix test-unit-,$(BLOCKS))

test-top: $(addprefix test-top-,$(BLOCKS))

# -----------------------------------------------------------------------------
# Code coverage
# -----------------------------------------------------------------------------
coverage: $(addprefix coverage-,$(BLOCKS))

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
formal: $(addprefix formal-,$(BLOCKS))

# -----------------------------------------------------------------------------
# Mutants, deliberate test bugs planted in copies under build/
# -----------------------------------------------------------------------------
mutants: $(addprefix mutants-,$(BLOCKS))

# -----------------------------------------------------------------------------
# Implementation
# -----------------------------------------------------------------------------
synth: $(addprefix synth-,$(BLOCKS))

# The layouts run one at a time, because each takes up to four cores and
# many gigabytes of memory.
pnr: $(addprefix pnr-,$(BLOCKS))

.NOTPARALLEL: pnr

# -----------------------------------------------------------------------------
# Fault coverage and aliasing on the testbench core, outside CI
# -----------------------------------------------------------------------------
faultcov:
	$(PYTHON) scripts/faultcov.py

# -----------------------------------------------------------------------------
# Murphi models of the node's packet protocol, outside CI
# -----------------------------------------------------------------------------
model:
	bash scripts/model.sh

clean:
	rm -rf build
