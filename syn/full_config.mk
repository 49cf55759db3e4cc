# Full-size synthesis on ASAP7

BBL_TOP   ?= bbl_llc
BBL_SETS  ?=
BBL_BOXES ?=

# Start from the unit layout's setup, then replace the design
UNIT := $(BBL_TOP)
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# Expand one level of nested file lists
BBL_SOURCES := $(shell cd $(BBL_ROOT) && awk '/^-f/ {while ((getline line < $$2) > 0) \
	if (line !~ /^[+-]/) print line; next} !/^[+-]/ && NF' rtl/$(BBL_TOP).f | awk '!seen[$$0]++')

export DESIGN_NAME        = $(BBL_TOP)
export DESIGN_NICKNAME    = $(BBL_TOP)$(if $(BBL_SETS),_sets$(BBL_SETS))$(if $(BBL_BOXES),_boxed)
export VERILOG_FILES      = $(addprefix $(BBL_ROOT)/,$(BBL_SOURCES))
export VERILOG_TOP_PARAMS = $(if $(BBL_SETS),SETS $(BBL_SETS))

# Leave the modules of BBL_BOXES out as black boxes. full_synth.sh builds
# the LLC with its slices boxed and synthesizes the slice once on its own.
ifneq ($(BBL_BOXES),)
export SYNTH_BLACKBOXES  = $(BBL_BOXES)
export SYNTH_CANONICALIZE_TCL = $(BBL_ROOT)/syn/keep_boxes.tcl
endif

# Keep every module of more than 10,000 gates, so that ABC maps each one
# alone. Yosys alone with ABC on the flat design did not finish in 50 minutes.
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 10000

# The RAM wrappers keep arrays of eight entries or fewer in flops, and the
# widest of them (8 x 528 bits) is over the flow's own limit of 4,096 bits
export SYNTH_MEMORY_MAX_BITS = 4224

# The floorplan step reports paths from data pins only
export POST_FLOORPLAN_TCL = $(BBL_ROOT)/syn/floorplan_paths.tcl
