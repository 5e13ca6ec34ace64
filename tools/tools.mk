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
# from two-state values drawn from the row's seed.

HN_SIM_RUN        := poppy sim -f {filelist} --top {top} --seed {seed} --timescale 1ns/1ps {plusargs}
HN_SIM_BUILD      := poppy sim --lint-only -f {filelist} --top {top} --timescale 1ns/1ps
HN_SIM_RUN_RANDOM := poppy sim -f {filelist} --top {top} --seed {seed} --timescale 1ns/1ps \
                     --two-state=random:{seed} --two-state-module {state_module} {plusargs}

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
