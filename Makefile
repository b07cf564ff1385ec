# =============================================================================
# Makefile : lint, tests, elaboration, proofs, synthesis and layout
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

# RAM macros of the block being built
SYN_MACRO_LIBS += $(SYN_MACRO_LIBS_$(TOP))

DECODER_LIST ?= rtl/hdo.f
GRAND_LIST   ?= rtl/hdo_grand.f
COMB_LIST    ?= rtl/hdo_comb.f
RTL_LIST     ?= $(if $(filter hdo_grand%,$(TOP)),$(GRAND_LIST),$(if $(filter hdo_comb%,$(TOP)),$(COMB_LIST),$(DECODER_LIST)))
TB_LIST    ?= dv/tb/tb.f
TB_TOP     ?= tb_top
GRAND_TB_LIST ?= dv/tb_grand/tb.f
GRAND_TB_TOP  ?= tb_grand_top
COMB_TB_LIST  ?= dv/tb_comb/tb.f
COMB_TB_TOP   ?= tb_comb_top
CHAIN_TB_LIST ?= dv/tb_comb_chain/tb.f
CHAIN_TB_TOP  ?= tb_comb_chain_top
UNIT_DIR   ?= dv/unit
CASE_DIR   ?= dv/tests/cases
MODEL_DIR  ?= dv/model/tests
KNOWN_LIST ?= dv/known_failures.txt
GEN_CASES  ?= python3 -m dv.model.gen_cases && python3 -m dv.model.gen_accept && \
              python3 -m dv.model.gen_faults && python3 -m dv.model.gen_ml && \
              python3 -m dv.model.grand.cases && python3 -m dv.model.comb.cases && \
              python3 -m dv.model.comb.system && python3 -m dv.model.comb.loss

UNITS := $(sort $(patsubst $(UNIT_DIR)/%/tb.f,%,$(wildcard $(UNIT_DIR)/*/tb.f)))
ALL_CASES := $(sort $(patsubst $(CASE_DIR)/%/stim.txt,%,$(wildcard $(CASE_DIR)/*/stim.txt)))

# The ORBGRAND block's cases sit one folder down and run on its own testbench
GRAND_CASES := $(sort $(patsubst $(CASE_DIR)/%/stim.txt,%,$(wildcard $(CASE_DIR)/grand/*/stim.txt)))

# The combining buffer's cases likewise, and its system cases, which chain it
# in front of a decoder on a testbench of their own
COMB_CASES  := $(sort $(patsubst $(CASE_DIR)/%/stim.txt,%,$(wildcard $(CASE_DIR)/comb/*/stim.txt)))
CHAIN_CASES := $(sort $(patsubst $(CASE_DIR)/%/stim.txt,%,$(wildcard $(CASE_DIR)/comb_chain/*/stim.txt)))

# Acceptance folders run under make test unless named in ACCEPT_ONLY, and
# make accept runs them alone
ACCEPT_CASES := $(filter accept_% corner_%,$(ALL_CASES))
ACCEPT_ONLY  ?=
CASES        := $(filter-out $(ACCEPT_ONLY),$(ALL_CASES) $(GRAND_CASES) $(COMB_CASES) $(CHAIN_CASES))

.SECONDARY:

.PHONY: help check-tools lint elab test test-verilator test-run sim-build coverage \
        accept accept-ml sizing formal synth layout pnr equiv gate-test cases mutants \
        mutants-dry clean

help:
	@echo "make check-tools      look for the tools on PATH"
	@echo "make lint             Verilator -Wall and slang on every build"
	@echo "make test             model tests, unit and top-level tests (simulator)"
	@echo "make test-verilator   unit and top-level tests in Verilator"
	@echo "make accept           acceptance and corner folders alone"
	@echo "make accept-ml        near-ML and certification cases against exhaustive ML"
	@echo "make sizing           pattern budget of each code against loss of coding gain"
	@echo "make elab             structural read of the design"
	@echo "make coverage         line, branch and cover point coverage (Verilator)"
	@echo "make formal           formal proofs"
	@echo "make synth [TOP=m]    synthesis at 600 MHz, slow corner"
	@echo "make layout           layout of the synthesized design at both corners"
	@echo "make pnr              synthesis, layout, equivalence and netlist test"
	@echo "make equiv            equivalence of the netlist and the RTL"
	@echo "make gate-test        netlist tests in the simulator, from X"
	@echo "make cases            regenerate the top-level cases from the model"
	@echo "make mutants          run the mutant table"

check-tools:
	@failed=0; \
	for tool in $(TOOL_COMMANDS) verilator verilator_coverage slang python3 timeout; do \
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
LINT_BUILDS := hdo_top:$(DECODER_LIST):rtl hdo_grand_top:$(GRAND_LIST):rtl \
               hdo_comb_top:$(COMB_LIST):rtl
ifneq ($(wildcard $(TB_LIST)),)
LINT_BUILDS += $(TB_TOP):$(TB_LIST):tb
endif
ifneq ($(wildcard $(GRAND_TB_LIST)),)
LINT_BUILDS += $(GRAND_TB_TOP):$(GRAND_TB_LIST):tb
endif
ifneq ($(wildcard $(COMB_TB_LIST)),)
LINT_BUILDS += $(COMB_TB_TOP):$(COMB_TB_LIST):tb
endif
ifneq ($(wildcard $(CHAIN_TB_LIST)),)
LINT_BUILDS += $(CHAIN_TB_TOP):$(CHAIN_TB_LIST):tb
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

ELAB_BUILDS := hdo_top:$(DECODER_LIST) hdo_grand_top:$(GRAND_LIST) hdo_comb_top:$(COMB_LIST)

elab:
	@rm -rf $(ELAB_DIR)
	@failed=0; \
	for build in $(ELAB_BUILDS); do \
	  IFS=: read -r top list <<< "$$build"; \
	  dir=$(ELAB_DIR)/$$top; mkdir -p $$dir; \
	  echo "elab $$top"; \
	  rc=0; \
	  $(call elab_run,$$dir/record.json,$$top,$$list) \
	    > $$dir/stdout.log 2> $$dir/stderr.log || rc=$$?; \
	  $(ELAB_CHECK) --record $$dir/record.json --exit-code $$rc \
	    --log $$dir/stdout.log --log $$dir/stderr.log || failed=1; \
	done; \
	exit $$failed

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

accept:
	@rm -rf $(BUILD)/accept
	@$(MAKE) --no-print-directory -j$(JOBS) TEST_SIM=simulator RESULTS=$(BUILD)/accept \
	  UNITS= CASES="$(ACCEPT_CASES)" WITH_MODEL=0 test-run
	@python3 dv/run/results.py --known $(KNOWN_LIST) --units "" --cases "$(ACCEPT_CASES)" \
	  --case-dir $(CASE_DIR) --dir $(BUILD)/accept

TEST_RESULTS := $(foreach unit,$(UNITS),$(RESULTS)/unit/$(unit).rc) \
                $(foreach case,$(CASES),$(RESULTS)/top/$(case).rc)
ifeq ($(TEST_SIM)$(WITH_MODEL),simulator1)
TEST_RESULTS += $(RESULTS)/model/pytest.rc
endif

test-run: $(TEST_RESULTS)

# The ORBGRAND cases take their own rule by name, so a case never falls to the
# decoder's pattern rule when that rule's testbench is already built
GRAND_RESULTS := $(foreach case,$(filter grand/%,$(CASES)),$(RESULTS)/top/$(case).rc)
COMB_RESULTS  := $(foreach case,$(filter comb/%,$(CASES)),$(RESULTS)/top/$(case).rc)
CHAIN_RESULTS := $(foreach case,$(filter comb_chain/%,$(CASES)),$(RESULTS)/top/$(case).rc)

# Compile one testbench without running it: TB=<unit> or TB=top
sim-build:
	@$(if $(filter top,$(TB)),$(call sim_compile,$(TB_LIST),$(TB_TOP)),$(if $(filter grand,$(TB)),$(call sim_compile,$(GRAND_TB_LIST),$(GRAND_TB_TOP)),$(if $(filter comb,$(TB)),$(call sim_compile,$(COMB_TB_LIST),$(COMB_TB_TOP)),$(if $(filter chain,$(TB)),$(call sim_compile,$(CHAIN_TB_LIST),$(CHAIN_TB_TOP)),$(call sim_compile,$(UNIT_DIR)/$(TB)/tb.f,tb_$(TB))))))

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

$(GRAND_RESULTS): $(RESULTS)/top/grand/%.rc:
	@mkdir -p $(@D)
	@echo "test top/grand/$*"
	@if [ ! -f $(GRAND_TB_LIST) ]; then \
	  echo "$(GRAND_TB_LIST) not found" > $(@:.rc=.log); echo 2 > $@; \
	else \
	  $(call run_logged,$@,$(call sim_run,$(GRAND_TB_LIST),$(GRAND_TB_TOP),hdo_grand_top,$(call case_args,grand/$*))); \
	fi

$(COMB_RESULTS): $(RESULTS)/top/comb/%.rc:
	@mkdir -p $(@D)
	@echo "test top/comb/$*"
	@if [ ! -f $(COMB_TB_LIST) ]; then \
	  echo "$(COMB_TB_LIST) not found" > $(@:.rc=.log); echo 2 > $@; \
	else \
	  $(call run_logged,$@,$(call sim_run,$(COMB_TB_LIST),$(COMB_TB_TOP),hdo_comb_top,$(call case_args,comb/$*))); \
	fi

$(CHAIN_RESULTS): $(RESULTS)/top/comb_chain/%.rc:
	@mkdir -p $(@D)
	@echo "test top/comb_chain/$*"
	@if [ ! -f $(CHAIN_TB_LIST) ]; then \
	  echo "$(CHAIN_TB_LIST) not found" > $(@:.rc=.log); echo 2 > $@; \
	else \
	  $(call run_logged,$@,$(call sim_run,$(CHAIN_TB_LIST),$(CHAIN_TB_TOP),tb_comb_chain_dut,$(call case_args,comb_chain/$*))); \
	fi

else ifeq ($(TEST_SIM),verilator)

# One binary for each testbench, built once and run for every case
VERILATOR_BUILD    := verilator --binary --timing --assert -Wno-fatal \
  --x-assign unique --x-initial unique
VERILATOR_JOBS     ?= 1
VERILATOR_COVERAGE ?=
VERILATOR_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)
BIN_DIR            := $(RESULTS)/bin

tb_list = $(if $(filter $(TB_TOP),$(1)),$(TB_LIST),$(if $(filter $(GRAND_TB_TOP),$(1)),$(GRAND_TB_LIST),$(if $(filter $(COMB_TB_TOP),$(1)),$(COMB_TB_LIST),$(if $(filter $(CHAIN_TB_TOP),$(1)),$(CHAIN_TB_LIST),$(UNIT_DIR)/$(patsubst tb_%,%,$(1))/tb.f))))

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
    $(call run_logged,$(1),$(BIN_DIR)/$(2)/V$(2) $(VERILATOR_RUN_ARGS) \
      $(if $(VERILATOR_COVERAGE),+verilator+coverage+file+$(1:.rc=.dat)) $(3)); \
  fi

$(RESULTS)/unit/%.rc: $(BIN_DIR)/tb_%.rc
	@mkdir -p $(@D)
	@echo "test unit/$*"
	@$(call run_binary,$@,tb_$*,)

$(RESULTS)/top/%.rc: $(BIN_DIR)/$(TB_TOP).rc
	@mkdir -p $(@D)
	@echo "test top/$*"
	@$(call run_binary,$@,$(TB_TOP),$(call case_args,$*))

$(GRAND_RESULTS): $(RESULTS)/top/grand/%.rc: $(BIN_DIR)/$(GRAND_TB_TOP).rc
	@mkdir -p $(@D)
	@echo "test top/grand/$*"
	@$(call run_binary,$@,$(GRAND_TB_TOP),$(call case_args,grand/$*))

$(COMB_RESULTS): $(RESULTS)/top/comb/%.rc: $(BIN_DIR)/$(COMB_TB_TOP).rc
	@mkdir -p $(@D)
	@echo "test top/comb/$*"
	@$(call run_binary,$@,$(COMB_TB_TOP),$(call case_args,comb/$*))

$(CHAIN_RESULTS): $(RESULTS)/top/comb_chain/%.rc: $(BIN_DIR)/$(CHAIN_TB_TOP).rc
	@mkdir -p $(@D)
	@echo "test top/comb_chain/$*"
	@$(call run_binary,$@,$(CHAIN_TB_TOP),$(call case_args,comb_chain/$*))

endif

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
# Every unit and top-level test runs in Verilator with line, branch and user
# coverage. Each block is counted from its own tests and on its own files, so
# the testbench and the checkers add none, while the checkers' cover points are
# reported. The leaf modules that the ORBGRAND block shares with the decoder
# are counted with the decoder only. The search unit testbench is left out,
# because its build with coverage takes far longer than the whole CI budget.
COV_DIR              := $(BUILD)/coverage
COV_FLAGS            := --coverage-line --coverage-user
COV_EXCLUSIONS       := dv/cover/exclusions.tsv
GRAND_COV_EXCLUSIONS := dv/cover/grand_exclusions.tsv
COV_TARGET           ?= 90
COMB_COV_EXCLUSIONS  := dv/cover/comb_exclusions.tsv
COV_UNITS            := $(filter-out grand_% comb_%,$(UNITS))
COV_CASES            := $(filter-out grand/% comb/% comb_chain/%,$(CASES))
GRAND_COV_UNITS      := $(filter-out grand_search,$(filter grand_%,$(UNITS)))
GRAND_COV_CASES      := $(filter grand/%,$(CASES))
COMB_COV_UNITS       := $(filter comb_%,$(UNITS))
COMB_COV_CASES       := $(filter comb/%,$(CASES))

# The search enumerator lands in a few very large evaluation functions, on
# which the C++ compiler had not finished after 25 minutes. Split into smaller
# functions, the testbench builds in a few minutes and runs about as fast.
GRAND_COV_FLAGS      := $(COV_FLAGS) --output-split-cfuncs 2000

#   $(call cov_databases,RESULTS,UNITS,CASES)
cov_databases = $(foreach unit,$(2),$(1)/unit/$(unit).dat) \
                $(foreach case,$(3),$(1)/top/$(case).dat)

# Merge, annotate and count the databases of one block that were written
#   $(call cov_block,NAME,OUT_DIR,DATABASES,COUNT_ARGS)
cov_block = echo "coverage of $(1)"; \
  databases=$$(for database in $(3); do \
    if [ -f $$database ]; then echo $$database; fi; \
  done | sort); \
  if [ -z "$$databases" ]; then \
    echo "coverage: no coverage database written for $(1)"; rc=1; \
  else \
    mkdir -p $(2); \
    verilator_coverage --write $(2)/merged.dat $$databases; \
    verilator_coverage --annotate $(2)/annotated --annotate-min 1 \
      $(2)/merged.dat > $(2)/annotate.log; \
    python3 dv/run/coverage.py --dat $(2)/merged.dat $(4) --target $(COV_TARGET) \
      --uncovered $(2)/uncovered.txt | tee $(2)/summary.txt || rc=1; \
  fi

# The ORBGRAND block and the combining buffer run in folders of their own,
# because where the decoder's testbench binary exists make runs their cases on
# it. The system cases of the combining buffer are not counted.
coverage:
	@rm -rf $(COV_DIR)
	@$(MAKE) --no-print-directory -j$(JOBS) TEST_SIM=verilator RESULTS=$(COV_DIR) \
	  VERILATOR_COVERAGE="$(COV_FLAGS)" UNITS="$(COV_UNITS)" CASES="$(COV_CASES)" test-run
	@$(MAKE) --no-print-directory -j$(JOBS) TEST_SIM=verilator RESULTS=$(COV_DIR)/grand \
	  VERILATOR_COVERAGE="$(GRAND_COV_FLAGS)" UNITS="$(GRAND_COV_UNITS)" \
	  CASES="$(GRAND_COV_CASES)" test-run
	@$(MAKE) --no-print-directory -j$(JOBS) TEST_SIM=verilator RESULTS=$(COV_DIR)/comb \
	  VERILATOR_COVERAGE="$(COV_FLAGS)" UNITS="$(COMB_COV_UNITS)" CASES="$(COMB_COV_CASES)" test-run
	@rc=0; \
	python3 dv/run/results.py --known $(KNOWN_LIST) --units "$(COV_UNITS)" --cases "$(COV_CASES)" \
	  --case-dir $(CASE_DIR) --dir $(COV_DIR) || rc=1; \
	python3 dv/run/results.py --known $(KNOWN_LIST) --units "$(GRAND_COV_UNITS)" \
	  --cases "$(GRAND_COV_CASES)" --case-dir $(CASE_DIR) --dir $(COV_DIR)/grand || rc=1; \
	python3 dv/run/results.py --known $(KNOWN_LIST) --units "$(COMB_COV_UNITS)" \
	  --cases "$(COMB_COV_CASES)" --case-dir $(CASE_DIR) --dir $(COV_DIR)/comb || rc=1; \
	$(call cov_block,hdo_top,$(COV_DIR), \
	  $(call cov_databases,$(COV_DIR),$(COV_UNITS),$(COV_CASES)), \
	  --list $(DECODER_LIST) --exclusions $(COV_EXCLUSIONS)); \
	$(call cov_block,hdo_grand_top,$(COV_DIR)/grand, \
	  $(call cov_databases,$(COV_DIR)/grand,$(GRAND_COV_UNITS),$(GRAND_COV_CASES)), \
	  --list $(GRAND_LIST) --skip-list $(DECODER_LIST) --exclusions $(GRAND_COV_EXCLUSIONS)); \
	$(call cov_block,hdo_comb_top,$(COV_DIR)/comb, \
	  $(call cov_databases,$(COV_DIR)/comb,$(COMB_COV_UNITS),$(COMB_COV_CASES)), \
	  --list $(COMB_LIST) --skip-list $(DECODER_LIST) --exclusions $(COMB_COV_EXCLUSIONS)); \
	exit $$rc

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------
FORMAL_DIR     := $(BUILD)/formal
FORMAL_SRC     ?= formal
FORMAL_TIMEOUT ?= 1800
FORMAL_JOBS    := $(sort $(wildcard $(FORMAL_SRC)/*/*.sby))

# Every task of every proof file runs as a process of its own, JOBS at a time,
# each within FORMAL_TIMEOUT seconds, and formal.py reports every task, so a
# task cut off by the limit has no verdict and fails. Each task names its own
# work folder, because tasks of one file under a common prefix share one
# status database, which breaks when two of them write it at once.
#   formal_task JOB [TASK]
formal_task = job=$$1; task=$${2:-}; name=$$(basename $$(dirname $$job)); \
  label=$$name$${task:+_$$task}; log=$(abspath $(FORMAL_DIR))/$$label.log; \
  echo "formal $$label"; rc=0; \
  (cd $$(dirname $$job) && timeout --kill-after=10 $(FORMAL_TIMEOUT) \
    sby -f -j 1 -d $(abspath $(FORMAL_DIR))/$$label $$(basename $$job) $$task) \
    > $$log 2>&1 || rc=$$?; \
  if [ $$rc = 124 ] || [ $$rc = 137 ]; then \
    echo "formal $$label: cut off after $(FORMAL_TIMEOUT) s, see $$log"; \
  fi

formal:
	@rm -rf $(FORMAL_DIR)
	@mkdir -p $(FORMAL_DIR)
	@if [ -z "$(FORMAL_JOBS)" ]; then echo "formal: no proof found"; exit 1; fi
	@python3 dv/run/formal.py --list $(FORMAL_JOBS) | \
	  xargs -P $(JOBS) -L 1 bash -c '$(formal_task)' formal_task
	@python3 dv/run/formal.py --dir $(FORMAL_DIR) $(FORMAL_JOBS) | tee $(FORMAL_DIR)/summary.txt

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
SYN_DIR := $(BUILD)/synth/$(TOP)

# A block with constraints of its own (syn/<top>.sdc) uses them, and a unit
# run takes those of hdo_top
SYN_TOP_SDC := $(or $(wildcard syn/$(TOP).sdc),$(SYN_SDC))

# Units that synthesis keeps as modules of their own, each built in place with
# the timing of the whole block. The equivalence proof takes them one at a
# time, because the constant tables of the search enumerator make a reference
# of the whole block too large for one proof.
SYN_KEEP_hdo_grand_top := hdo_grand_search_enum
SYN_KEEP := $(SYN_KEEP_$(TOP))

# The ORBGRAND block is built at high effort, because at the default effort
# its ideal-clock slack swings below zero with small changes of the text.
SYN_EFFORT_hdo_grand_top := high
SYN_EFFORT := $(SYN_EFFORT_$(TOP))

synth:
	@if [ -z "$${FLOW_HOME:-}" ]; then \
	  echo "synth: FLOW_HOME must name the flow folder of OpenROAD-flow-scripts"; exit 1; \
	fi
	@rm -rf $(SYN_DIR)
	@mkdir -p $(SYN_DIR)
	@rc=0; \
	HDO_SYN_TOP=$(TOP) \
	HDO_SYN_FILE_LIST=$(RTL_LIST) \
	HDO_SYN_SDC=$(SYN_TOP_SDC) \
	HDO_SYN_OUT=$(SYN_DIR) \
	HDO_SYN_CELL_LIBS="$(SYN_CELL_LIBS)" \
	HDO_SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)" \
	HDO_SYN_DONT_USE="$(SYN_DONT_USE)" \
	HDO_SYN_DEFINES="$(SYN_DEFINES)" \
	HDO_SYN_RESET=$(SYN_RESET) \
	HDO_SYN_THREADS=$(SYN_THREADS) \
	HDO_SYN_KEEP="$(SYN_KEEP)" \
	HDO_SYN_EFFORT="$(SYN_EFFORT)" \
	HDO_SYN_STAGES=$(SYN_DIR)/stages \
	$(call syn_run,$(SYN_DIR)/record.json) > $(SYN_DIR)/synth.log 2>&1 || rc=$$?; \
	$(SYN_SUMMARY) --dir $(SYN_DIR) --record $(SYN_DIR)/record.json --exit-code $$rc

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# The stock flow lays out the netlist of make synth from the block's own
# config and synthesis constraints, and the report gives the verdict of each
# check.
LAYOUT_CONFIG_hdo_top       := pnr/config.mk
LAYOUT_CONFIG_hdo_grand_top := pnr/grand/config.mk
LAYOUT_CONFIG_hdo_comb_top  := pnr/comb/config.mk

LAYOUT_CONFIG  := $(LAYOUT_CONFIG_$(TOP))
LAYOUT_DIR     := $(BUILD)/pnr/$(TOP)
LAYOUT_NETLIST := $(BUILD)/synth/$(TOP)/$(TOP).v
LAYOUT_FLOW    := $(LAYOUT_DIR)/reports/asap7/$(TOP)/base
NUM_CORES      ?= 4

# Blocks that make pnr takes, in order
PNR_TOPS       ?= hdo_top hdo_grand_top hdo_comb_top

layout:
	@if [ -z "$${FLOW_HOME:-}" ]; then \
	  echo "layout: FLOW_HOME must name the flow folder of OpenROAD-flow-scripts"; exit 1; \
	fi
	@if [ -z "$(LAYOUT_CONFIG)" ]; then \
	  echo "layout: no layout config for TOP=$(TOP)"; exit 1; \
	fi
	@if [ ! -f $(LAYOUT_NETLIST) ]; then \
	  echo "layout: $(LAYOUT_NETLIST) not found, run make synth first"; exit 1; \
	fi
	@rm -rf $(LAYOUT_DIR)
	@mkdir -p $(LAYOUT_DIR)
	@echo "layout: flow log in $(LAYOUT_DIR)/flow.log"
	@rc=0; \
	$(call layout_run,$(LAYOUT_CONFIG),$(LAYOUT_DIR),$(LAYOUT_NETLIST),$(NUM_CORES)) \
	  > $(LAYOUT_DIR)/flow.log 2>&1 || rc=$$?; \
	if [ $$rc != 0 ]; then tail -n 20 $(LAYOUT_DIR)/flow.log; fi; \
	echo $$rc > $(LAYOUT_DIR)/flow.rc
	@$(MAKE) --no-print-directory layout-report

layout-report:
	@python3 pnr/report.py --design $(TOP) --reports $(LAYOUT_FLOW) \
	  --flow-exit $$(cat $(LAYOUT_DIR)/flow.rc 2> /dev/null || echo missing) \
	  | tee $(LAYOUT_DIR)/summary.txt

# Every step of every block runs, so one failure still leaves the figures of
# the others
pnr:
	@failed=""; \
	for top in $(PNR_TOPS); do \
	  for target in synth layout equiv gate-test; do \
	    echo "pnr: $$top $$target"; \
	    $(MAKE) --no-print-directory TOP=$$top $$target || failed="$$failed $$top/$$target"; \
	  done; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: FAIL:$$failed"; exit 1; fi; \
	echo "pnr: PASS"

# -----------------------------------------------------------------------------
# Netlist checks
# -----------------------------------------------------------------------------
# The proof takes the routed netlist of make layout, guided by the stages of
# the synthesis it was laid out from. A block with units kept apart is proved
# as a chain. Each kept unit is synthesized alone, with stages, and proved
# against its RTL, and its netlist in the block is proved against that one,
# register by register. The block with the kept units boxed is proved against
# its RTL, and the routed netlist against the synthesized one, register by
# register. The tests take the synthesized netlist.
NETLIST_DIR      := $(BUILD)/synth/$(TOP)
EQUIV_DIR        := $(BUILD)/equiv/$(TOP)
EQUIV_NETLIST    ?= $(LAYOUT_DIR)/results/asap7/$(TOP)/base/6_final.v
EQUIV_STAGES     ?= $(NETLIST_DIR)/stages
EQUIV_SYNTH      ?= $(NETLIST_DIR)/$(TOP).v
EQUIV_TIMEOUT    ?= 3600
GATE_DIR         := $(BUILD)/gate/$(TOP)
GATE_NETLIST     ?= $(NETLIST_DIR)/$(TOP).v
GATE_CELL_MODELS := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v))

# File list, reset testbench, case testbench and case of each block
GATE_RUN_hdo_top       := dv/gate/gate.f tb_gate_reset tb_gate golay_bgwg
GATE_RUN_hdo_grand_top := dv/gate/grand_gate.f tb_grand_gate_reset tb_grand_gate \
                          grand/directed_codes
GATE_RUN_hdo_comb_top  := dv/gate/comb_gate.f tb_comb_gate_reset tb_comb_gate comb/exact_0
GATE_LIST        := $(word 1,$(GATE_RUN_$(TOP)))
GATE_CASE        ?= $(word 4,$(GATE_RUN_$(TOP)))

# Netlist of a unit synthesized alone for the proof
unit_netlist_dir = $(EQUIV_DIR)/$(1)/synth/$(1)
unit_netlist     = $(call unit_netlist_dir,$(1))/$(1).v

# Layout adds cells with no logic, which the proof leaves out
PHYSICAL_CELLS := TAPCELL_ASAP7_75t_R FILLERxp5_ASAP7_75t_R FILLER_ASAP7_75t_R \
                  DECAPx1_ASAP7_75t_R DECAPx2_ASAP7_75t_R DECAPx4_ASAP7_75t_R \
                  DECAPx6_ASAP7_75t_R DECAPx10_ASAP7_75t_R

equiv:
	@if [ -z "$${FLOW_HOME:-}" ]; then \
	  echo "equiv: FAIL: FLOW_HOME must name the flow folder of OpenROAD-flow-scripts"; exit 1; \
	fi
	@rm -rf $(EQUIV_DIR)
	@mkdir -p $(EQUIV_DIR)
	@for input in $(EQUIV_NETLIST) $(EQUIV_STAGES); do \
	  if [ ! -e $$input ]; then echo "equiv: FAIL: $$input not found, run make synth and make layout first"; exit 1; fi; \
	done
ifeq ($(SYN_KEEP),)
	@$(call eq_run,$(EQUIV_DIR),$(TOP),$(RTL_LIST),$(SYN_DEFINES),$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS), \
	  $(EQUIV_NETLIST),$(EQUIV_STAGES),$(PHYSICAL_CELLS),$(EQUIV_TIMEOUT))
else
	@if [ ! -e $(EQUIV_SYNTH) ]; then echo "equiv: FAIL: $(EQUIV_SYNTH) not found, run make synth first"; exit 1; fi
	@$(foreach unit,$(SYN_KEEP), \
	  mkdir -p $(EQUIV_DIR)/$(unit); \
	  $(MAKE) --no-print-directory synth TOP=$(unit) BUILD=$(EQUIV_DIR)/$(unit) \
	    > $(EQUIV_DIR)/$(unit)/synth.log 2>&1 \
	    || { echo "equiv $(unit): FAIL: synthesis of the unit alone, see $(EQUIV_DIR)/$(unit)/synth.log"; exit 1; };)
	@failed=0; \
	$(foreach unit,$(SYN_KEEP), \
	  $(call eq_run,$(EQUIV_DIR)/$(unit)/rtl,$(unit),$(RTL_LIST),$(SYN_DEFINES), \
	    $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS),$(call unit_netlist,$(unit)),$(call unit_netlist_dir,$(unit))/stages, \
	    ,$(EQUIV_TIMEOUT)) || failed=1; \
	  $(call eq_net_run,$(EQUIV_DIR)/$(unit)/in_block,$(unit),$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS), \
	    $(call unit_netlist,$(unit)),$(EQUIV_SYNTH),,$(EQUIV_TIMEOUT),equiv $(unit) in the block against alone) \
	    || failed=1;) \
	$(call eq_run,$(EQUIV_DIR)/block,$(TOP),$(RTL_LIST),$(SYN_DEFINES),$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS), \
	  $(EQUIV_SYNTH),$(EQUIV_STAGES),,$(EQUIV_TIMEOUT),$(SYN_KEEP)) || failed=1; \
	$(call eq_net_run,$(EQUIV_DIR)/routed,$(TOP),$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS), \
	  $(EQUIV_SYNTH),$(EQUIV_NETLIST),$(PHYSICAL_CELLS),$(EQUIV_TIMEOUT),equiv $(TOP) routed against synthesized) \
	  || failed=1; \
	if [ $$failed = 0 ]; then echo "equiv $(TOP): PASS (every part of the chain)"; \
	else echo "equiv $(TOP): FAIL"; fi; \
	exit $$failed
endif

# The reset test and one case, each ending in its own verdict line
gate-test:
	@rm -rf $(GATE_DIR)
	@mkdir -p $(GATE_DIR)
	@if [ -z "$(GATE_LIST)" ]; then \
	  echo "gate-test: FAIL: no netlist tests for TOP=$(TOP)"; exit 1; \
	fi
	@if [ ! -f $(GATE_NETLIST) ]; then \
	  echo "gate-test: FAIL: $(GATE_NETLIST) not found, run make synth first"; exit 1; \
	fi
	@if [ -z "$(GATE_CELL_MODELS)" ]; then \
	  echo "gate-test: FAIL: no ASAP7 cell models under FLOW_HOME"; exit 1; \
	fi
	@failed=0; \
	for run in reset:$(word 2,$(GATE_RUN_$(TOP))):: \
	           case:$(word 3,$(GATE_RUN_$(TOP))):+case=$(CASE_DIR)/$(GATE_CASE):$(GATE_CASE); do \
	  IFS=: read -r name top args case <<< "$$run"; \
	  log=$(GATE_DIR)/$$name.log; \
	  rc=0; \
	  timeout --kill-after=10 $(TEST_TIMEOUT) \
	    $(call gate_sim_run,$(GATE_LIST),$(GATE_NETLIST),$$top,$(GATE_CELL_MODELS),$$args) \
	    > $$log 2>&1 || rc=$$?; \
	  verdict=$$(grep -E '^GATE (RESET|CASE [^ ]+) (PASS|FAIL)' $$log | tail -n 1 || true); \
	  if [ $$rc = 0 ] && [[ "$$verdict" == *" PASS"* ]]; then \
	    echo "gate-test $$name$${case:+ $$case}: PASS, $$verdict"; \
	  else \
	    echo "gate-test $$name$${case:+ $$case}: FAIL, exit code $$rc, $${verdict:-no verdict line}, see $$log"; \
	    grep -m 5 '^ERROR' $$log || true; \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed

# -----------------------------------------------------------------------------
# Generated cases and mutants
# -----------------------------------------------------------------------------

# -----------------------------------------------------------------------------
# Near-ML acceptance and pattern sizing
# -----------------------------------------------------------------------------
# The ml_* and cert_* folders are ordinary cases that make test also runs.
# accept-ml runs them alone, with no known-failure list, because every one
# must pass for the counts against exhaustive ML to stand.
ML_ACCEPT_CASES := $(filter ml_% cert_%,$(ALL_CASES))
ML_ACCEPT_DIR   := $(BUILD)/accept-ml
SIZING_DIR      := $(BUILD)/sizing

accept-ml:
	@rm -rf $(ML_ACCEPT_DIR)
	@$(MAKE) --no-print-directory -j$(JOBS) TEST_SIM=simulator WITH_MODEL=0 UNITS= \
	  CASES="$(ML_ACCEPT_CASES)" RESULTS=$(ML_ACCEPT_DIR) test-run
	@python3 dv/run/results.py --known /dev/null --dir $(ML_ACCEPT_DIR) \
	  --units "" --cases "$(ML_ACCEPT_CASES)" --case-dir $(CASE_DIR)
	@python3 -m dv.model.gen_ml --report | tee $(ML_ACCEPT_DIR)/report.txt

sizing:
	@mkdir -p $(SIZING_DIR)
	@python3 -m dv.model.sizing --processes $(JOBS) --out $(SIZING_DIR)/report.txt \
	  > $(SIZING_DIR)/sizing.log 2>&1 || { cat $(SIZING_DIR)/sizing.log; exit 1; }
	@tail -n 1 $(SIZING_DIR)/report.txt

cases:
	$(GEN_CASES)

# One table for each block, each drawn over its own units
mutants:
	@failed=0; \
	dv/mutants/run.sh dv/mutants/table.tsv $(BUILD)/mutants --jobs $(JOBS) || failed=1; \
	dv/mutants/run.sh dv/mutants/grand_table.tsv $(BUILD)/mutants-grand --jobs $(JOBS) || failed=1; \
	dv/mutants/run.sh dv/mutants/comb_table.tsv $(BUILD)/mutants-comb --jobs $(JOBS) || failed=1; \
	exit $$failed

# Draws from the present design into the build folder, for a look at the draw
mutants-dry:
	@rm -rf $(BUILD)/mutants-dry
	@mkdir -p $(BUILD)/mutants-dry
	python3 dv/mutants/draw.py --list $(RTL_LIST) \
	  --table $(BUILD)/mutants-dry/table.tsv --dry-run
	dv/mutants/run.sh $(BUILD)/mutants-dry/table.tsv $(BUILD)/mutants-dry --dry-run --jobs $(JOBS)

clean:
	rm -rf $(BUILD)
