# ============================================================================
# tools.mk : commands of the simulator, synthesis and layout tools
# ============================================================================

TOOLS_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------
# Templates filled in by the test runner: {filelist} {top} {seed} {plusargs}.
# The build-only form tells a compile error from a failing run.

HN_SIM_RUN   := poppy sim -f {filelist} --top {top} --seed {seed} --timescale 1ns/1ps {plusargs}
HN_SIM_BUILD := poppy sim --lint-only -f {filelist} --top {top} --timescale 1ns/1ps

# ----------------------------------------------------------------------------
# Synthesis structural check, synthesis and layout
# ----------------------------------------------------------------------------

HN_ELAB  := bash $(TOOLS_DIR)elab.sh
HN_SYNTH := bash $(TOOLS_DIR)synth.sh
HN_PNR   := bash $(TOOLS_DIR)pnr.sh

# Tools that must be on PATH for the steps above
HN_TEAM_TOOLS := poppy gatesyn laypnr eqcheck
