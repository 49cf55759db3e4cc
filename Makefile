# Babbler-LLC build

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
export TMPDIR := /tmp
export LOG_DIR ?= $(BUILD)/logs
export MUTANT_WORK := $(BUILD)/mutants

# Share one compiler cache between every testbench build and mutant copy, with
# paths taken relative to the tree, so that a copy hits the objects it shares
export OBJCACHE := $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)

TOPS := bbl_llc bbl_mesi_tu bbl_acc_cache
VFLAGS_TEST := --main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT \
	-Irtl/include --x-assign unique --x-initial unique -O2
VFLAGS_COVERAGE := --coverage-line --coverage-toggle --coverage-user dv/coverage.vlt

# Tests run for seconds and builds for minutes, so the generated C++ is not
# optimized; only the shared runtime library, cached once, is built at -O1
OPT_TEST := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# Join the caller's job slots, or take JOBS of our own when make runs serially
SUBMAKE_JOBS = $(if $(findstring -j,$(MAKEFLAGS))$(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

UNITS := $(sort $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f)))
SYS_TESTS := $(shell test -f dv/tb/tests.txt && grep -v '^\#' dv/tb/tests.txt | awk 'NF{print $$1"-"$$2}')
MUTANT_ROWS := $(shell awk -F'\t' '!/^\#/ && NF {print $$1 ":" $$8}' dv/mutants/mutants.tsv)
MUTANTS_ALL := $(foreach row,$(MUTANT_ROWS),$(firstword $(subst :, ,$(row))))

.PHONY: all lint elab test test-units test-sys model formal formal-ci synth timing-units pnr mutants \
	coverage coverage-runs ci ci-checks clean sys-build cov-sys-build test-options

all: lint test elab

# Keep the phony steps of pattern rules
.SECONDARY:

# Builds as (AMO_EN, ACC_EN, PRED_EN); OPTIONS names the one that make test runs
OPTIONS ?= default
OPTION_NAMES := default no-amo no-pred no-amo-pred no-acc off
OPTIONS_default := 1 1 1
OPTIONS_no-amo := 0 1 1
OPTIONS_no-pred := 1 1 0
OPTIONS_no-amo-pred := 0 1 0
OPTIONS_no-acc := 1 0 0
OPTIONS_off := 0 0 0
option_params = AMO_EN=$(word 1,$(OPTIONS_$(1))) ACC_EN=$(word 2,$(OPTIONS_$(1))) \
	PRED_EN=$(word 3,$(OPTIONS_$(1)))
ifeq ($(OPTIONS_$(OPTIONS)),)
$(error OPTIONS=$(OPTIONS) names no build; the builds are $(OPTION_NAMES))
endif

# Every build of bbl_llc, the accelerator cache at both PRED_EN values and the translation unit
LINT_BUILDS := $(addprefix bbl_llc-,$(OPTION_NAMES)) bbl_acc_cache-pred1 bbl_acc_cache-pred0 \
	bbl_mesi_tu
$(foreach b,$(OPTION_NAMES),$(eval TOP_bbl_llc-$(b) := bbl_llc)$(eval PARAMS_bbl_llc-$(b) := \
	$(call option_params,$(b))))
TOP_bbl_acc_cache-pred1 := bbl_acc_cache
PARAMS_bbl_acc_cache-pred1 := PRED_EN=1
TOP_bbl_acc_cache-pred0 := bbl_acc_cache
PARAMS_bbl_acc_cache-pred0 := PRED_EN=0
TOP_bbl_mesi_tu := bbl_mesi_tu

# PRED_EN 1 with ACC_EN 0 must stop each tool with this message
ILLEGAL_PARAMS := AMO_EN=1 ACC_EN=0 PRED_EN=1
ILLEGAL_MESSAGE := PRED_EN=1 needs ACC_EN=1

# Record one check of a run as passed, under its own name
define check_passed
	@mkdir -p $(LOG_DIR)
	@echo pass > $(LOG_DIR)/$(subst /,_,$(1)).verdict
endef

# Pass only when the tool failed and printed the intended message
define expect_illegal
	@mkdir -p $(BUILD)/lint
	@if $(2) > $(BUILD)/lint/illegal-$(1).log 2>&1; then \
	  echo "lint: $(1) accepts the illegal build ($(ILLEGAL_PARAMS))"; exit 1; fi
	@grep -qiF "$(ILLEGAL_MESSAGE)" $(BUILD)/lint/illegal-$(1).log || { \
	  tail -5 $(BUILD)/lint/illegal-$(1).log; \
	  echo "lint: $(1) stops the illegal build without the message '$(ILLEGAL_MESSAGE)'"; exit 1; }
	@echo "lint: $(1) stops the illegal build with its message"
endef

# Lint every legal build, and check that the illegal one stops
LINT_CHECKS := $(addprefix lint/,$(LINT_BUILDS) illegal-verilator illegal-slang headers)

lint: $(LINT_CHECKS)
	@echo "lint: clean"
	$(call step_passed,lint)

lint/illegal-verilator:
	$(call expect_illegal,verilator,$(VERILATOR) --lint-only -Wall -Irtl/include -f rtl/bbl_llc.f \
	  --top-module bbl_llc $(addprefix -G,$(ILLEGAL_PARAMS)))
	$(call check_passed,$@)

lint/illegal-slang:
	$(call expect_illegal,slang,$(SLANG) -q -Irtl/include -f rtl/bbl_llc.f --top bbl_llc \
	  $(addprefix -G ,$(ILLEGAL_PARAMS)))
	$(call check_passed,$@)

# Compare the C register headers with the RTL register map
lint/headers:
	@scripts/check_headers.sh
	$(call check_passed,$@)

lint/%:
	@echo "lint: verilator $* ($(PARAMS_$*))"
	@$(VERILATOR) --lint-only -Wall -Irtl/include -f rtl/$(TOP_$*).f --top-module $(TOP_$*) \
	  $(addprefix -G,$(PARAMS_$*))
	@echo "lint: slang $*"
	@$(SLANG) -q -Irtl/include -f rtl/$(TOP_$*).f --top $(TOP_$*) $(addprefix -G ,$(PARAMS_$*))
	$(call check_passed,$@)

ELAB_PASSES := hierarchy -check; proc; flatten; opt_clean; \
	select -assert-none t:$$dlatch t:$$adlatch t:$$sr t:$$dlatchsr; check -assert

elab_read = read_slang -Irtl/include -f rtl/$(1).f --top $(1) $(addprefix -G ,$(2))

# Elaborate in Yosys and reject latches, loops, undriven and multiply driven nets
ELAB_CHECKS := $(addprefix elab/,$(LINT_BUILDS) illegal-yosys)

elab: $(ELAB_CHECKS)
	@echo "elab: clean"
	$(call step_passed,elab)

elab/illegal-yosys:
	$(call expect_illegal,yosys,$(YOSYS) -p '$(call elab_read,bbl_llc,$(ILLEGAL_PARAMS))')
	$(call check_passed,$@)

elab/%:
	@mkdir -p $(BUILD)/elab
	@echo "elab: $* ($(PARAMS_$*))"
	@$(YOSYS) -q -l $(BUILD)/elab/$*.log -p '$(call elab_read,$(TOP_$*),$(PARAMS_$*)); $(ELAB_PASSES)'
	$(call check_passed,$@)

# Record a step of CI as passed; a step without this record counts as failed
define step_passed
	@mkdir -p $(LOG_DIR)
	@echo pass > $(LOG_DIR)/step_$(1).verdict
endef

# Compile a testbench as a few large units rather than hundreds of small ones,
# because every unit parses the whole model header again
OUTPUT_GROUPS_tb_sys := 16
OUTPUT_GROUPS_tb_slice := 32
output_groups = --output-groups $(or $(OUTPUT_GROUPS_$(1)),8)

# Verilate a testbench into $(1) from list $(2) with top $(3) and flags $(4), then
# compile it in the caller's job slots. The fast precompiled header is built
# first. Its slow twin, the same command at -O0, is then a cache hit with the
# same bytes, where two fresh ones would differ, and every object hashes the
# header it includes, so a mutant copy only hits the cache with these bytes.
define build_tb
	@mkdir -p $(1)
	+@TIMEFORMAT='built: $(1) in %0R s (%0U s of CPU)'; if { time { \
	  $(VERILATOR) $(VFLAGS_TEST) $(call output_groups,$(3)) $(4) -f $(2) --top-module $(3) -Mdir $(1) \
	    -o V$(3) > $(1)/build.log 2>&1 && \
	  $(MAKE) --no-print-directory -C $(1) -f V$(3).mk $(OPT_TEST) V$(3)__pch.h.fast.gch \
	    >> $(1)/build.log 2>&1 && \
	  $(MAKE) $(SUBMAKE_JOBS) --no-print-directory -C $(1) -f V$(3).mk $(OPT_TEST) \
	    >> $(1)/build.log 2>&1; }; } 2> $(1)/build.time; then cat $(1)/build.time; \
	else tail -40 $(1)/build.log; exit 1; fi
endef

# make test runs the build that OPTIONS names; the default build keeps its folders in $(BUILD)
test: $(if $(filter default,$(OPTIONS)),test-units test-sys,opt-test/$(OPTIONS))

# Build the units with the most mutants first, because their mutants wait for them
UNITS_BY_MUTANTS := $(shell awk -F'\t' '!/^\#/ && NF {print $$2}' dv/mutants/mutants.tsv | sort | uniq -c | sort -k1,1nr -k2 | awk '{print $$2}')
UNITS_ORDERED := $(filter $(UNITS),$(UNITS_BY_MUTANTS)) $(filter-out $(UNITS_BY_MUTANTS),$(UNITS))

test-units: $(addprefix test-unit-,$(UNITS_ORDERED))

# Keep one C++ class per module in unit testbenches. A mutant copy then takes
# the classes its rows leave alone from the compiler cache, where an inlined
# build would renumber most of its files.
VFLAGS_UNIT := -fno-inline

unit-build-%:
	@echo "build: unit $*"
	$(call build_tb,$(BUILD)/unit/$*,dv/unit/$*/tb.f,tb_$*,$(VFLAGS_UNIT))

test-unit-%: unit-build-%
	@scripts/run_test.sh unit/$* $(BUILD)/unit/$*/Vtb_$* +seed=1

# Every system test runs even when others fail; test-sys then fails with the list
test-sys: $(addprefix sys-,$(SYS_TESTS))
	@if [ -z "$(SYS_TESTS)" ]; then echo "test-sys: no system tests listed"; exit 1; fi
	@if [ -n "$$(ls $(BUILD)/sys/failed 2>/dev/null)" ]; then \
	  echo "test-sys: failing: $$(ls $(BUILD)/sys/failed | tr '\n' ' ')"; exit 1; fi

sys-build:
	@echo "build: system testbench"
	@rm -rf $(BUILD)/sys/failed
	$(call build_tb,$(BUILD)/sys,dv/tb/tb.f,tb_sys)

sys-%: sys-build
	@test=$*; seed=$${test##*-}; name=$${test%-*}; \
	scripts/run_test.sh sys/$* $(BUILD)/sys/Vtb_sys +test=$$name +seed=$$seed \
	  || { mkdir -p $(BUILD)/sys/failed; touch $(BUILD)/sys/failed/$*; }

# Other builds, each in $(BUILD)/<build>: the system testbench with the build's
# test list, and the unit testbenches of the slice and the accelerator cache
OPTION_UNITS := slice acc_cache
SYS_LIST_default := dv/tb/tests.txt
SYS_LIST_off := dv/tb/tests_off.txt
sys_list = $(or $(SYS_LIST_$(1)),dv/tb/tests_release.txt)
sys_tests = $(shell test -f $(call sys_list,$(1)) && grep -v '^\#' $(call sys_list,$(1)) | \
	awk 'NF{print $$1"-"$$2}')
option_flags = $(addprefix -G,$(call option_params,$(1)))
unit_flags_slice = $(call option_flags,$(1))
unit_flags_acc_cache = -GPRED_EN=$(word 3,$(OPTIONS_$(1)))
first_part = $(firstword $(subst /, ,$(1)))
last_part = $(lastword $(subst /, ,$(1)))

.SECONDEXPANSION:

opt-sys-build/%:
	@echo "build: system testbench, build $*"
	@rm -rf $(BUILD)/$*/sys/failed
	$(call build_tb,$(BUILD)/$*/sys,dv/tb/tb.f,tb_sys,$(call option_flags,$*))

opt-sys/%: opt-sys-build/$$(call first_part,$$*)
	@build=$(call first_part,$*); test=$(call last_part,$*); seed=$${test##*-}; name=$${test%-*}; \
	scripts/run_test.sh $$build/sys/$$test $(BUILD)/$$build/sys/Vtb_sys +test=$$name +seed=$$seed \
	  || { mkdir -p $(BUILD)/$$build/sys/failed; touch $(BUILD)/$$build/sys/failed/$$test; }

opt-test-sys/%: $$(addprefix opt-sys/$$*/,$$(call sys_tests,$$*))
	@if [ -z "$(call sys_tests,$*)" ]; then echo "test-sys: no system tests listed for $*"; exit 1; fi
	@if [ -n "$$(ls $(BUILD)/$*/sys/failed 2>/dev/null)" ]; then \
	  echo "test-sys: build $* failing: $$(ls $(BUILD)/$*/sys/failed | tr '\n' ' ')"; exit 1; fi

opt-unit-build/%:
	@echo "build: unit $(call last_part,$*), build $(call first_part,$*)"
	$(call build_tb,$(BUILD)/$*,dv/unit/$(call last_part,$*)/tb.f,tb_$(call last_part,$*),$(VFLAGS_UNIT) \
	  $(call unit_flags_$(call last_part,$*),$(call first_part,$*)))

opt-unit/%: opt-unit-build/$$(call first_part,$$*)/unit/$$(call last_part,$$*)
	@scripts/run_test.sh $(call first_part,$*)/unit/$(call last_part,$*) \
	  $(BUILD)/$(call first_part,$*)/unit/$(call last_part,$*)/Vtb_$(call last_part,$*) +seed=1

opt-test-units/%: $$(addprefix opt-unit/$$*/,$(OPTION_UNITS))
	@true

opt-test/%: opt-test-units/% opt-test-sys/%
	@true

# Release set of the four builds that CI does not run, with a closing count of its own
RELEASE_BUILDS := no-amo no-pred no-amo-pred no-acc
RELEASE_CHECKS := $(foreach b,$(RELEASE_BUILDS),$(addprefix $(b)/sys/,$(call sys_tests,$(b))))

test-options: export LOG_DIR := $(BUILD)/options-logs
test-options:
	@rm -rf $(LOG_DIR)
	+@status=0; $(MAKE) -k --no-print-directory $(addprefix opt-test-sys/,$(RELEASE_BUILDS)) \
	  || status=1; scripts/summary.sh $(RELEASE_CHECKS) || status=1; exit $$status

# CI proves the four-entry TSB only, because the bounded 32-entry check takes
# up to about four minutes of one core and make formal runs it
FORMAL_PROOFS := $(wildcard formal/*/*.sby)
FORMAL_CI := $(filter-out formal/tsb/bbl_tsb_bmc.sby,$(FORMAL_PROOFS))

define run_proofs
	@if [ -z "$(strip $(1))" ]; then echo "formal: no proof found"; exit 1; fi
	@set -e; for proof in $(1); do \
	  echo "formal: $$proof"; \
	  name=$$(basename $$proof .sby); mkdir -p $(BUILD)/formal; \
	  (cd $$(dirname $$proof) && sby -f -d $(CURDIR)/$(BUILD)/formal/$$name $$name.sby > /dev/null) \
	    || { echo "formal: $$proof did not pass"; exit 1; }; \
	  grep -h "DONE (PASS" $(BUILD)/formal/$$name/logfile.txt; \
	done
endef

formal:
	$(call run_proofs,$(FORMAL_PROOFS))
	$(call step_passed,formal)

formal-ci:
	$(call run_proofs,$(FORMAL_CI))
	$(call step_passed,formal-ci)

model:
	@$(MAKE) -f model/model.mk model

# The rows of one unit test share one copy, and a row waits for its group. The
# copy waits for nothing, because its select changes the C++ class headers, so
# it shares no object with the product's build of that test.
MUTANT_TESTS := $(sort $(foreach row,$(MUTANT_ROWS),$(word 2,$(subst :, ,$(row)))))
$(foreach row,$(MUTANT_ROWS),$(eval mutant-$(word 1,$(subst :, ,$(row))): \
	mutant-group/$(word 2,$(subst :, ,$(row)))))

mutant-group/%:
	+@scripts/mutants.sh group $* || true

mutant-%:
	+@scripts/mutants.sh one $*

# Each proof of dv/mutants/equivalent.tsv runs on a copy of its own, needing
# no build, and its row waits for it
MUTANTS_EQUIVALENT := $(shell awk -F'\t' '!/^\#/ && NF {print $$1}' dv/mutants/equivalent.tsv)
MUTANT_PROOFS := $(addprefix mutant-proof-,$(filter $(MUTANTS_ALL),$(MUTANTS_EQUIVALENT)))
$(foreach id,$(filter $(MUTANTS_ALL),$(MUTANTS_EQUIVALENT)),$(eval mutant-$(id): mutant-proof-$(id)))

mutant-proof-%:
	@scripts/mutants.sh prove $*

# Start the rows that run their whole test, and then a proof, ahead of the others
MUTANTS_PROVED := $(shell awk -F'\t' '!/^\#/ && NF {print $$1}' dv/mutants/equivalent.tsv dv/mutants/waived.tsv) \
	$(shell sed -n 's|^mutant/\(M[0-9]*\) .*|\1|p' dv/known_failures.txt)
MUTANTS_ORDERED := $(filter $(MUTANTS_PROVED),$(MUTANTS_ALL)) $(filter-out $(MUTANTS_PROVED),$(MUTANTS_ALL))

# Print the table even when a row could not run, and fail then
mutants: $(addprefix mutant-,$(MUTANTS_ORDERED))
	@scripts/mutants.sh report
	$(call step_passed,mutants)

# Run every unit test and one seed of each system test, two of drf_random,
# in the default build and the build with every option off, from two more
# random-reset seeds. Each run is logged in its own folder under a name of its
# own, so dv/known_failures.txt can list it apart and the logs of make test
# stay untouched.
XINIT := $(BUILD)/xinit
XINIT_SEEDS := 11 23
xinit_pick = $(shell test -f $(1) && grep -v '^\#' $(1) | \
	awk 'NF && (!seen[$$1]++ || ($$1 == "drf_random" && seen[$$1] <= 2)) {print $$1"-"$$2}')
xinit_runs = $(foreach seed,$(XINIT_SEEDS),$(addsuffix -reset$(seed),$(1)))
XINIT_UNIT_RUNS := $(call xinit_runs,$(UNITS))
XINIT_SYS_RUNS := $(call xinit_runs,$(call xinit_pick,dv/tb/tests.txt))
XINIT_OFF_UNIT_RUNS := $(call xinit_runs,$(OPTION_UNITS))
XINIT_OFF_SYS_RUNS := $(call xinit_runs,$(call xinit_pick,$(call sys_list,off)))
XINIT_CHECKS := $(addprefix xinit/unit/,$(XINIT_UNIT_RUNS)) $(addprefix xinit/sys/,$(XINIT_SYS_RUNS)) \
	$(addprefix xinit/off/unit/,$(XINIT_OFF_UNIT_RUNS)) $(addprefix xinit/off/sys/,$(XINIT_OFF_SYS_RUNS))

.PHONY: xinit xinit-runs

# Build the two system testbenches one after the other, because each build
# takes about 3 GB. The runs then find both up to date, since Verilator skips
# a testbench whose sources and outputs are unchanged.
xinit:
	@rm -rf $(XINIT)/logs
	@date +%s > $(XINIT).start
	+@$(MAKE) --no-print-directory sys-build || true
	+@$(MAKE) --no-print-directory opt-sys-build/off || true
	+@$(MAKE) -k --no-print-directory xinit-runs || true
	@LOG_DIR=$(XINIT)/logs scripts/summary.sh $(XINIT_CHECKS)
	@echo "xinit: took $$(( $$(date +%s) - $$(cat $(XINIT).start) )) s"

# Keep the system runs ahead of the unit builds, which make 4.4 would
# otherwise start first as explicit targets
.NOTINTERMEDIATE: opt-sys-build/off $(addprefix xinit-sys-,$(XINIT_SYS_RUNS)) \
	$(addprefix xinit-off-sys-,$(XINIT_OFF_SYS_RUNS))

xinit-runs: sys-build opt-sys-build/off $(addprefix xinit-sys-,$(XINIT_SYS_RUNS)) \
	$(addprefix xinit-off-sys-,$(XINIT_OFF_SYS_RUNS)) $(addprefix xinit-unit-,$(XINIT_UNIT_RUNS)) \
	$(addprefix xinit-off-unit-,$(XINIT_OFF_UNIT_RUNS))

$(foreach run,$(XINIT_UNIT_RUNS),$(eval xinit-unit-$(run): unit-build-$(firstword $(subst -reset, ,$(run)))))
$(foreach run,$(XINIT_OFF_UNIT_RUNS),$(eval xinit-off-unit-$(run): \
	opt-unit-build/off/unit/$(firstword $(subst -reset, ,$(run)))))

xinit-unit-%:
	@run=$*; unit=$${run%-reset*}; \
	LOG_DIR=$(XINIT)/logs RESET_SEED=$${run##*-reset} \
	  scripts/run_test.sh xinit/unit/$$run $(BUILD)/unit/$$unit/Vtb_$$unit +seed=1

xinit-sys-%: sys-build
	@run=$*; test=$${run%-reset*}; seed=$${test##*-}; name=$${test%-*}; \
	LOG_DIR=$(XINIT)/logs RESET_SEED=$${run##*-reset} \
	  scripts/run_test.sh xinit/sys/$$run $(BUILD)/sys/Vtb_sys +test=$$name +seed=$$seed

xinit-off-unit-%:
	@run=$*; unit=$${run%-reset*}; \
	LOG_DIR=$(XINIT)/logs RESET_SEED=$${run##*-reset} \
	  scripts/run_test.sh xinit/off/unit/$$run $(BUILD)/off/unit/$$unit/Vtb_$$unit +seed=1

xinit-off-sys-%: opt-sys-build/off
	@run=$*; test=$${run%-reset*}; seed=$${test##*-}; name=$${test%-*}; \
	LOG_DIR=$(XINIT)/logs RESET_SEED=$${run##*-reset} \
	  scripts/run_test.sh xinit/off/sys/$$run $(BUILD)/off/sys/Vtb_sys +test=$$name +seed=$$seed

# Synthesize the full-size LLC in the layout flow and time it before placement
synth:
	@syn/full_synth.sh $(abspath $(BUILD))/full

# Netlists for simulation: the LLC at the layout's 64 KiB slices and both
# agents. The slice is synthesized once and the LLC around it as a black box.
GATE := $(BUILD)/gate
GATE_TOPS := bbl_llc bbl_mesi_tu bbl_acc_cache
GATE_BLOCKS := bbl_slice bbl_mesi_tu bbl_acc_cache
GATE_SETS := 64
GATE_TEST ?= req_classes-1
GATE_RESET_TIMEOUT ?= 3600
GATE_PARAMS_bbl_llc := SETS=$(GATE_SETS) AMO_EN=1 ACC_EN=1 PRED_EN=1
GATE_PARAMS_bbl_acc_cache := PRED_EN=1
GATE_PARAMS_bbl_slice := SETS=$(GATE_SETS) WAYS=16 AMO_EN=1 ACC_EN=1 PRED_EN=1
GATE_NICK_bbl_llc := bbl_llc_sets$(GATE_SETS)
GATE_NICK_bbl_slice := bbl_slice_sets$(GATE_SETS)
GATE_SYNTH_bbl_slice := BBL_SETS=$(GATE_SETS)
# Synthesize the LLC flat around its slices. The flow cannot size a black box
# to decide which modules to keep, so it stops in keep_hierarchy otherwise.
GATE_SYNTH_bbl_llc := BBL_SETS=$(GATE_SETS) SYNTH_BLACKBOXES=bbl_slice SYNTH_HIERARCHICAL=0
GATE_KEEP_bbl_llc := bbl_slice
GATE_CELLS := $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/, \
	$(addprefix asap7sc7p5t_,AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v OA_RVT_TT_201020.v \
	SIMPLE_RVT_TT_201020.v SEQ_RVT_TT_220101.v) empty.v)
GATE_MACROS := $(wildcard dv/unit/common/fake*.sv)
GATE_VFLAGS := +define+BBL_NETLIST +define+TB_SETS=$(GATE_SETS)

# Time a long step and record the peak memory of its largest process
gate_time = /usr/bin/time -o $(1) -f '%e s (%U s of CPU) at a peak of %M KB'

.PHONY: gate gate-reset gate-sys gate-sys-build gate-sys-compile

# Run both netlist checks; the reset checks run even when the system test fails
gate:
	@rm -rf $(GATE)/logs
	+@status=0; $(MAKE) -k --no-print-directory gate-reset gate-sys || status=1; \
	  LOG_DIR=$(GATE)/logs scripts/summary.sh $(addprefix gate/reset/,$(GATE_TOPS)) \
	  gate/sys/$(GATE_TEST) || status=1; exit $$status

# Synthesize one top in the flow, up to its Yosys netlist. The flow runs
# serially, because its rule for the netlist and the SDC starts Yosys twice
# under -j. The flow's next step reads the layout SDC, which times units and
# blocks but not the whole LLC, and simulation needs none of it.
gate_flow_netlist = $(GATE)/flow/results/asap7/$(or $(GATE_NICK_$(1)),$(1))/base/1_2_yosys.v

$(GATE)/synth/%.done: $(wildcard rtl/*/*.v rtl/include/*.vh) syn/full_config.mk syn/config.mk
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@echo "gate: flow synthesis of $*"
	@rm -rf $(foreach step,results logs reports objects,$(GATE)/flow/$(step)/asap7/$(or $(GATE_NICK_$*),$*))
	@mkdir -p $(GATE)/synth
	@TMPDIR=/tmp $(MAKE) -j1 --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/full_config.mk \
	  WORK_HOME=$(abspath $(GATE))/flow BBL_TOP=$* UNIT=$* $(GATE_SYNTH_$*) NUM_CORES=2 \
	  $(abspath $(call gate_flow_netlist,$*)) \
	  > $(GATE)/synth/$*.log 2>&1 || { tail -20 $(GATE)/synth/$*.log; exit 1; }
	@test -s $(call gate_flow_netlist,$*) || { echo "gate: the flow wrote no netlist for $*"; exit 1; }
	@sed -n 's/^Elapsed time: \([^[]*\)\[.*Peak memory: \([0-9]*\)KB.*/gate: synthesized $* in \1 at a peak of \2 KB/p' \
	  $(GATE)/flow/logs/asap7/$(or $(GATE_NICK_$*),$*)/base/1_2_yosys.log
	@touch $@

# Flatten each netlist with its cells for Icarus, and with their Liberty
# functions for Verilator. The LLC keeps its slice instances.
gate_kept_files = $(addprefix $(GATE)/$(1)/,$(addsuffix .v,$(GATE_KEEP_$(2))))
gate_kept = $(addprefix -k ,$(call gate_kept_files,$(1),$(2)))

$(foreach top,$(GATE_TOPS),$(foreach mode,cells logic,$(eval \
	$(GATE)/$(mode)/$(top).v: $(call gate_kept_files,$(mode),$(top)))))

$(GATE)/cells/%.v: $(GATE)/synth/%.done dv/gate/netlist.sh
	@dv/gate/netlist.sh $(call gate_kept,cells,$*) $(call gate_flow_netlist,$*) $* cells $@ \
	  $(GATE_PARAMS_$*)

$(GATE)/logic/%.v: $(GATE)/synth/%.done dv/gate/netlist.sh
	@dv/gate/netlist.sh $(call gate_kept,logic,$*) $(call gate_flow_netlist,$*) $* logic $@ \
	  $(GATE_PARAMS_$*)

# Hold each netlist in reset from X in Icarus, then check its control outputs
gate-reset: $(addprefix gate-reset-,$(GATE_TOPS))

$(foreach top,$(GATE_TOPS),$(eval gate-reset-$(top): $(call gate_kept_files,cells,$(top))))

gate-reset-%: $(GATE)/cells/%.v
	@mkdir -p $(GATE)/reset $(GATE)/logs
	@$(call gate_time,$(GATE)/reset/$*.build.time) iverilog -g2012 -Irtl/include -Idv/gate \
	  -s tb_gate_$(patsubst bbl_%,%,$*) -o $(GATE)/reset/$* dv/gate/tb_gate_$(patsubst bbl_%,%,$*).sv $< \
	  $(call gate_kept_files,cells,$*) $(GATE_MACROS) $(GATE_CELLS) \
	  > $(GATE)/reset/$*.build.log 2>&1 \
	  || { grep -v sorry $(GATE)/reset/$*.build.log | tail -20; echo fail > $(GATE)/logs/gate_reset_$*.verdict; exit 1; }
	@echo "gate: compiled the reset check of $* in $$(cat $(GATE)/reset/$*.build.time)"
	@$(call gate_time,$(GATE)/reset/$*.run.time) timeout $(GATE_RESET_TIMEOUT) vvp -n $(GATE)/reset/$* \
	  > $(GATE)/logs/gate_reset_$*.log 2>&1; status=$$?; \
	  grep '^gate:' $(GATE)/logs/gate_reset_$*.log; \
	  echo "gate: ran the reset check of $* in $$(tail -1 $(GATE)/reset/$*.run.time)"; \
	  if [ $$status -eq 124 ]; then echo "gate: reset check of $* timed out after $(GATE_RESET_TIMEOUT) s"; fi; \
	  if [ $$status -eq 0 ] && grep -q '^gate: .* passed$$' $(GATE)/logs/gate_reset_$*.log; then \
	    echo pass > $(GATE)/logs/gate_reset_$*.verdict; \
	  else echo "FAIL: gate/reset/$*"; echo fail > $(GATE)/logs/gate_reset_$*.verdict; exit 1; fi

# Verilate each block netlist alone into a library and a wrapper module, and
# give the wrapper the netlist's parameters and their check. Verilator takes
# the netlists as Liberty functions, because the cells' Verilog models need
# UDP tables it does not read. Each library is built once, however many
# instances the testbench holds. Verilator's --hierarchical would do the same,
# but each of its runs reads every netlist again, and its final run passed
# 11 GB with the slice, translation unit and accelerator cache apart.
$(GATE)/lib/%.sv: $(GATE)/logic/%.v
	@echo "build: netlist library $*"
	@rm -rf $(GATE)/lib/$* && mkdir -p $(GATE)/lib/$*
	@$(call gate_time,$(GATE)/lib/$*/verilate.time) $(VERILATOR) $(filter-out --main --exe,$(VFLAGS_TEST)) \
	  --cc --lib-create $* --top-module $* -Mdir $(GATE)/lib/$* $< $(GATE_MACROS) \
	  > $(GATE)/lib/$*/build.log 2>&1 || { tail -40 $(GATE)/lib/$*/build.log; exit 1; }
	@echo "built: verilated library $* in $$(cat $(GATE)/lib/$*/verilate.time)"
	+@$(call gate_time,$(GATE)/lib/$*/compile.time) $(MAKE) $(SUBMAKE_JOBS) --no-print-directory \
	  -C $(GATE)/lib/$* -f V$*.mk $(OPT_TEST) lib$*.a \
	  >> $(GATE)/lib/$*/build.log 2>&1 || { tail -40 $(GATE)/lib/$*/build.log; exit 1; }
	@echo "built: compiled library $* in $$(cat $(GATE)/lib/$*/compile.time)"
	@awk 'FNR == NR {if (/^  parameter |^  initial if /) checks = checks $$0 "\n"; next} \
	  {print} !done && /^ *\);$$/ {printf "%s", checks; done = 1}' $< $(GATE)/lib/$*/$*.sv > $@

# Build the system testbench around the LLC netlist and the block libraries.
# The bound checkers stay out, because they read signals inside the units
# that a flat netlist no longer has.
gate-sys-build: $(GATE)/logic/bbl_llc.v $(addprefix $(GATE)/lib/,$(addsuffix .sv,$(GATE_BLOCKS)))
	@echo "build: system testbench on netlists"
	@mkdir -p $(GATE)/sys
	@{ grep -v -e '^-f rtl/' -e '^-f dv/tb/macros.f' -e '^-f dv/tb/sva.f' dv/tb/tb.f; \
	  printf '%s\n' $^ $(foreach block,$(GATE_BLOCKS),$(abspath $(GATE)/lib/$(block)/lib$(block).a)); \
	} > $(GATE)/sys/tb.f
	+@$(call gate_time,$(GATE)/sys/build.peak) $(MAKE) --no-print-directory gate-sys-compile
	@echo "gate: system testbench on netlists built in $$(cat $(GATE)/sys/build.peak)"

gate-sys-compile:
	$(call build_tb,$(GATE)/sys,$(GATE)/sys/tb.f,tb_sys,$(GATE_VFLAGS))

gate-sys: gate-sys-build
	@test=$(GATE_TEST); seed=$${test##*-}; name=$${test%-*}; \
	LOG_DIR=$(GATE)/logs TEST_TIMEOUT=$${GATE_TIMEOUT:-14400} \
	  scripts/run_test.sh gate/sys/$(GATE_TEST) $(GATE)/sys/Vtb_sys +test=$$name +seed=$$seed

TIMING_UNITS := bbl_ingress:SETS=64 bbl_dir_pipe:SETS=64 bbl_tsb:SET_W=6 bbl_fwd_engine \
	bbl_datapath:SETS=64 bbl_mem_unit bbl_mesi_tu bbl_acc_cache

# Synthesize and time each unit alone at the layout sizes
timing-units:
	@echo $(TIMING_UNITS) | tr ' ' '\n' | tr ':' ' ' | xargs -P 2 -L 1 syn/unit_timing.sh

# Lay out every unit on ASAP7 (syn/Makefile sets how many runs go at once).
# Every unit is run even when one fails, and the target fails on any failure.
pnr:
	@$(MAKE) --no-print-directory -C syn pnr

# Compile the covergroups of dv/cov into the coverage builds only
VFLAGS_COVERAGE += +define+BBL_FCOV

# Coverage of every unit test, of each system test at its first listed seed
# and of the further seeds that reach covergroup bins
COVERAGE_SEEDS := $(shell grep -v '^\#' dv/tests/cases/coverage_seeds.txt | awk 'NF {print $$1"-"$$2}')
COVERAGE_FIRST := $(shell test -f dv/tb/tests.txt && grep -v '^\#' dv/tb/tests.txt | awk 'NF && !seen[$$1]++ {print $$1"-"$$2}')
COVERAGE_SYS := $(COVERAGE_FIRST) $(filter-out $(COVERAGE_FIRST),$(COVERAGE_SEEDS))
COVERAGE := $(BUILD)/coverage
COVERAGE_RUNS := $(addprefix unit/,$(UNITS)) $(addprefix sys/,$(COVERAGE_SYS))

# Toggle coverage slows the longest system tests past the 1,200 s limit of a
# test run on a loaded machine, so coverage runs get a limit of their own.
# The cycle watchdog of the testbench is unchanged.
COVERAGE_TIMEOUT ?= 3600

# Runs keep going past a failing test, and the report then judges every run
coverage:
	@rm -rf $(COVERAGE)/data $(COVERAGE)/logs
	@mkdir -p $(COVERAGE)
	@date +%s > $(COVERAGE).start
	+@$(MAKE) -k --no-print-directory coverage-runs || true
	@scripts/coverage.sh $(COVERAGE) $(COVERAGE_RUNS)
	@echo "coverage: took $$(( $$(date +%s) - $$(cat $(COVERAGE).start) )) s"

coverage-runs: $(addprefix cov-sys-,$(COVERAGE_SYS)) $(addprefix cov-unit-,$(UNITS))

cov-unit-build-%:
	@echo "build: unit $* with coverage"
	$(call build_tb,$(COVERAGE)/unit/$*,dv/unit/$*/tb.f,tb_$*,$(VFLAGS_COVERAGE))

# Logs go to the coverage folder under the test's own name, so that
# dv/known_failures.txt applies and the logs of make test stay untouched
cov-unit-%: cov-unit-build-%
	@mkdir -p $(COVERAGE)/data
	@LOG_DIR=$(COVERAGE)/logs TEST_TIMEOUT=$(COVERAGE_TIMEOUT) scripts/run_test.sh unit/$* $(COVERAGE)/unit/$*/Vtb_$* +seed=1 \
	  +verilator+coverage+file+$(COVERAGE)/data/unit_$*.dat

cov-sys-build:
	@echo "build: system testbench with coverage"
	$(call build_tb,$(COVERAGE)/sys,dv/tb/tb.f,tb_sys,$(VFLAGS_COVERAGE))

cov-sys-%: cov-sys-build
	@mkdir -p $(COVERAGE)/data
	@test=$*; seed=$${test##*-}; name=$${test%-*}; \
	LOG_DIR=$(COVERAGE)/logs TEST_TIMEOUT=$(COVERAGE_TIMEOUT) scripts/run_test.sh sys/$* $(COVERAGE)/sys/Vtb_sys +test=$$name +seed=$$seed \
	  +verilator+coverage+file+$(COVERAGE)/data/sys_$*.dat

clean:
	rm -rf $(BUILD)

# Everything CI runs; every check runs even after a failure, then one closing count
CI_STEPS := lint elab mutants formal-ci
CI_CHECKS := $(addprefix unit/,$(UNITS)) $(addprefix sys/,$(SYS_TESTS)) $(addprefix step/,$(CI_STEPS)) \
	$(addprefix off/unit/,$(OPTION_UNITS)) $(addprefix off/sys/,$(call sys_tests,off)) \
	$(LINT_CHECKS) $(ELAB_CHECKS)

ci:
	@rm -rf $(LOG_DIR)
	+@status=0; $(MAKE) -k --no-print-directory ci-checks || status=1; \
	scripts/summary.sh $(CI_CHECKS) || status=1; exit $$status

# Start the longest jobs first, so that both cores stay busy to the end: the
# longest proof, the two system testbench builds and the shared copy of the
# slice (M79 builds its own copy after it), then the other proofs, the unit
# builds and the other copies. The system tests that run for minutes go ahead
# of the mutant rows, and the other system tests, lint and elab, which are
# many short jobs, fill the job slots last.
# Every target is secondary, and make 4.4 starts a missing secondary target
# made by a pattern rule only after the explicit ones, so the pattern targets
# that must start early are named here.
SYS_LONG := reader_progress flush_under_traffic quota_flood class_share mixed_soak
long_tests = $(filter $(addsuffix -%,$(SYS_LONG)),$(1))
CI_FIRST := $(firstword $(MUTANT_PROOFS)) sys-build opt-sys-build/off mutant-group/unit/slice \
	$(wordlist 2,$(words $(MUTANT_PROOFS)),$(MUTANT_PROOFS))
CI_LONG_TESTS := $(addprefix sys-,$(call long_tests,$(SYS_TESTS))) \
	$(addprefix opt-sys/off/,$(call long_tests,$(call sys_tests,off)))
.NOTINTERMEDIATE: $(filter-out sys-build,$(CI_FIRST)) $(addprefix mutant-group/,$(MUTANT_TESTS)) \
	$(CI_LONG_TESTS)

ci-checks: $(CI_FIRST) test-units opt-test-units/off formal-ci \
	$(filter-out $(CI_FIRST),$(addprefix mutant-group/,$(MUTANT_TESTS))) \
	$(CI_LONG_TESTS) mutants test-sys opt-test-sys/off lint elab
