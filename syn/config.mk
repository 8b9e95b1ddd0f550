# Geldrop-RDMA flow configuration

SYN_TOP ?= gdr_engine
REPO_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Design
export PLATFORM = asap7
export DESIGN_NAME = $(SYN_TOP)
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(shell grep -v -e '^\s*$$' -e '^\s*//' $(REPO_DIR)/rtl/gdr_engine.f))
export VERILOG_DEFINES = -D GDR_ASAP7_MACROS
export SDC_FILE = $(REPO_DIR)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Keep the hierarchy, so ABC maps each module on its own
export SYNTH_HIERARCHICAL = 1

# Keep the Kogge-Stone carry trees of the generic mapping rather than
# extracting the platform's full-adder cells
export ADDER_MAP_FILE =

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros
RAM_MACROS = fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Timing repair
export PNR_MAX_BUFFER_PERCENT ?= 100
export PRE_CTS_TCL = $(REPO_DIR)/syn/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(REPO_DIR)/syn/repair.tcl

# Floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
