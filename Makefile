# Novara-SPS build targets

SHELL := /bin/bash
VENV := build/venv
PYTHON := $(VENV)/bin/python
PIP_PACKAGES := cocotb==2.0.1 pytest==8.3.4 pytest-xdist==3.6.1 numpy==2.2.1
JOBS ?= $(shell nproc)
LINT_TOP := nsp_top
TOPS := $(LINT_TOP)
BUILDS := full reduced
FILE_LIST_full := rtl/nsp.f
FILE_LIST_reduced := rtl/nsp_reduced.f
SIM_MODELS := -f rtl/common_sim.f

# Run independent targets in parallel
MAKEFLAGS += --jobs=$(JOBS)

# Keep NumPy to one thread in every test process. Its idle threads otherwise spin and take CPU
# from the other pytest workers.
export TMPDIR := /tmp
export OPENBLAS_NUM_THREADS := 1

# Record the wall and CPU seconds of a command in build/timing, where .ci/run reads them
TIME := $(wildcard /usr/bin/time)
timed = mkdir -p build/timing && $(if $(TIME),$(TIME) -q -a -o build/timing/$(1).txt -f "%e %U %S")

LINT_VERILATOR := $(addprefix lint-verilator-,$(BUILDS))
LINT_SLANG := $(addprefix lint-slang-,$(BUILDS))
ELAB := $(addprefix elab-,$(BUILDS))

.PHONY: all lint lint-verilator lint-slang $(LINT_VERILATOR) $(LINT_SLANG) elab $(ELAB) test \
	test-model test-unit test-top coverage budget perf mutant-proofs mutants formal venv clean

all: lint elab test

# Python environment
$(VENV)/.done:
	/usr/bin/python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet $(PIP_PACKAGES)
	touch $@

venv: $(VENV)/.done

# Lint both builds
lint: lint-verilator lint-slang

lint-verilator: $(LINT_VERILATOR)

$(LINT_VERILATOR): lint-verilator-%:
	@for top in $(TOPS); do \
	  echo "lint: verilator $$top ($*)"; \
	  $(call timed,$@) verilator --lint-only -Wall --top-module $$top syn/lint_waivers.vlt \
	    -f $(FILE_LIST_$*) $(SIM_MODELS) || exit 1; \
	done

# Casts that one build needs are useless in the other, and a default arm stays in every unique case
# on purpose so that unused state encodings recover.
SLANG_FLAGS := -Wextra -Werror -Wno-useless-cast -Wno-case-redundant-default --error-limit=0

lint-slang: $(LINT_SLANG)

$(LINT_SLANG): lint-slang-%:
	@echo "lint: slang $* build"
	@$(call timed,$@) slang $(addprefix --top ,$(TOPS)) $(SLANG_FLAGS) -f $(FILE_LIST_$*) $(SIM_MODELS)

# Structural checks in Yosys
elab: $(ELAB)

$(ELAB): elab-%:
	@for top in $(TOPS); do \
	  echo "elab: $$top ($*)"; \
	  $(call timed,$@) env NSP_TOP=$$top NSP_BUILD=$* \
	    yosys -q -l build/elab_$${top}_$*.log -c syn/elab.tcl || exit 1; \
	done

# Simulation, each model built once and shared by the tests that use it. Workers take one case
# at a time, longest first, so that no long case starts last. The first cases build different
# models at once, so each build gets half the cores to keep the compilers within memory. The tests
# run at a lower priority than the proofs beside them, whose wall-clock limits would otherwise trip
# while eight simulators take the cores.
BUILD_JOBS := $(shell expr \( $(JOBS) + 1 \) / 2)
TEST_NICE := nice -n 10

test: venv
	@rm -rf build/coverage
	@$(call timed,$@) $(TEST_NICE) env NSP_SIM_BUILD_JOBS=$(BUILD_JOBS) $(PYTHON) -m pytest -n $(JOBS) \
	  --dist load --maxschedchunk 1 -q --durations=15 dv/model/tests dv/tests

test-model: venv
	$(PYTHON) -m pytest -q dv/model/tests

test-unit: venv
	$(PYTHON) -m pytest -n $(JOBS) --dist load -q dv/tests/unit

test-top: venv
	$(PYTHON) -m pytest -n $(JOBS) --dist load -q dv/tests/top

# Line, branch and cover point figures of the shipped RTL, from the models that the last test run
# instrumented. When the same call also runs the tests, the figures follow them.
coverage: venv $(filter test,$(MAKECMDGOALS))
	@$(call timed,$@) $(PYTHON) dv/coverage/report.py

# Memory and cycle estimate of the top-size mode, the tables of the Budgets section
budget: venv
	PYTHONPATH=dv/model $(PYTHON) -m nspmodel.budget

# Rate, hit-storm and latency cases of the full build at the input schedule, outside CI.
# NSP_PERF_CASES picks some of the cases, NSP_PERF_GRAINS sets the measured grain periods of the
# rate cases, and NSP_PERF_THREADS builds the model with Verilator threads.
perf: venv
	@mkdir -p build/perf
	set -o pipefail; $(PYTHON) dv/perf/run_perf.py 2>&1 | tee build/perf/perf.log

# Equivalence proofs of the mutant rows that carry one, two rows at a time and each row's two
# builds together. They need no test results, so they start beside the tests.
mutant-proofs: venv
	@$(call timed,$@) $(PYTHON) dv/mutants/mutate.py prove --jobs 2

# One-line RTL faults, each run on a copy of the tree against its unit test at the tests'
# priority. When the same call also runs the tests, the mutants follow them, take their results
# as the baseline and reuse their models and compiled objects.
mutants: venv mutant-proofs $(filter test,$(MAKECMDGOALS))
	@$(call timed,$@) $(PYTHON) dv/mutants/mutate.py run --jobs $(JOBS)

# SymbiYosys proofs of the units' checkers at small sizes, two at a time
formal:
	@$(call timed,$@) python3 dv/formal/run.py

# Synthesis to ASAP7 cells and slow-corner timing. SYNTH_BUILD=full takes the full build and
# SYNTH_TOP=<module> one unit alone. nsp_top is synthesized unit by unit, SYNTH_JOBS units at a
# time, and its top level is timed with the unit netlists linked in.
SYNTH_BUILD ?= reduced
SYNTH_TOP ?= nsp_top
SYNTH_JOBS ?= 2
SYNTH_OUT := build/synth/$(SYNTH_BUILD)/$(SYNTH_TOP)
SYNTH_ENV := NSP_BUILD=$(SYNTH_BUILD) NSP_TOP=$(SYNTH_TOP)
SYNTH_UNITS := u_near u_boxcar u_rfi u_far u_far_items u_ctrl u_mem u_ingest u_cluster u_ladder u_cand
SYNTH_SHARED := $(wildcard rtl/pkg/* rtl/common/*) syn/synth.tcl syn/constraints.sdc \
  syn/ports.tcl
SYNTH_UNIT_SUMMARIES := $(foreach unit,$(SYNTH_UNITS),$(SYNTH_OUT)/$(unit)/summary.txt)
SYNTH_UNIT_NETLISTS := $(foreach unit,$(SYNTH_UNITS),$(SYNTH_OUT)/$(unit)/nsp_top_$(unit)_buffered.v)

# Synthesize, buffer and time one netlist in the folder given as $(1)
synth_yosys = TERM=xterm $(SYNTH_ENV) NSP_OUT=$(1) $(2) yosys -q -l $(1)/synth.log -c syn/synth.tcl
synth_buffer = $(SYNTH_ENV) NSP_OUT=$(1) $(2) openroad -no_splash -exit syn/buffer.tcl > $(1)/buffer.log
synth_timing = $(SYNTH_ENV) NSP_OUT=$(1) $(2) sta -no_splash -exit syn/timing.tcl > $(1)/timing.log

.PHONY: synth synth-block synth-units
ifeq ($(SYNTH_TOP),nsp_top)
synth:
	@echo "synth: nsp_top unit by unit, $(SYNTH_JOBS) at a time"
	@$(MAKE) --no-print-directory JOBS=$(SYNTH_JOBS) synth-units
	@$(MAKE) --no-print-directory JOBS=1 synth-block
	@cat $(SYNTH_OUT)/summary.txt
else
synth:
	@mkdir -p $(SYNTH_OUT)
	@echo "synth: yosys on $(SYNTH_TOP) of the $(SYNTH_BUILD) build, log in $(SYNTH_OUT)/synth.log"
	$(call synth_yosys,$(SYNTH_OUT))
	@echo "synth: OpenROAD fanout buffering, log in $(SYNTH_OUT)/buffer.log"
	$(call synth_buffer,$(SYNTH_OUT))
	@echo "synth: OpenSTA at the slow corner, log in $(SYNTH_OUT)/timing.log"
	$(call synth_timing,$(SYNTH_OUT))
	@cat $(SYNTH_OUT)/summary.txt
endif

synth-units: $(SYNTH_UNIT_SUMMARIES)

# Sources of each unit beyond the shared RTL, by default the folder named after its instance. The
# item buffer shares the far engine's folder and package but no module.
SYNTH_ITEMS := rtl/far/nsp_fdmt_far_items.sv
synth_sources_u_far := $(filter-out $(SYNTH_ITEMS),$(wildcard rtl/far/*))
synth_sources_u_far_items := rtl/far/nsp_far_pkg.sv $(SYNTH_ITEMS)
synth_sources = $(or $(synth_sources_$(1)),$(wildcard rtl/$(patsubst u_%,%,$(1))/*))

# Stop on a unit without sources, which make would otherwise never rebuild
$(foreach unit,$(SYNTH_UNITS),$(if $(call synth_sources,$(unit)),,\
  $(error synth: no sources found for unit $(unit))))

# Rebuild a unit's netlist when its own sources, the shared RTL or the synthesis script change, and
# its buffering and timing when the netlist or the constraints change
.SECONDEXPANSION:
unit_of = $(notdir $(@D))

$(foreach unit,$(SYNTH_UNITS),$(SYNTH_OUT)/$(unit)/nsp_top_$(unit).v): \
  $$(call synth_sources,$$(notdir $$(@D))) $(SYNTH_SHARED)
	@mkdir -p $(@D)
	@echo "synth: yosys on unit $(unit_of), log in $(@D)/synth.log"
	$(call synth_yosys,$(@D),NSP_UNIT=$(unit_of))

$(SYNTH_UNIT_NETLISTS): %_buffered.v: %.v syn/buffer.tcl
	@echo "synth: OpenROAD fanout buffering of unit $(unit_of), log in $(@D)/buffer.log"
	$(call synth_buffer,$(@D),NSP_UNIT=$(unit_of))

$(SYNTH_UNIT_SUMMARIES): $$(@D)/nsp_top_$$(notdir $$(@D))_buffered.v syn/timing.tcl
	@echo "synth: OpenSTA on unit $(unit_of), log in $(@D)/timing.log"
	$(call synth_timing,$(@D),NSP_UNIT=$(unit_of))
	@echo "synth: unit $(unit_of) done"
	@cat $@

# Synthesize the top level around empty unit shells and time it with every unit netlist linked in
synth-block:
	@echo "synth: yosys on the top level of nsp_top, log in $(SYNTH_OUT)/synth.log"
	$(call synth_yosys,$(SYNTH_OUT),NSP_SHELLS="$(SYNTH_UNITS)")
	@echo "synth: OpenSTA on nsp_top with the unit netlists, log in $(SYNTH_OUT)/timing.log"
	$(call synth_timing,$(SYNTH_OUT),NSP_UNIT_NETLISTS="$(SYNTH_UNIT_NETLISTS)")

clean:
	rm -rf build

# Layout of every unit of nsp_top in the OpenROAD flow, outside CI. PNR_UNITS lists unit:build
# pairs, laid out one after another in build/pnr/<build>/<unit>, and PNR_LIMIT bounds each run. A
# unit that fails does not stop the others, and the report then fails the target.
PNR_UNITS ?= $(addsuffix :reduced,nsp_fdmt_far_items nsp_cand nsp_cluster nsp_ingest nsp_ladder \
  nsp_ctrl nsp_mem nsp_fdmt_far nsp_fdmt_near nsp_rfi nsp_boxcar)
PNR_CORES ?= $(shell nproc)
PNR_LIMIT ?= 240m
PNR_RUNS := $(foreach pair,$(PNR_UNITS),build/pnr/$(word 2,$(subst :, ,$(pair)))/$(word 1,$(subst :, ,$(pair))))

# Run the flow in a run folder for the unit and build given as $(2) and $(3)
pnr_flow = mkdir -p $(1) && cd $(1) && timeout $(PNR_LIMIT) env -u MAKEFLAGS -u MAKELEVEL \
  make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk PNR_REPO=$(CURDIR) \
  PNR_UNIT=$(2) PNR_BUILD=$(3) NUM_CORES=$(PNR_CORES) WORK_HOME=.

.PHONY: pnr pnr-units pnr-report pnr-check

pnr:
	@status=0; \
	$(MAKE) --no-print-directory --keep-going JOBS=1 pnr-units || status=1; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

pnr-units: $(foreach run,$(PNR_RUNS),$(run)/signoff.done)

# Lay out one unit, then time it at both corners and count its unrouted nets
build/pnr/%/signoff.done: $(wildcard rtl/*/*.sv) syn/pnr/config.mk syn/pnr/constraints.sdc \
  syn/pnr/io.tcl syn/ports.tcl
	@rm -f $@ build/pnr/$*/reports/asap7/$(notdir $*)_$(patsubst %/,%,$(dir $*))/base/6_signoff.rpt
	@echo "pnr: $(notdir $*) of the $(patsubst %/,%,$(dir $*)) build, log in build/pnr/$*/flow.log"
	@$(call pnr_flow,build/pnr/$*,$(notdir $*),$(patsubst %/,%,$(dir $*))) finish > flow.log 2>&1 \
	  || { echo "pnr: $(notdir $*) failed in the flow, see build/pnr/$*/flow.log"; exit 1; }
	@echo "pnr: signoff timing of $(notdir $*)"
	@$(call pnr_flow,build/pnr/$*,$(notdir $*),$(patsubst %/,%,$(dir $*))) run \
	  RUN_SCRIPT=$(CURDIR)/syn/pnr/signoff.tcl RUN_LOG_NAME_STEM=6_signoff > signoff.log 2>&1 \
	  || { echo "pnr: signoff of $(notdir $*) failed, see build/pnr/$*/signoff.log"; exit 1; }
	@touch $@

pnr-report:
	@python3 syn/pnr/report.py $(PNR_RUNS)

# Gate-level checks of nsp_cand of the reduced build. The flow's synthesized netlist is checked
# unless PNR_CHECK_NETLIST names the routed one, which make pnr writes.
PNR_CHECK_RESULTS := build/pnr/reduced/nsp_cand/results/asap7/nsp_cand_reduced/base
PNR_CHECK_NETLIST ?= $(PNR_CHECK_RESULTS)/1_2_yosys.v

$(PNR_CHECK_RESULTS)/1_2_yosys.v: $(wildcard rtl/*/*.sv) syn/pnr/config.mk syn/pnr/constraints.sdc \
  syn/ports.tcl
	@echo "pnr-check: synthesis of nsp_cand, log in build/pnr/reduced/nsp_cand/synth.log"
	@$(call pnr_flow,build/pnr/reduced/nsp_cand,nsp_cand,reduced) synth > synth.log 2>&1

$(PNR_CHECK_RESULTS)/6_final.v: build/pnr/reduced/nsp_cand/signoff.done

pnr-check: venv $(PNR_CHECK_NETLIST)
	NSP_GATE_NETLIST=$(CURDIR)/$(PNR_CHECK_NETLIST) $(PYTHON) -m pytest -q -s dv/gate
