# ============================================================================
# tools.mk : commands of the simulator, synthesis and layout tools
# ============================================================================

TOOLS_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------
# Templates filled in by the test runner: {filelist} {top} {seed} {plusargs}.
# The build-only form tells a compile error from a failing run. The random
# form starts every variable of the module {state_module} and its instances
# from two-state values drawn from the row's seed. The cached form keeps the
# compiled testbench in the folder {cache} and reuses it when the sources
# and options other than the seed and plusargs are unchanged.
#
# A run ends at its first $error or failed assertion. Without the stop, a
# failing run goes on to the cycle limit of the testbench, printing every
# later failure, which made a killed mutant run up to 30 times longer.
#
# Each run has one simulation thread and one build thread. The extra threads
# of the default cost more processor time than they saved: a compile with a
# short run took half as much without them, and a run from a warm cache 13
# to 20% less, with the same results.

HN_SIM_OPTIONS    := --timescale 1ns/1ps --stop-after-errors 1 --threads 1 --build-threads 1
HN_SIM_RUN        := poppy sim -f {filelist} --top {top} --seed {seed} $(HN_SIM_OPTIONS) {plusargs}
HN_SIM_BUILD      := poppy sim --lint-only -f {filelist} --top {top} --timescale 1ns/1ps
HN_SIM_RUN_RANDOM := poppy sim -f {filelist} --top {top} --seed {seed} $(HN_SIM_OPTIONS) \
                     --two-state=random:{seed} --two-state-module {state_module} {plusargs}
HN_SIM_RUN_CACHED := poppy sim --cache {cache} -f {filelist} --top {top} --seed {seed} \
                     $(HN_SIM_OPTIONS) {plusargs}

# ----------------------------------------------------------------------------
# Netlist simulation
# ----------------------------------------------------------------------------
# Followed by the netlist, then filled in by the test runner like the
# templates above. Cell models without timing, four states from X.

HN_NETLIST_SIM := bash $(abspath $(TOOLS_DIR))/netlist.sh

# ----------------------------------------------------------------------------
# Synthesis structural check, synthesis and layout
# ----------------------------------------------------------------------------

HN_ELAB  := bash $(TOOLS_DIR)elab.sh
HN_SYNTH := bash $(TOOLS_DIR)synth.sh
HN_PNR   := bash $(TOOLS_DIR)pnr.sh
HN_PNR_REPORT := python3 $(TOOLS_DIR)pnr_report.py

# Tools that must be on PATH for the steps above
HN_TEAM_TOOLS := poppy gatesyn laypnr eqcheck
