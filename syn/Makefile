# ASAP7 layout of one slice through OpenROAD-flow-scripts

ifndef FLOW_HOME
$(error FLOW_HOME must point to the flow directory of OpenROAD-flow-scripts)
endif

SYN_DIR      := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
WORK_HOME    ?= $(abspath $(SYN_DIR)/../build/pnr)
PROFILE_HOME ?= $(abspath $(SYN_DIR)/../build/profile)
PROFILE_MIN  ?= 300
FLOW_ARGS     = -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN_DIR)/config.mk WORK_HOME=$(WORK_HOME)
REPORTS_DIR   = $(WORK_HOME)/reports/asap7/bbl_slice/base
RESULTS_DIR   = $(WORK_HOME)/results/asap7/bbl_slice/base

# ABC can hang on a long temporary path
export TMPDIR := /tmp

.PHONY: pnr synth-flow profile floorplan pnr-report clean

# Run the whole flow
pnr:
	@mkdir -p $(WORK_HOME)
	$(MAKE) $(FLOW_ARGS)

# Run the flow's synthesis step and count cells and flops
synth-flow:
	@mkdir -p $(WORK_HOME)
	$(MAKE) $(FLOW_ARGS) synth
	@awk '/cells$$/ && !total {total = $$1} $$NF ~ /^DFF|^SDF|^ASYNC_DFF/ {flops += $$1} \
	  $$NF ~ /^fake/ {macros += $$1} \
	  END {if (!total) {print "synth-flow: no cell count in synth_stat.txt"; exit 1} \
	  print "synth-flow: " total " cells, " flops + 0 " flops, " macros + 0 " macros"}' \
	  $(REPORTS_DIR)/synth_stat.txt

# Synthesize with every module kept, then list cells and flops per instance.
# The config is the layout's own with hierarchical synthesis switched on.
profile:
	@mkdir -p $(PROFILE_HOME)
	@printf 'include %s\nexport SYNTH_HIERARCHICAL = 1\nexport SYNTH_MINIMUM_KEEP_SIZE = 0\n' \
	  $(SYN_DIR)/config.mk > $(PROFILE_HOME)/config.mk
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(PROFILE_HOME)/config.mk WORK_HOME=$(PROFILE_HOME) synth
	@$(SYN_DIR)/profile_table.sh \
	  $(PROFILE_HOME)/reports/asap7/bbl_slice/base/synth_stat.txt $(PROFILE_MIN)

# Run synthesis and the floorplan step, then report the worst paths. Macro
# placement, tap cells and power grid are left to pnr, because they change no
# timing before placement and macro placement takes longer than the rest.
floorplan:
	@mkdir -p $(WORK_HOME)
	$(MAKE) $(FLOW_ARGS) $(RESULTS_DIR)/2_1_floorplan.odb
	@test -s $(REPORTS_DIR)/2_floorplan_paths.rpt || \
	  { echo "floorplan: no path report written"; exit 1; }
	@sed -n '1,/^Startpoint/p' $(REPORTS_DIR)/2_floorplan_paths.rpt | head -40

# Summarize the results of a layout run
pnr-report:
	@$(SYN_DIR)/pnr_report.sh $(WORK_HOME)

clean:
	rm -rf $(WORK_HOME) $(PROFILE_HOME)
