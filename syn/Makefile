# ASAP7 layout of one slice through OpenROAD-flow-scripts

ifndef FLOW_HOME
$(error FLOW_HOME must point to the flow directory of OpenROAD-flow-scripts)
endif

SYN_DIR   := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
WORK_HOME ?= $(abspath $(SYN_DIR)/../build/pnr)
FLOW_ARGS  = -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN_DIR)/config.mk WORK_HOME=$(WORK_HOME)

.PHONY: pnr synth-flow clean

# Run the whole flow
pnr:
	@mkdir -p $(WORK_HOME)
	$(MAKE) $(FLOW_ARGS)

# Run the flow's synthesis step only
synth-flow:
	@mkdir -p $(WORK_HOME)
	$(MAKE) $(FLOW_ARGS) synth

clean:
	rm -rf $(WORK_HOME)
