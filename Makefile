# =============================================================================
# Makefile : lint, elaboration, tests and measurements
# =============================================================================

PYTHON ?= python3
VENV   ?= build/venv
VBIN   := $(abspath $(VENV))/bin
export TMPDIR := /tmp
export PATH := $(VBIN):$(PATH)

.PHONY: all lint elab test test-model test-unit test-top coverage formal mutants synth pnr faultcov model \
	venv clean $(foreach block,lbist sn,test-unit-$(block) test-top-$(block))

# blocks of the repository, each with its own builds, tests and tables
BLOCKS ?= lbist sn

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
# Static checks
# -----------------------------------------------------------------------------
lint:
	for block in $(BLOCKS); do bash scripts/lint.sh $$block || exit 1; done

elab:
	for block in $(BLOCKS); do bash scripts/elab.sh $$block || exit 1; done

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
test: test-model test-unit test-top

MODEL_DIRS_lbist := dv/model
MODEL_DIRS_sn    := dv/sn/model

test-model: venv
	$(VBIN)/python -m pytest -q -p no:cacheprovider --import-mode=importlib \
	  $(foreach block,$(BLOCKS),$(MODEL_DIRS_$(block)))

test-unit: $(addprefix test-unit-,$(BLOCKS))

test-unit-lbist: venv
	$(VBIN)/python dv/unit/wsp/run_wsp.py
	$(VBIN)/python dv/unit/seq/run_seq.py
	$(VBIN)/python dv/unit/regs/run_regs.py

test-unit-sn: venv
	$(VBIN)/python dv/sn/unit/bridge/run_bridge.py
	$(VBIN)/python dv/sn/unit/mbist/run_mbist.py
	$(VBIN)/python dv/sn/unit/bira/run_bira.py

test-top: $(addprefix test-top-,$(BLOCKS))

test-top-lbist: venv
	$(VBIN)/python dv/tests/run_tests.py

test-top-sn: venv
	$(VBIN)/python dv/sn/tests/run_sn_tests.py

# -----------------------------------------------------------------------------
# Code coverage
# -----------------------------------------------------------------------------
coverage: venv
	for block in $(BLOCKS); do $(VBIN)/python scripts/code_coverage.py $$block || exit 1; done

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
formal:
	for block in $(BLOCKS); do bash dv/formal/run_formal.sh $$block || exit 1; done

# -----------------------------------------------------------------------------
# Mutants, deliberate test bugs planted in copies under build/mutants
# -----------------------------------------------------------------------------
mutants: venv
	for block in $(BLOCKS); do $(VBIN)/python scripts/mutants.py --block $$block run || exit 1; done

# -----------------------------------------------------------------------------
# Implementation
# -----------------------------------------------------------------------------
synth:
	bash scripts/synth.sh lbist
	bash scripts/synth.sh sn

pnr: venv
	for block in $(BLOCKS); do bash scripts/pnr.sh $$block && VENV=$(VENV) bash scripts/netlist_sim.sh $$block || exit 1; done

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
