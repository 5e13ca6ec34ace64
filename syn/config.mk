# ============================================================================
# config.mk : OpenROAD flow settings on ASAP7
# ============================================================================

HN_NPROC                := $(shell nproc)
export HN_ROOT          ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
export PLATFORM          = asap7
export DESIGN_NAME      ?= hn_nvme_fe
export DESIGN_NICKNAME  ?= $(DESIGN_NAME)

# ============================================================================
# Sources and constraints
# ============================================================================
# The macro models are for simulation only; the Liberty and LEF views of the
# macros stand in for them here.

export VERILOG_FILES       := $(shell sed -e '/rtl\/sim\//d' -e '/^+incdir/d' \
                                  -e 's|$${HN_ROOT}|$(HN_ROOT)|' $(HN_ROOT)/rtl/hn.f | sort -u)
export VERILOG_INCLUDE_DIRS = $(HN_ROOT)/rtl/include
export SDC_FILE             = $(HN_ROOT)/syn/constraints.sdc

# Setup at the slow corner and hold at the fast corner, read on their own
export POST_FINAL_REPORT_TCL = $(HN_ROOT)/syn/signoff.tcl

# ============================================================================
# Macros
# ============================================================================

HN_MACROS = fakeram7_64x256 \
            fakeram7_256x256 \
            fakeram7_256x32 \
            fakeram7_2048x39 \
            fakeram7_128x64 \
            fakeregfile_32x46 \
            fakeregfile_64x64 \
            fakeregfile_128x64

export ADDITIONAL_LEFS  = $(foreach m,$(HN_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(HN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# ============================================================================
# Corners
# ============================================================================

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan and placement
# ============================================================================

export CORE_UTILIZATION  ?= 40
export PLACE_DENSITY     ?= 0.60
export HOLD_SLACK_MARGIN ?= 20
export PRE_CTS_TCL        = $(HN_ROOT)/syn/cts.tcl
export POST_CTS_TCL       = $(HN_ROOT)/syn/hold.tcl
NUM_CORES                ?= $(HN_NPROC)
export NUM_CORES
