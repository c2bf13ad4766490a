# Novara-SPS build targets

SHELL := /bin/bash
VENV := build/venv
PYTHON := $(VENV)/bin/python
PIP_PACKAGES := cocotb==2.0.1 pytest==8.3.4 pytest-xdist==3.6.1 numpy==2.2.1
JOBS ?= $(shell nproc)
LINT_TOP := nsp_top
TOPS := $(LINT_TOP)
SIM_MODELS := -f rtl/common_sim.f

export TMPDIR := /tmp

.PHONY: all lint lint-verilator lint-slang elab test test-model test-unit test-top mutants venv clean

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
	@set -e; for top in $(TOPS); do \
	  for build in nsp nsp_reduced; do \
	    echo "lint: verilator $$top ($$build)"; \
	    verilator --lint-only -Wall --top-module $$top syn/lint_waivers.vlt -f rtl/$$build.f $(SIM_MODELS); \
	  done; \
	done

# Casts that one build needs are useless in the other, and a default arm stays in every unique case
# on purpose so that unused state encodings recover.
SLANG_FLAGS := -Wextra -Werror -Wno-useless-cast -Wno-case-redundant-default --error-limit=0

lint-slang:
	@echo "lint: slang full build"
	slang $(addprefix --top ,$(TOPS)) $(SLANG_FLAGS) -f rtl/nsp.f $(SIM_MODELS)
	@echo "lint: slang reduced build"
	slang $(addprefix --top ,$(TOPS)) $(SLANG_FLAGS) -f rtl/nsp_reduced.f $(SIM_MODELS)

# Structural checks in Yosys
elab:
	@mkdir -p build
	@set -e; for top in $(TOPS); do \
	  for build in full reduced; do \
	    echo "elab: $$top ($$build)"; \
	    NSP_TOP=$$top NSP_BUILD=$$build yosys -q -l build/elab_$${top}_$$build.log -c syn/elab.tcl; \
	  done; \
	done

# Simulation
test: venv
	$(PYTHON) -m pytest -n $(JOBS) --dist loadfile -q dv/model/tests dv/tests

test-model: venv
	$(PYTHON) -m pytest -q dv/model/tests

test-unit: venv
	$(PYTHON) -m pytest -n $(JOBS) --dist loadfile -q dv/tests/unit

test-top: venv
	$(PYTHON) -m pytest -n $(JOBS) --dist loadfile -q dv/tests/top

# One-line RTL faults, each run on a copy of the tree against its unit test
mutants: venv
	$(PYTHON) dv/mutants/mutate.py run

# Synthesis to ASAP7 cells and slow-corner timing. SYNTH_BUILD=full takes the full build and
# SYNTH_TOP=<module> one unit alone.
SYNTH_BUILD ?= reduced
SYNTH_TOP ?= nsp_top
SYNTH_OUT := build/synth/$(SYNTH_BUILD)/$(SYNTH_TOP)
SYNTH_ENV := NSP_BUILD=$(SYNTH_BUILD) NSP_TOP=$(SYNTH_TOP) NSP_OUT=$(SYNTH_OUT)

.PHONY: synth
synth:
	@mkdir -p $(SYNTH_OUT)
	@echo "synth: yosys on $(SYNTH_TOP) of the $(SYNTH_BUILD) build, log in $(SYNTH_OUT)/synth.log"
	TERM=xterm $(SYNTH_ENV) yosys -q -l $(SYNTH_OUT)/synth.log -c syn/synth.tcl
	@echo "synth: OpenROAD fanout buffering, log in $(SYNTH_OUT)/buffer.log"
	set -o pipefail; $(SYNTH_ENV) openroad -no_splash -exit syn/buffer.tcl | tee $(SYNTH_OUT)/buffer.log
	@echo "synth: OpenSTA at the slow corner, log in $(SYNTH_OUT)/timing.log"
	set -o pipefail; $(SYNTH_ENV) sta -no_splash -exit syn/timing.tcl | tee $(SYNTH_OUT)/timing.log
	@cat $(SYNTH_OUT)/summary.txt

clean:
	rm -rf build
