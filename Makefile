# =============================================================================
# Makefile : lint, tests, elaboration, proofs and synthesis
# =============================================================================

SHELL         := /bin/bash
.SHELLFLAGS   := -eu -o pipefail -c
.DEFAULT_GOAL := help

include tools/tools.mk
include syn/settings.mk

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
BUILD        ?= build
JOBS         ?= 2
SEED         ?= 1
TOP          ?= hdo_top
TEST_TIMEOUT ?= 900
SYN_THREADS  ?= 2

RTL_LIST   ?= rtl/hdo.f
TB_LIST    ?= dv/tb/tb.f
TB_TOP     ?= tb_top
UNIT_DIR   ?= dv/unit
CASE_DIR   ?= dv/tests/cases
MODEL_DIR  ?= dv/model/tests
KNOWN_LIST ?= dv/known_failures.txt
GEN_CASES  ?= python3 -m dv.model.gen_cases

UNITS := $(sort $(patsubst $(UNIT_DIR)/%/tb.f,%,$(wildcard $(UNIT_DIR)/*/tb.f)))
CASES := $(sort $(patsubst $(CASE_DIR)/%/stim.txt,%,$(wildcard $(CASE_DIR)/*/stim.txt)))

.SECONDARY:

.PHONY: help check-tools lint elab test test-verilator test-run sim-build formal \
        synth cases mutants mutants-dry clean

help:
	@echo "make check-tools      look for the tools on PATH"
	@echo "make lint             Verilator -Wall and slang on every build"
	@echo "make test             model tests, unit and top-level tests (simulator)"
	@echo "make test-verilator   unit and top-level tests in Verilator"
	@echo "make elab             structural read of the design"
	@echo "make formal           formal proofs"
	@echo "make synth [TOP=m]    synthesis at 600 MHz, slow corner"
	@echo "make cases            regenerate the top-level cases from the model"
	@echo "make mutants          run the mutant table"

check-tools:
	@failed=0; \
	for tool in $(TOOL_COMMANDS) verilator slang python3 timeout; do \
	  if command -v $$tool > /dev/null; then \
	    echo "found $$tool"; \
	  else \
	    echo "error: $$tool is not on PATH; tools/README.rst lists the tools"; \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
LINT_DIR        := $(BUILD)/lint
RTL_VLT         := rtl/lint/waivers.vlt
RTL_SLANG       := rtl/lint/waivers_slang.f
TB_VLT          := $(wildcard dv/lint/waivers.vlt)
TB_SLANG        := $(wildcard dv/lint/waivers_slang.f)
VERILATOR_LINT  := verilator --lint-only -Wall --timing
SLANG_LINT      := slang --error-limit 0 -Wextra -Werror

# top:file-list:waiver-set for every build
LINT_BUILDS := hdo_top:$(RTL_LIST):rtl
ifneq ($(wildcard $(TB_LIST)),)
LINT_BUILDS += $(TB_TOP):$(TB_LIST):tb
endif
LINT_BUILDS += $(foreach unit,$(UNITS),tb_$(unit):$(UNIT_DIR)/$(unit)/tb.f:tb)

lint:
	@mkdir -p $(LINT_DIR)
	@failed=0; \
	for build in $(LINT_BUILDS); do \
	  IFS=: read -r top list waivers <<< "$$build"; \
	  vlt="$(RTL_VLT)"; slang_waivers="-f $(RTL_SLANG)"; \
	  if [ "$$waivers" = tb ]; then \
	    vlt="$$vlt $(TB_VLT)"; \
	    slang_waivers="$$slang_waivers $(addprefix -f ,$(TB_SLANG))"; \
	  fi; \
	  log=$(LINT_DIR)/$$top.verilator.log; \
	  if $(VERILATOR_LINT) $$vlt -f $$list --top-module $$top > $$log 2>&1; then \
	    echo "lint verilator $$top: PASS"; \
	  else \
	    echo "lint verilator $$top: FAIL, see $$log"; \
	    grep -E '^%(Warning|Error)' $$log || cat $$log; failed=1; \
	  fi; \
	  log=$(LINT_DIR)/$$top.slang.log; \
	  if $(SLANG_LINT) $$slang_waivers -f $$list --top $$top > $$log 2>&1; then \
	    echo "lint slang $$top: PASS"; \
	  else \
	    echo "lint slang $$top: FAIL, see $$log"; \
	    grep -E ': (error|warning):' $$log || cat $$log; failed=1; \
	  fi; \
	done; \
	exit $$failed

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
ELAB_DIR := $(BUILD)/elab

elab:
	@rm -rf $(ELAB_DIR)
	@mkdir -p $(ELAB_DIR)
	@rc=0; \
	$(call elab_run,$(ELAB_DIR)/record.json,hdo_top,$(RTL_LIST)) \
	  > $(ELAB_DIR)/stdout.log 2> $(ELAB_DIR)/stderr.log || rc=$$?; \
	$(ELAB_CHECK) --record $(ELAB_DIR)/record.json --exit-code $$rc \
	  --log $(ELAB_DIR)/stdout.log --log $(ELAB_DIR)/stderr.log

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# Every test writes its log and exit code, and dv/run/results.py gives the
# verdict, so one failing test never stops the others.
TEST_SIM    ?= simulator
WITH_MODEL  ?= 1
RESULTS     := $(BUILD)/test/$(TEST_SIM)
RESULTS_CMD := python3 dv/run/results.py --known $(KNOWN_LIST) \
  --units "$(UNITS)" --cases "$(CASES)" --case-dir $(CASE_DIR)

test:
	@rm -rf $(BUILD)/test/simulator
	@$(MAKE) --no-print-directory -j$(JOBS) TEST_SIM=simulator test-run
	@$(RESULTS_CMD) --dir $(BUILD)/test/simulator $(if $(filter 1,$(WITH_MODEL)),--model)

test-verilator:
	@rm -rf $(BUILD)/test/verilator
	@$(MAKE) --no-print-directory -j$(JOBS) TEST_SIM=verilator test-run
	@$(RESULTS_CMD) --dir $(BUILD)/test/verilator

TEST_RESULTS := $(foreach unit,$(UNITS),$(RESULTS)/unit/$(unit).rc) \
                $(foreach case,$(CASES),$(RESULTS)/top/$(case).rc)
ifeq ($(TEST_SIM)$(WITH_MODEL),simulator1)
TEST_RESULTS += $(RESULTS)/model/pytest.rc
endif

test-run: $(TEST_RESULTS)

# Compile one testbench without running it: TB=<unit> or TB=top
sim-build:
	@$(if $(filter top,$(TB)),$(call sim_compile,$(TB_LIST),$(TB_TOP)),$(call sim_compile,$(UNIT_DIR)/$(TB)/tb.f,tb_$(TB)))

# Plusargs of a case: its plusargs.txt without comment lines
case_args = +case=$(CASE_DIR)/$(1) \
  $$(if [ -f $(CASE_DIR)/$(1)/plusargs.txt ]; then \
       sed -e '/^[[:space:]]*\#/d' $(CASE_DIR)/$(1)/plusargs.txt | tr '\n' ' '; fi)

# Run a command with a wall-clock limit and keep its log and exit code
#   $(call run_logged,RC_FILE,COMMAND)
run_logged = rc=0; timeout --kill-after=10 $(TEST_TIMEOUT) $(2) \
  > $(1:.rc=.log) 2>&1 || rc=$$?; echo $$rc > $(1)

$(RESULTS)/model/pytest.rc:
	@mkdir -p $(@D)
	@echo "test model"
	@$(call run_logged,$@,python3 -m pytest -q -p no:cacheprovider \
	  --junitxml=$(@D)/junit.xml $(MODEL_DIR))

ifeq ($(TEST_SIM),simulator)

$(RESULTS)/unit/%.rc:
	@mkdir -p $(@D)
	@echo "test unit/$*"
	@$(call run_logged,$@,$(call sim_run,$(UNIT_DIR)/$*/tb.f,tb_$*,hdo_$*,))

$(RESULTS)/top/%.rc:
	@mkdir -p $(@D)
	@echo "test top/$*"
	@if [ ! -f $(TB_LIST) ]; then \
	  echo "$(TB_LIST) not found" > $(@:.rc=.log); echo 2 > $@; \
	else \
	  $(call run_logged,$@,$(call sim_run,$(TB_LIST),$(TB_TOP),hdo_top,$(call case_args,$*))); \
	fi

else ifeq ($(TEST_SIM),verilator)

# One binary for each testbench, built once and run for every case
VERILATOR_BUILD    := verilator --binary --timing --assert -Wno-fatal \
  --x-assign unique --x-initial unique
VERILATOR_JOBS     ?= 1
VERILATOR_COVERAGE ?=
VERILATOR_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)
BIN_DIR            := $(RESULTS)/bin

tb_list = $(if $(filter $(TB_TOP),$(1)),$(TB_LIST),$(UNIT_DIR)/$(patsubst tb_%,%,$(1))/tb.f)

$(BIN_DIR)/%.rc:
	@mkdir -p $(@D)
	@echo "build $*"
	@rc=0; \
	if [ ! -f $(call tb_list,$*) ]; then \
	  echo "$(call tb_list,$*) not found" > $(@:.rc=.log); rc=2; \
	else \
	  $(VERILATOR_BUILD) --build-jobs $(VERILATOR_JOBS) $(VERILATOR_COVERAGE) \
	    -f $(call tb_list,$*) --top-module $* --Mdir $(BIN_DIR)/$* -o V$* \
	    > $(@:.rc=.log) 2>&1 || rc=$$?; \
	fi; \
	echo $$rc > $@

# Build failures are reported against every test that needs the binary
#   $(call run_binary,RC_FILE,TB_TOP,ARGS)
run_binary = if [ "$$(cat $(BIN_DIR)/$(2).rc)" != 0 ]; then \
    echo "testbench build failed, see $(BIN_DIR)/$(2).log" > $(1:.rc=.log); \
    echo 3 > $(1); \
  else \
    $(call run_logged,$(1),$(BIN_DIR)/$(2)/V$(2) $(VERILATOR_RUN_ARGS) $(3)); \
  fi

$(RESULTS)/unit/%.rc: $(BIN_DIR)/tb_%.rc
	@mkdir -p $(@D)
	@echo "test unit/$*"
	@$(call run_binary,$@,tb_$*,)

$(RESULTS)/top/%.rc: $(BIN_DIR)/$(TB_TOP).rc
	@mkdir -p $(@D)
	@echo "test top/$*"
	@$(call run_binary,$@,$(TB_TOP),$(call case_args,$*))

endif

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------
FORMAL_DIR  := $(BUILD)/formal
FORMAL_SRC  ?= formal
FORMAL_TIMEOUT ?= 1800
FORMAL_JOBS := $(sort $(wildcard $(FORMAL_SRC)/*/*.sby))

formal:
	@rm -rf $(FORMAL_DIR)
	@mkdir -p $(FORMAL_DIR)
	@if [ -z "$(FORMAL_JOBS)" ]; then echo "formal: no proof found"; exit 1; fi
	@failed=0; \
	for job in $(FORMAL_JOBS); do \
	  name=$$(basename $$(dirname $$job))_$$(basename $$job .sby); \
	  log=$(abspath $(FORMAL_DIR))/$$name.log; \
	  if (cd $$(dirname $$job) && timeout --kill-after=10 $(FORMAL_TIMEOUT) \
	      sby -f --prefix $(abspath $(FORMAL_DIR))/$$name $$(basename $$job)) \
	      > $$log 2>&1; then \
	    echo "formal $$name: PASS"; \
	  else \
	    echo "formal $$name: FAIL, see $$log"; grep -E 'DONE|summary' $$log || true; \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
SYN_DIR := $(BUILD)/synth/$(TOP)

synth:
	@if [ -z "$${FLOW_HOME:-}" ]; then \
	  echo "synth: FLOW_HOME must name the flow folder of OpenROAD-flow-scripts"; exit 1; \
	fi
	@rm -rf $(SYN_DIR)
	@mkdir -p $(SYN_DIR)
	@rc=0; \
	HDO_SYN_TOP=$(TOP) \
	HDO_SYN_FILE_LIST=$(RTL_LIST) \
	HDO_SYN_SDC=$(SYN_SDC) \
	HDO_SYN_OUT=$(SYN_DIR) \
	HDO_SYN_CELL_LIBS="$(SYN_CELL_LIBS)" \
	HDO_SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)" \
	HDO_SYN_DONT_USE="$(SYN_DONT_USE)" \
	HDO_SYN_DEFINES="$(SYN_DEFINES)" \
	HDO_SYN_RESET=$(SYN_RESET) \
	HDO_SYN_THREADS=$(SYN_THREADS) \
	$(call syn_run,$(SYN_DIR)/record.json) > $(SYN_DIR)/synth.log 2>&1 || rc=$$?; \
	$(SYN_SUMMARY) --dir $(SYN_DIR) --record $(SYN_DIR)/record.json --exit-code $$rc

# -----------------------------------------------------------------------------
# Generated cases and mutants
# -----------------------------------------------------------------------------
cases:
	$(GEN_CASES)

mutants:
	dv/mutants/run.sh dv/mutants/table.tsv $(BUILD)/mutants

# Draws from the present design into the build folder, for a look at the draw
mutants-dry:
	@rm -rf $(BUILD)/mutants-dry
	@mkdir -p $(BUILD)/mutants-dry
	python3 dv/mutants/draw.py --list $(RTL_LIST) \
	  --table $(BUILD)/mutants-dry/table.tsv --dry-run
	dv/mutants/run.sh $(BUILD)/mutants-dry/table.tsv $(BUILD)/mutants-dry --dry-run

clean:
	rm -rf $(BUILD)
