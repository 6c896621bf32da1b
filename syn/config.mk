# OpenROAD flow configuration for Bandon-FBC on ASAP7, one unit or the block

BDN_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BDN_ROOT ?= $(abspath $(BDN_SYN_DIR)/..)
UNIT ?= bdn_fbc

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# Sources
#
# The file list holds one path per line, relative to the repository root.
BDN_SOURCES = $(shell sed -e 's|//.*||' -e '/^[[:space:]]*$$/d' $(BDN_ROOT)/rtl/bdn_fbc.f)
export VERILOG_FILES = $(addprefix $(BDN_ROOT)/,$(BDN_SOURCES))
export VERILOG_DEFINES = -DBDN_FAKERAM
export SDC_FILE = $(BDN_SYN_DIR)/constraint.sdc

# Synthesis
#
# The block, the decompressor and the header manager are mapped module by
# module, because ABC stalls on the flattened lane parsers and header cache.
# The other units are mapped flat.
export SYNTH_HIERARCHICAL ?= $(if $(filter bdn_fbc bdn_decompressor bdn_header_mgr,$(UNIT)),1,0)

# The port budgets of make budgets need every layout piece whole in the
# block's netlist. The aperture, job control and the fetch engine's lookup
# have too little logic of their own for synthesis to keep them, so they
# are kept by their elaborated names.
BDN_KEEP = bdn_aperture$$bdn_fbc.u_aperture \
           bdn_job_ctrl$$bdn_fbc.u_job_ctrl \
           bdn_fetch_lookup$$bdn_fbc.u_fetch.u_lookup
export SYNTH_KEEP_MODULES = $(if $(filter bdn_fbc,$(UNIT)),$(BDN_KEEP))
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros
BDN_MACROS = fakeram7_2048x39 \
             fakeram_256x128 \
             fakeram_256x64 \
             fakeregfile_128x64 \
             fakeregfile_64x64 \
             fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(BDN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BDN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
#
# The first job control layout at 40 % utilization left 5,488 router
# violations around the bitmap macro's pins, so we spread the cells out.
export CORE_UTILIZATION ?= 30
export PLACE_DENSITY ?= 0.45
export MACRO_PLACE_HALO = 4 4

# Port delays
#
# A piece's port delays count from the clock at one of its own flops once
# the clock tree is in, and the repair after CTS runs under them.
ifneq ($(UNIT),bdn_fbc)
export POST_CTS_TCL = $(BDN_SYN_DIR)/port_reference.tcl
export SKIP_CTS_REPAIR_TIMING = 1
endif

# Timing repair
#
# Hold is repaired to a small margin, because the fast corner left -12 ps on
# the input path into the bitmap macro's address.
export HOLD_SLACK_MARGIN ?= 20
