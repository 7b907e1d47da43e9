# config.mk: OpenROAD flow settings for pcm_bit_sync on IHP SG13G2 at 50 MHz.
# Paths are taken from this file's own location, so any clone and build folder work.

BS_FLOW_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
BS_ROOT := $(abspath $(BS_FLOW_DIR)/../..)
BS_FILE_LIST := $(BS_ROOT)/rtl/bit_sync/bit_sync.f

# The RTL file list is the one the simulators use; comments (// or #) are dropped.
ifeq ($(wildcard $(BS_FILE_LIST)),)
  $(error file list $(BS_FILE_LIST) not found)
endif
BS_LIST_FILES := $(filter %.v,$(shell sed -e 's://.*$$::' -e 's:\#.*$$::' $(BS_FILE_LIST)))
BS_SOURCES := $(foreach src,$(BS_LIST_FILES),$(if $(filter /%,$(src)),$(src),$(BS_ROOT)/$(src)))
ifeq ($(strip $(BS_SOURCES)),)
  $(error no Verilog source in $(BS_FILE_LIST))
endif
BS_MISSING := $(filter-out $(wildcard $(BS_SOURCES)),$(BS_SOURCES))
ifneq ($(strip $(BS_MISSING)),)
  $(error sources in $(BS_FILE_LIST) not found: $(BS_MISSING))
endif

export DESIGN_NAME = pcm_bit_sync
export PLATFORM = ihp-sg13g2

export VERILOG_FILES = $(BS_SOURCES)
export VERILOG_INCLUDE_DIRS = $(BS_ROOT)/rtl/bit_sync $(BS_ROOT)/rtl/common
export SDC_FILE = $(BS_FLOW_DIR)/constraint.sdc

# Same SystemVerilog front end (slang) as lint, so both read the sources alike.
export SYNTH_HDL_FRONTEND = slang
# Skip the generic ABC pass inside Yosys's synth; the flow's Liberty-aware ABC maps the cells.
export SYNTH_ARGS = -noabc
# Time every path at the slow (1.08 V, 125 C) and the fast (1.32 V, -40 C) library corners.
export CORNERS = slow fast

# A 380 um core, so the synthesized cells (make pnr's synthesis report: about 76,000 um2)
# fill about half of it; a 20 um margin holds IHP's power ring. Corners sit on the site grid
# (0.48 um sites, 3.78 um rows), so the floorplan keeps them as written.
export DIE_AREA = 0 0 420 420
export CORE_AREA = 20.16 22.68 399.84 396.90
# Cluster the cells above their utilization, leaving room for repair and hold buffers.
export PLACE_DENSITY = 0.60
# Hold repair aims at +0.1 ns, not 0: the inputs' 0 ns minimum delay leaves their short paths
# to the first flops with no slack of their own, and repair at the clock tree works on placement
# estimates that routing can shift by a few picoseconds.
export HOLD_SLACK_MARGIN = 0.1
