# =============================================================================
# tools.mk : simulator, synthesis and layout commands for the Makefile
# =============================================================================

# Commands that make check-tools looks for
TOOL_COMMANDS := poppy gatesyn laypnr eqcheck

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------
SIM_CMD   := poppy sim
SIM_FLAGS := --threads 1 --build-threads 1

# Compile and run one test. The design under test starts from random two-state
# values drawn from SEED, while the testbench keeps four states.
#   $(call sim_run,FILELIST,TOP,DUT_MODULE,EXTRA_ARGS)
sim_run = $(SIM_CMD) $(SIM_FLAGS) -f $(1) --top $(2) --seed $(SEED) \
  --two-state=random:$(SEED) --two-state-module $(3) $(4)

# Four-state run of a netlist from X, with the timing of the cell models off
#   $(call gate_sim_run,FILELIST,NETLIST,TOP,CELL_MODELS,EXTRA_ARGS)
gate_sim_run = $(SIM_CMD) $(SIM_FLAGS) -nospecify -f $(1) $(2) $(addprefix -v ,$(4)) \
  --top $(3) --seed $(SEED) $(5)

# Compile a testbench without running it
#   $(call sim_compile,FILELIST,TOP)
sim_compile = $(SIM_CMD) $(SIM_FLAGS) -f $(1) --top $(2) --lint-only

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
SYN_CMD     := gatesyn
SYN_SCRIPT  := tools/synth.tcl
SYN_SUMMARY := python3 tools/syn_summary.py
ELAB_CHECK  := python3 tools/elab_check.py

# Structural read of the whole design: latches, loops, undriven and multiply
# driven nets are refused.
#   $(call elab_run,RECORD,TOP,FILELIST)
elab_run = $(SYN_CMD) --run-record $(1) lint --top $(2) --rules chip \
  --no-latches -f $(3)

# Synthesis by script, with the settings passed in the environment.
#   $(call syn_run,RECORD)
syn_run = $(SYN_CMD) --run-record $(1) $(SYN_SCRIPT)

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
LAYOUT_EXE := $(shell command -v laypnr)

# Stock flow of OpenROAD-flow-scripts with the layout tool in place of openroad
# and the synthesized netlist in place of its own synthesis.
#   $(call layout_run,CONFIG,WORK_HOME,NETLIST,CORES)
layout_run = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) \
  SYNTH_NETLIST_FILES=$(abspath $(3)) OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(4)

# -----------------------------------------------------------------------------
# Equivalence
# -----------------------------------------------------------------------------
# Reference from the RTL, then the proof of the netlist against it, guided by
# the stages of its synthesis. Only a proof passes. The control rule is off
# because the checker finds no partner for the reset synchronizer's last flop
# and gives no answer with it on.
# Modules named in BOXED are black boxes on both sides, proved apart.
#   $(call eq_run,DIR,TOP,FILELIST,DEFINES,LIBS,NETLIST,STAGES,IGNORED_CELLS,SECONDS,BOXED)
eq_run = python3 tools/equiv_run.py --dir $(1) --top $(2) --file-list $(3) \
  $(addprefix --define ,$(4)) $(addprefix --lib ,$(5)) --netlist $(6) --hints $(7) \
  --clock clk --control-rule off $(addprefix --ignore-cell ,$(8)) --timeout $(9) \
  $(addprefix --blackbox ,$(10)) --threads $(SYN_THREADS) $(EQ_OPTIONS_$(2)) \
  --label "equiv $(2)$(if $(10), with $(strip $(10)) boxed)"

# Proof of a netlist against another of the same cells, register by register
#   $(call eq_net_run,DIR,TOP,LIBS,GOLDEN_NETLIST,NETLIST,IGNORED_CELLS,SECONDS,LABEL)
eq_net_run = python3 tools/equiv_run.py --dir $(1) --top $(2) $(addprefix --lib ,$(3)) \
  --golden-netlist $(4) --netlist $(5) --clock clk --control-rule off \
  $(addprefix --ignore-cell ,$(6)) --timeout $(7) --threads $(SYN_THREADS) --label "$(8)"

# Without the reset the checker finds no relation between the registers of the
# ORBGRAND block and gives no answer, so its proofs start after a reset: the
# block after 2 cycles, the least that the specification allows, and the
# enumerator after 1, since a proof after k cycles holds for every longer
# reset. The reference of the search enumerator, whose constant tables are
# read at many places, is over the checker's default size of 2^27.
EQ_OPTIONS_hdo_grand_top             := --reset rst_n=0 --reset-cycles 2
EQ_OPTIONS_hdo_grand_search_enum     := --max-size 1073741824 --reset rst_n=0 --reset-cycles 1
