# Layout of one unit on ASAP7

BBL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

ifndef UNIT
$(error UNIT must name the module to lay out, for example UNIT=bbl_tsb)
endif

export PLATFORM         = asap7
export DESIGN_NAME      = $(or $(BBL_MODULE),$(UNIT))
export DESIGN_NICKNAME  = $(UNIT)

# Slice units at the 64 KiB size (64 sets of 16 ways)
PARAMS_bbl_slice      = SETS 64
PARAMS_bbl_ingress    = SETS 64
PARAMS_bbl_dir_pipe   = SETS 64
PARAMS_bbl_tsb        = SET_W 6
PARAMS_bbl_datapath   = SETS 64
PARAMS_bbl_maint_walk = SETS 64

# The request link of the translation unit holds the whole request pool
PARAMS_bbl_mesi_tu-u_req_tx = CREDITS 8

# Pick the file list of the block that holds the unit
ifeq ($(UNIT),bbl_regs)
BBL_FILE_LIST = rtl/bbl_llc.f
else ifneq ($(filter bbl_mesi_tu%,$(UNIT)),)
BBL_FILE_LIST = rtl/bbl_mesi_tu.f
else ifneq ($(filter bbl_acc_%,$(UNIT)),)
BBL_FILE_LIST = rtl/bbl_acc_cache.f
else
BBL_FILE_LIST = rtl/bbl_slice.f
endif

# Sources
export VERILOG_FILES         = $(addprefix $(BBL_ROOT)/,$(shell grep -v '^[+-]' $(BBL_ROOT)/$(BBL_FILE_LIST)))
export VERILOG_INCLUDE_DIRS  = $(BBL_ROOT)/rtl/include
export VERILOG_DEFINES       = -DBBL_ASAP7_MACROS
export VERILOG_TOP_PARAMS    = $(PARAMS_$(UNIT))
export SDC_FILE              = $(BBL_ROOT)/syn/constraint.sdc

# Synthesis, flat
export SYNTH_HIERARCHICAL = 0
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# The RAM wrappers keep an array of eight entries or fewer in flops whatever
# its width, to save the floor of a half-used register file and its halo, so
# flop arrays of more than the flow's default 4,096 bits are expected (8 x 528
# in the slice)
export SYNTH_MEMORY_MAX_BITS = 16384

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros used by the RAM wrappers
BBL_MACROS = fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS  = $(foreach macro,$(BBL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(BBL_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
# A 2 um halo left a channel about 1 um high between macros that the power
# grid could not repair (PDN-0179), so the halo is 4 um
export MACRO_PLACE_HALO = 4 4
export MACRO_PLACEMENT_TCL = $(BBL_ROOT)/syn/macro_columns.tcl
# Start the standard-cell rows a whole halo from each macro. The platform's
# 2 um let hold and clock buffers crowd the register files' pin edge, and the
# router could not reach the pins (DRT-0255 in bbl_ingress).
export MACRO_ROWS_HALO_X = 4
export MACRO_ROWS_HALO_Y = 4

# Floorplan, sized by floorplan_size.tcl from the macros and the standard
# cells, which take BBL_STDCELL_SHARE percent of the core left between macros
export BBL_STDCELL_SHARE  ?= 45
export CORE_UTILIZATION    = 40
export PLACE_DENSITY      ?= 0.60
export PRE_FLOORPLAN_TCL   = $(BBL_ROOT)/syn/floorplan_size.tcl

# Pins go on the top and bottom edges only. The macro columns stand against
# the left and right edges and block M1 to M4, so a pin there on M4 could not
# be reached (DRT-0255 in bbl_ingress). A unit without macros whose pins
# would set its core size has them on all four edges (floorplan_size.tcl
# decides and pin_edges.tcl applies it before pin placement).
export PLACE_PINS_ARGS     = -exclude left:* -exclude right:*
export PRE_IO_PLACEMENT_TCL = $(BBL_ROOT)/syn/pin_edges.tcl
export POST_FLOORPLAN_TCL  = $(BBL_ROOT)/syn/floorplan_paths.tcl

# Clock tree
#
# The flat slice took the clock at its register files about 440 ps after its
# flops, which cost hold at their write ports. The clock tree set-up keeps
# the flow's default, in which TritonCTS builds one tree for the macro clock
# pins and one for the flops and balances their latencies with delay
# buffers. That balance holds when the macros sit close together, so each
# unit is laid out alone with its macros in columns (macro_columns.tcl). In
# bbl_ingress the macros then take their clock within 30 ps of the flops. Merging the trees with
# -no_insertion_delay was tried on bbl_ingress and stopped in clock tree
# synthesis after 2,051 hold buffers (RSZ-0060), so it is not used.
# clock_report.tcl records the clock arrival at macros and flops of every run
# in 4_clock_arrival.rpt.
# cts_uncertainty.tcl lowers the clock uncertainty before the tree is built.
export PRE_CTS_TCL  = $(BBL_ROOT)/syn/cts_uncertainty.tcl
export POST_CTS_TCL = $(BBL_ROOT)/syn/clock_report.tcl

# Hold repair
#
# Hold is repaired to 10 ps above the 10 ps clock uncertainty, because
# detailed routing adds wire after the last repair, and with no margin
# bbl_ingress ended 2 ps short at the fast corner. A margin of 20 ps on top of
# the uncertainty took the hold buffers of bbl_ingress past the repair's
# limit of 20% of its cells (RSZ-0060), on the write data of its register
# files.
export HOLD_SLACK_MARGIN = 10

# Slack per corner for pnr_report.sh
export POST_FINAL_REPORT_TCL = $(BBL_ROOT)/syn/corner_report.tcl
