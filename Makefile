# Babbler-LLC build

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
export TMPDIR := /tmp
export LOG_DIR := $(BUILD)/logs
export MUTANT_WORK := $(BUILD)/mutants

# Share one compiler cache between every testbench build and mutant copy
export OBJCACHE := $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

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
MUTANTS_CI := $(shell scripts/mutants.sh list ci)

.PHONY: all lint elab test test-units test-sys model formal synth timing-units pnr mutants \
	mutants-ci coverage coverage-runs ci ci-checks clean sys-build cov-sys-build

all: lint test elab

# Keep the phony steps of pattern rules
.SECONDARY:

# Lint every shipped build
lint: $(addprefix lint-,$(TOPS))
	@echo "lint: clean"
	$(call step_passed,lint)

lint-%:
	@echo "lint: verilator $*"
	@$(VERILATOR) --lint-only -Wall -Irtl/include -f rtl/$*.f --top-module $*
	@echo "lint: slang $*"
	@$(SLANG) -q -Irtl/include -f rtl/$*.f --top $*

ELAB_PASSES := hierarchy -check; proc; flatten; opt_clean; \
	select -assert-none t:$$dlatch t:$$adlatch t:$$sr t:$$dlatchsr; check -assert

# Elaborate in Yosys and reject latches, loops, undriven and multiply driven nets
elab: $(addprefix elab-,$(TOPS))
	@echo "elab: clean"
	$(call step_passed,elab)

elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab: $*"
	@$(YOSYS) -q -l $(BUILD)/elab/$*.log \
	  -p 'read_slang -Irtl/include -f rtl/$*.f --top $*; $(ELAB_PASSES)'

# Record a step of CI as passed; a step without this record counts as failed
define step_passed
	@mkdir -p $(LOG_DIR)
	@echo pass > $(LOG_DIR)/step_$(1).verdict
endef

# Verilate a testbench into $(1) from list $(2) with top $(3) and flags $(4), then
# compile it in the caller's job slots
define build_tb
	@mkdir -p $(1)
	@date +%s > $(1)/build.start
	@$(VERILATOR) $(VFLAGS_TEST) $(4) -f $(2) --top-module $(3) -Mdir $(1) -o V$(3) \
	  > $(1)/build.log 2>&1 || { tail -40 $(1)/build.log; exit 1; }
	+@$(MAKE) $(SUBMAKE_JOBS) --no-print-directory -C $(1) -f V$(3).mk $(OPT_TEST) \
	  >> $(1)/build.log 2>&1 || { tail -40 $(1)/build.log; exit 1; }
	@echo "built: $(1) in $$(( $$(date +%s) - $$(cat $(1)/build.start) )) s"
endef

test: test-units test-sys

# Build the units with the most mutants first, because their mutants wait for them
UNITS_BY_MUTANTS := $(shell awk -F'\t' '!/^\#/ && NF {print $$2}' dv/mutants/mutants.tsv | sort | uniq -c | sort -k1,1nr -k2 | awk '{print $$2}')
UNITS_ORDERED := $(filter $(UNITS),$(UNITS_BY_MUTANTS)) $(filter-out $(UNITS_BY_MUTANTS),$(UNITS))

test-units: $(addprefix test-unit-,$(UNITS_ORDERED))

# Keep one C++ class per module in unit testbenches. A mutant copy then
# recompiles only the classes its change touches and takes the rest from the
# compiler cache, where an inlined build would renumber most of its files.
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

formal:
	@set -e; for proof in formal/*/*.sby; do \
	  echo "formal: $$proof"; \
	  name=$$(basename $$proof .sby); mkdir -p $(BUILD)/formal; \
	  (cd $$(dirname $$proof) && sby -f -d $(CURDIR)/$(BUILD)/formal/$$name $$name.sby > /dev/null) \
	    || { echo "formal: $$proof did not pass"; exit 1; }; \
	  grep -h "DONE (PASS" $(BUILD)/formal/$$name/logfile.txt; \
	done
	$(call step_passed,formal)

model:
	@$(MAKE) -f model/model.mk model

# Each mutant waits for its own unit test, so the compiler cache is warm
$(foreach row,$(MUTANT_ROWS),$(eval mutant-$(word 1,$(subst :, ,$(row))): \
	test-$(subst /,-,$(word 2,$(subst :, ,$(row))))))

mutant-%:
	+@scripts/mutants.sh one $*

mutants: $(addprefix mutant-,$(MUTANTS_ALL))
	@scripts/mutants.sh report all

# Start the rows that run their whole test and then a proof ahead of the others
MUTANTS_PROVED := $(shell awk -F'\t' '!/^\#/ && NF {print $$1}' dv/mutants/equivalent.tsv dv/mutants/waived.tsv) \
	$(shell sed -n 's|^mutant/\(M[0-9]*\) .*|\1|p' dv/known_failures.txt)
MUTANTS_CI_ORDERED := $(filter $(MUTANTS_PROVED),$(MUTANTS_CI)) $(filter-out $(MUTANTS_PROVED),$(MUTANTS_CI))

mutants-ci: $(addprefix mutant-,$(MUTANTS_CI_ORDERED))
	@scripts/mutants.sh report ci
	$(call step_passed,mutants-ci)

# Run every unit test and one seed of each system test, two of drf_random,
# from two more random-reset seeds. Each run is logged in its own folder under
# a name of its own, so dv/known_failures.txt can list it apart and the logs of
# make test stay untouched.
XINIT := $(BUILD)/xinit
XINIT_SEEDS := 11 23
XINIT_SYS := $(shell test -f dv/tb/tests.txt && grep -v '^\#' dv/tb/tests.txt | \
	awk 'NF && (!seen[$$1]++ || ($$1 == "drf_random" && seen[$$1] <= 2)) {print $$1"-"$$2}')
XINIT_UNIT_RUNS := $(foreach seed,$(XINIT_SEEDS),$(addsuffix -reset$(seed),$(UNITS)))
XINIT_SYS_RUNS := $(foreach seed,$(XINIT_SEEDS),$(addsuffix -reset$(seed),$(XINIT_SYS)))
XINIT_CHECKS := $(addprefix xinit/unit/,$(XINIT_UNIT_RUNS)) $(addprefix xinit/sys/,$(XINIT_SYS_RUNS))

.PHONY: xinit xinit-runs

xinit:
	@rm -rf $(XINIT)/logs
	@date +%s > $(XINIT).start
	+@$(MAKE) -k --no-print-directory xinit-runs || true
	@LOG_DIR=$(XINIT)/logs scripts/summary.sh $(XINIT_CHECKS)
	@echo "xinit: took $$(( $$(date +%s) - $$(cat $(XINIT).start) )) s"

xinit-runs: $(addprefix xinit-sys-,$(XINIT_SYS_RUNS)) $(addprefix xinit-unit-,$(XINIT_UNIT_RUNS))

$(foreach run,$(XINIT_UNIT_RUNS),$(eval xinit-unit-$(run): unit-build-$(firstword $(subst -reset, ,$(run)))))

xinit-unit-%:
	@run=$*; unit=$${run%-reset*}; \
	LOG_DIR=$(XINIT)/logs RESET_SEED=$${run##*-reset} \
	  scripts/run_test.sh xinit/unit/$$run $(BUILD)/unit/$$unit/Vtb_$$unit +seed=1

xinit-sys-%: sys-build
	@run=$*; test=$${run%-reset*}; seed=$${test##*-}; name=$${test%-*}; \
	LOG_DIR=$(XINIT)/logs RESET_SEED=$${run##*-reset} \
	  scripts/run_test.sh xinit/sys/$$run $(BUILD)/sys/Vtb_sys +test=$$name +seed=$$seed

synth:
	@mkdir -p $(BUILD)/synth
	@$(YOSYS) -l $(BUILD)/synth/synth.log -s syn/synth.ys

TIMING_UNITS := bbl_ingress:SETS=64 bbl_dir_pipe:SETS=64 bbl_tsb:SET_W=6 bbl_fwd_engine \
	bbl_datapath:SETS=64 bbl_mem_unit bbl_mesi_tu bbl_acc_cache

# Synthesize and time each unit alone at the layout sizes
timing-units:
	@echo $(TIMING_UNITS) | tr ' ' '\n' | tr ':' ' ' | xargs -P 2 -L 1 syn/unit_timing.sh

pnr:
	@$(MAKE) -C syn pnr

# Coverage of every unit test and of each system test at its first listed seed
COVERAGE_SYS := $(shell test -f dv/tb/tests.txt && grep -v '^\#' dv/tb/tests.txt | awk 'NF && !seen[$$1]++ {print $$1"-"$$2}')
COVERAGE := $(BUILD)/coverage
COVERAGE_RUNS := $(addprefix unit/,$(UNITS)) $(addprefix sys/,$(COVERAGE_SYS))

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
	@LOG_DIR=$(COVERAGE)/logs scripts/run_test.sh unit/$* $(COVERAGE)/unit/$*/Vtb_$* +seed=1 \
	  +verilator+coverage+file+$(COVERAGE)/data/unit_$*.dat

cov-sys-build:
	@echo "build: system testbench with coverage"
	$(call build_tb,$(COVERAGE)/sys,dv/tb/tb.f,tb_sys,$(VFLAGS_COVERAGE))

cov-sys-%: cov-sys-build
	@mkdir -p $(COVERAGE)/data
	@test=$*; seed=$${test##*-}; name=$${test%-*}; \
	LOG_DIR=$(COVERAGE)/logs scripts/run_test.sh sys/$* $(COVERAGE)/sys/Vtb_sys +test=$$name +seed=$$seed \
	  +verilator+coverage+file+$(COVERAGE)/data/sys_$*.dat

clean:
	rm -rf $(BUILD)

# Everything CI runs; every check runs even after a failure, then one closing count
CI_STEPS := lint elab mutants-ci formal
CI_CHECKS := $(addprefix unit/,$(UNITS)) $(addprefix sys/,$(SYS_TESTS)) $(addprefix step/,$(CI_STEPS))

ci:
	@rm -rf $(LOG_DIR)
	+@status=0; $(MAKE) -k --no-print-directory ci-checks || status=1; \
	scripts/summary.sh $(CI_CHECKS) || status=1; exit $$status

# Start the long serial chains first: the system testbench build, the unit
# builds that the mutants wait for and the proof. The system tests follow the
# build, and the mutants, lint and elab fill the job slots around them.
ci-checks: sys-build test-units formal test-sys mutants-ci lint elab
