# Novara-SPS build targets

SHELL := /bin/bash
VENV := build/venv
PYTHON := $(VENV)/bin/python
PIP_PACKAGES := cocotb==2.0.1 pytest==8.3.4 pytest-xdist==3.6.1 numpy==2.2.1
JOBS ?= $(shell nproc)
LINT_TOP := nsp_top
SIM_MODELS := -f rtl/common_sim.f

export TMPDIR := /tmp

.PHONY: all lint lint-verilator lint-slang elab test test-model test-unit test-top venv clean

all: lint elab test

# Python environment
$(VENV)/.done:
	/usr/bin/python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet $(PIP_PACKAGES)
	touch $@

venv: $(VENV)/.done

# Lint both builds
lint: lint-verilator lint-slang

lint-verilator:
	@echo "lint: verilator full build"
	verilator --lint-only -Wall --top-module $(LINT_TOP) syn/lint_waivers.vlt -f rtl/nsp.f $(SIM_MODELS)
	@echo "lint: verilator reduced build"
	verilator --lint-only -Wall --top-module $(LINT_TOP) syn/lint_waivers.vlt -f rtl/nsp_reduced.f $(SIM_MODELS)

# Casts that one build needs are useless in the other, and a default arm stays in every unique case
# on purpose so that unused state encodings recover.
SLANG_FLAGS := -Wextra -Werror -Wno-useless-cast -Wno-case-redundant-default --error-limit=0

lint-slang:
	@echo "lint: slang full build"
	slang --top $(LINT_TOP) $(SLANG_FLAGS) -f rtl/nsp.f $(SIM_MODELS)
	@echo "lint: slang reduced build"
	slang --top $(LINT_TOP) $(SLANG_FLAGS) -f rtl/nsp_reduced.f $(SIM_MODELS)

# Structural checks in Yosys
elab:
	@echo "elab: full build"
	yosys -q -l build/elab_full.log -c syn/elab.tcl -- full
	@echo "elab: reduced build"
	yosys -q -l build/elab_reduced.log -c syn/elab.tcl -- reduced

# Simulation
test: venv
	$(PYTHON) -m pytest -n $(JOBS) --dist loadfile -q dv/model/tests dv/tests

test-model: venv
	$(PYTHON) -m pytest -q dv/model/tests

test-unit: venv
	$(PYTHON) -m pytest -n $(JOBS) --dist loadfile -q dv/tests/unit

test-top: venv
	$(PYTHON) -m pytest -n $(JOBS) --dist loadfile -q dv/tests/top

clean:
	rm -rf build
