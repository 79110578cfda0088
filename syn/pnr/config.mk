# Elwha-DBA unit layout on ASAP7

ELW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NAME ?= elw_tod
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# Read every RTL file and the layout wrappers of the clock-crossing FIFOs, and
# let slang pick the unit, with large arrays on macros.
# A reduced build replaces the shared package with a copy from syn/reduce_pkg.py
# and sets the channel count of the top in VERILOG_TOP_PARAMS.
ELW_PKG_FILE ?= $(ELW_ROOT)/rtl/elw_pkg.sv
export VERILOG_FILES = $(ELW_PKG_FILE) \
	$(filter-out $(ELW_ROOT)/rtl/elw_pkg.sv,$(sort $(wildcard $(ELW_ROOT)/rtl/*.sv))) \
	$(sort $(wildcard $(ELW_ROOT)/syn/pnr/*.sv))
export VERILOG_TOP_PARAMS ?=
export VERILOG_INCLUDE_DIRS = $(ELW_ROOT)/rtl
export VERILOG_DEFINES = -D ELW_SYNTH_MACROS
export SDC_FILE = $(ELW_ROOT)/syn/elw.sdc
export ELW_IO_TCL = $(ELW_ROOT)/syn/elw_io.tcl

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Time at the slow corner and check hold at the fast one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Offer every fake macro of the platform, since the RAM wrappers choose among
# them by array shape and a reduced build picks other shapes
ELW_MACROS = $(basename $(notdir $(wildcard $(PLATFORM_DIR)/lib/NLDM/fake*.lib)))
export ADDITIONAL_LEFS = $(foreach macro,$(ELW_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ELW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Space the macros 10 um apart. The rows stop 2 um short of each macro, so
# this leaves 6 um of rows between two macros for the buffers that drive
# their pins. At a 2 um halo the macro placer packs the macros edge to edge
# with no row between them, and detailed placement cannot move those buffers
# out of a large cluster (DPL-0036).
export MACRO_PLACE_HALO = 5 5

# Strap the narrow fakeram_512x8 macros of the map buffers
ifeq ($(DESIGN_NAME),elw_map)
export PDN_TCL = $(ELW_ROOT)/syn/pnr/pdn.tcl
endif

# Leave the adders to Yosys rather than the platform full-adder cells
export ADDER_MAP_FILE :=

export PLACE_DENSITY ?= 0.60

# Give the macro-heavy units room for the halos and the register block room
# for its pins along the die edge
ELW_UTILIZATION_elw_dba = 30
ELW_UTILIZATION_elw_map = 20
ELW_UTILIZATION_elw_rpt = 25
ELW_UTILIZATION_elw_regs = 20
export CORE_UTILIZATION ?= $(or $(ELW_UTILIZATION_$(DESIGN_NAME)),40)

# Raise the buffer limit of timing repair in clock tree synthesis and global
# routing
export ELW_MAX_BUFFER_PERCENT ?= 40
export PRE_CTS_TCL = $(ELW_ROOT)/syn/pnr/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(ELW_ROOT)/syn/pnr/repair.tcl

# Route on the flow's threads. Fewer threads do not lower the detailed
# router's peak memory, which follows the die area (syn/README.md).
export ELW_ROUTE_THREADS ?= $(NUM_CORES)
export PRE_DETAIL_ROUTE_TCL = $(ELW_ROOT)/syn/pnr/route.tcl
