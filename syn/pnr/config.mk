# Unit layout on ASAP7

# Name the unit, its build and the repository
PNR_UNIT ?= nsp_cand
PNR_BUILD ?= reduced
PNR_REPO ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export PNR_REPO

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)_$(PNR_BUILD)

# Read every file of the block's list, so that a unit finds the packages of its neighbours. Only
# the unit below DESIGN_NAME is elaborated.
pnr_read_list = $(if $(1),$(foreach word,$(shell cat $(PNR_REPO)/$(1)),$(if $(filter %.f,$(word)),$(call pnr_read_list,$(word)),$(filter %.sv,$(word)))))
export VERILOG_FILES := $(addprefix $(PNR_REPO)/,$(call pnr_read_list,rtl/nsp.f))
export VERILOG_INCLUDE_DIRS = $(PNR_REPO)/rtl/common
export VERILOG_DEFINES = $(if $(filter reduced,$(PNR_BUILD)),-DNSP_REDUCED)
export SDC_FILE = $(PNR_REPO)/syn/pnr/constraints.sdc

# Synthesis as in make synth
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# The flow refuses any array over 4,096 bits, to keep large memories out of flops. Every array of
# the RTL past that size that is not behind a RAM wrapper is a register by design: the boxcar
# core's 16,640-bit result stage, the near engine's plan cache pair and row queue, and a constant
# layout table. The limit is set to the largest of them, so a new array beyond it still stops the
# flow.
export SYNTH_MEMORY_MAX_BITS = 16640

# Memory macros behind the RAM wrappers
PNR_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 fakeram7_128x64 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for the flow, both corners for the reports
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan, 40% utilization unless the unit has its own. The 56 macros of nsp_fdmt_far_items
# leave no site for a clock buffer at 40%. nsp_cluster takes a denser core with its clock pin at
# the middle of an edge, which shortens its clock tree by about 140 ps at the slow corner.
pnr_utilization_nsp_fdmt_far_items = 30
pnr_utilization_nsp_cluster = 60
pnr_density_nsp_cluster = 0.72
pnr_io_nsp_cluster = $(PNR_REPO)/syn/pnr/io.tcl
export CORE_UTILIZATION ?= $(or $(pnr_utilization_$(PNR_UNIT)),40)
export PLACE_DENSITY ?= $(or $(pnr_density_$(PNR_UNIT)),0.6)
ifneq ($(pnr_io_$(PNR_UNIT)),)
export IO_CONSTRAINTS = $(pnr_io_$(PNR_UNIT))
endif
