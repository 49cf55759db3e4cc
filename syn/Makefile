# ASAP7 layout of the block, unit by unit, through OpenROAD-flow-scripts

ifndef FLOW_HOME
$(error FLOW_HOME must point to the flow directory of OpenROAD-flow-scripts)
endif

SYN_DIR      := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BBL_ROOT     := $(abspath $(SYN_DIR)/..)
PNR_HOME     ?= $(BBL_ROOT)/build/pnr
PROFILE_HOME ?= $(BBL_ROOT)/build/profile
PROFILE_MIN  ?= 300

# Units laid out alone, smallest first within each block. A run is named
# after its module, or after its block and instance where a block holds the
# module more than once (the credit links). MODULE_<run> below names the
# module of such a run, and PARAMS_<run> in config.mk gives parameters.
SLICE_UNITS = bbl_slice-rsp_rx bbl_scrub bbl_maint_walk bbl_fwd_engine bbl_ingress bbl_mem_unit \
  bbl_dir_pipe bbl_tsb bbl_datapath
ACC_UNITS   = bbl_acc_cache-fwd_link bbl_acc_cache-rsp_link bbl_acc_regs bbl_acc_epoch \
  bbl_acc_flush bbl_acc_finish bbl_acc_issue bbl_acc_array bbl_acc_reqq bbl_acc_fwdq bbl_acc_fwd \
  bbl_acc_dpq bbl_acc_rspq bbl_acc_wb bbl_acc_lookup bbl_acc_wcb bbl_acc_mshr
MESI_UNITS  = bbl_mesi_tu-u_fwd_rx bbl_mesi_tu-u_rsp_rx bbl_mesi_tu-u_req_tx bbl_mesi_tu-u_rsp_tx \
  bbl_mesi_tu_fwd bbl_mesi_tu_mshr
LLC_UNITS   = bbl_regs
PNR_UNITS  ?= $(SLICE_UNITS) $(ACC_UNITS) $(MESI_UNITS) $(LLC_UNITS)
FLOORPLAN_BLOCKS ?= bbl_slice bbl_acc_cache bbl_mesi_tu

# Runs at a time, and the runs whose detailed routing needs most of the
# machine's memory, which go one at a time with every core after the rest
CORES       := $(shell nproc)
PNR_JOBS    ?= 2
PNR_CORES   ?= $(shell echo $$(( $(CORES) / $(PNR_JOBS) > 0 ? $(CORES) / $(PNR_JOBS) : 1 )))
PNR_ALONE   ?= bbl_fwd_engine bbl_acc_mshr bbl_datapath bbl_mesi_tu_mshr

# One unit's folders
UNIT        ?= bbl_slice
WORK_HOME    = $(PNR_HOME)/$(UNIT)
REPORTS_DIR  = $(WORK_HOME)/reports/asap7/$(UNIT)/base
RESULTS_DIR  = $(WORK_HOME)/results/asap7/$(UNIT)/base
BLOCK_PORTS  = $(WORK_HOME)/block_ports.tcl
# The flow's own makefile runs its steps in order: some of its targets are
# written as side effects of others, and make -j or -k at this level would
# otherwise reach them first
FLOW_ARGS    = -j1 --no-keep-going -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN_DIR)/config.mk WORK_HOME=$(WORK_HOME) \
  UNIT=$(UNIT) BBL_MODULE=$(MODULE) BBL_BLOCK_PORTS=$(BLOCK_PORTS)

# The block that holds a unit, the instance when the run names one, and the
# block's size there
WHOLE_BLOCKS = bbl_slice bbl_acc_cache bbl_mesi_tu
run_block = $(if $(findstring -,$(1)),$(firstword $(subst -, ,$(1))))
block_of = $(if $(filter $(1),$(WHOLE_BLOCKS)),,$(or $(call run_block,$(1)),$(if \
  $(filter bbl_regs,$(1)),bbl_llc,$(if $(filter bbl_mesi_tu_%,$(1)),bbl_mesi_tu,$(if \
  $(filter bbl_acc_%,$(1)),bbl_acc_cache,bbl_slice)))))
BLOCK       = $(call block_of,$(UNIT))
INSTANCE    = $(if $(call run_block,$(UNIT)),$(word 2,$(subst -, ,$(UNIT))))
MODULE_bbl_slice-rsp_rx         = bbl_credit_rx
MODULE_bbl_acc_cache-fwd_link   = bbl_credit_rx
MODULE_bbl_acc_cache-rsp_link   = bbl_credit_rx
MODULE_bbl_mesi_tu-u_fwd_rx     = bbl_credit_rx
MODULE_bbl_mesi_tu-u_rsp_rx     = bbl_credit_rx
MODULE_bbl_mesi_tu-u_req_tx     = bbl_credit_tx
MODULE_bbl_mesi_tu-u_rsp_tx     = bbl_credit_tx
MODULE      = $(or $(MODULE_$(UNIT)),$(UNIT))
BLOCK_ARGS  = $(if $(filter bbl_slice bbl_llc,$(BLOCK)),--file-list rtl/$(BLOCK).f --param SETS=64,--file-list rtl/$(BLOCK).f) \
  $(if $(INSTANCE),--instance $(INSTANCE))

# ABC can hang on a long temporary path
export TMPDIR := /tmp

.PHONY: pnr pnr-unit synth-flow profile floorplan floorplan-unit pnr-report block-ports clean

# Lay out every unit, PNR_JOBS flow runs at a time and then the large ones
# alone, and fail on any unit that misses a check
pnr:
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) NUM_CORES=$(PNR_CORES) \
	  $(addprefix pnr-,$(filter-out $(PNR_ALONE),$(PNR_UNITS))) || status=1; \
	$(MAKE) --no-print-directory -k -j1 NUM_CORES=$(CORES) \
	  $(addprefix pnr-,$(filter $(PNR_ALONE),$(PNR_UNITS))) || status=1; \
	$(SYN_DIR)/pnr_report.sh $(PNR_HOME) $(PNR_UNITS) || status=1; \
	exit $$status

pnr-%:
	@$(MAKE) --no-print-directory pnr-unit UNIT=$*

# Lay out the unit that UNIT names and check its slack and routing
pnr-unit: block-ports
	@echo "pnr: $(UNIT) in $(WORK_HOME)"
	$(MAKE) $(FLOW_ARGS)
	@$(SYN_DIR)/pnr_report.sh $(PNR_HOME) $(UNIT)
	@echo "pnr: $(UNIT) done"

# List the unit's ports that meet block ports, for the port budgets
block-ports:
	@mkdir -p $(WORK_HOME)
ifeq ($(BLOCK),)
	@echo "# $(UNIT) is laid out as a whole block" > $(BLOCK_PORTS)
else
	@python3 $(SYN_DIR)/block_ports.py --block $(BLOCK) $(BLOCK_ARGS) --unit $(MODULE) --out $(BLOCK_PORTS)
endif

# Run the flow's synthesis step and count cells and flops
synth-flow: block-ports
	$(MAKE) $(FLOW_ARGS) synth
	@awk '/cells$$/ && !total {total = $$1} $$NF ~ /^DFF|^SDF|^ASYNC_DFF/ {flops += $$1} \
	  $$NF ~ /^fake/ {macros += $$1} \
	  END {if (!total) {print "synth-flow: no cell count in synth_stat.txt"; exit 1} \
	  print "synth-flow: $(UNIT) " total " cells, " flops + 0 " flops, " macros + 0 " macros"}' \
	  $(REPORTS_DIR)/synth_stat.txt

# Synthesize with every module kept, then list cells and flops per instance.
# The config is the layout's own with hierarchical synthesis switched on.
profile:
	@mkdir -p $(PROFILE_HOME)/$(UNIT)
	@printf 'include %s\nexport SYNTH_HIERARCHICAL = 1\nexport SYNTH_MINIMUM_KEEP_SIZE = 0\n' \
	  $(SYN_DIR)/config.mk > $(PROFILE_HOME)/$(UNIT)/config.mk
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(PROFILE_HOME)/$(UNIT)/config.mk \
	  WORK_HOME=$(PROFILE_HOME)/$(UNIT) UNIT=$(UNIT) synth
	@$(SYN_DIR)/profile_table.sh \
	  $(PROFILE_HOME)/$(UNIT)/reports/asap7/$(UNIT)/base/synth_stat.txt $(PROFILE_MIN)

# Floorplan each whole block and report its worst paths, which include every
# path between its units. Macro placement, tap cells and power grid are left
# out, because they change no timing before placement.
floorplan: $(addprefix floorplan-,$(FLOORPLAN_BLOCKS))

floorplan-%:
	@$(MAKE) --no-print-directory floorplan-unit UNIT=$*

floorplan-unit: block-ports
	$(MAKE) $(FLOW_ARGS) $(RESULTS_DIR)/2_1_floorplan.odb
	@test -s $(REPORTS_DIR)/2_floorplan_paths.rpt || \
	  { echo "floorplan: no path report written for $(UNIT)"; exit 1; }
	@echo "floorplan: $(UNIT)"
	@sed -n '1,/^Startpoint/p' $(REPORTS_DIR)/2_floorplan_paths.rpt | head -40

# Summarize the layout runs, one row per unit
pnr-report:
	@$(SYN_DIR)/pnr_report.sh $(PNR_HOME) $(PNR_UNITS)

clean:
	rm -rf $(PNR_HOME) $(PROFILE_HOME)
