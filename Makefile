# ============================================================================
# Makefile : lint, tests, models, mutants, synthesis and layout
# ============================================================================

include tools/tools.mk
include formal/formal.mk

export HN_ROOT ?= $(CURDIR)

TOP       := hn_nvme_fe
RTL_F     := $(HN_ROOT)/rtl/hn.f
BUILD     ?= $(HN_ROOT)/build
NPROC     := $(shell nproc)
SMALL     := -GNUM_VF=15 -GVQ_FLEX=128 -GVI_FLEX=128 -GNUM_TAGS=256
TESTS     ?=
TEST_JOBS ?= $(NPROC)

include dv/coverage/coverage.mk

VERILATOR_LINT := verilator --lint-only -Wall -f $(RTL_F) --top-module $(TOP)
SLANG_LINT     := slang -f $(RTL_F) --top $(TOP) -q

# Verilator runs the same test list so that coverage can be taken later
VERILATOR_RUN := verilator --binary --timing --assert -Wno-fatal --timescale 1ns/1ps \
                 -j 2 -f {filelist} --top-module {top} -Mdir obj -o sim \
                 && ./obj/sim +verilator+seed+{seed} {plusargs}
VERILATOR_RUN_RANDOM := verilator --binary --timing --assert -Wno-fatal --timescale 1ns/1ps \
                 --x-initial unique -j 2 -f {filelist} --top-module {top} -Mdir obj -o sim \
                 && ./obj/sim +verilator+seed+{seed} +verilator+rand+reset+2 {plusargs}

.PHONY: all ci tools-check lint lint-large lint-small elab test test-verilator model \
        mutants mutants-ci synth pnr clean

all: lint elab test

ci:
	bash .ci/run

REQUIRED_TOOLS := python3 shuf verilator verilator_coverage slang sby yosys $(HN_TEAM_TOOLS)

tools-check:
	@missing=""; for tool in $(REQUIRED_TOOLS); do \
	  command -v $$tool > /dev/null || missing="$$missing $$tool"; done; \
	if [ -n "$$missing" ]; then echo "missing tools:$$missing"; exit 1; fi; \
	echo "tools present: $(REQUIRED_TOOLS)"

# ============================================================================
# Lint
# ============================================================================

lint: lint-large lint-small

lint-large:
	$(VERILATOR_LINT)
	$(SLANG_LINT)

lint-small:
	$(VERILATOR_LINT) $(SMALL)
	$(SLANG_LINT) $(SMALL)

# ============================================================================
# Structural check in synthesis
# ============================================================================

elab:
	$(HN_ELAB) $(TOP) $(BUILD)/elab/large
	$(HN_ELAB) $(TOP) $(BUILD)/elab/small $(SMALL)

# ============================================================================
# Tests
# ============================================================================

test:
	python3 dv/run_tests.py --sim '$(HN_SIM_RUN)' --sim-random '$(HN_SIM_RUN_RANDOM)' \
	  --sim-cached '$(HN_SIM_RUN_CACHED)' --build-dir $(BUILD)/test \
	  --jobs $(TEST_JOBS) --tests '$(TESTS)'

test-verilator:
	python3 dv/run_tests.py --sim '$(VERILATOR_RUN)' --sim-random '$(VERILATOR_RUN_RANDOM)' \
	  --build-dir $(BUILD)/test-verilator \
	  --jobs $(TEST_JOBS) --tests '$(TESTS)'

# ============================================================================
# Protocol models
# ============================================================================

# Each model must finish within five minutes; a longer one is to be cut down
MODEL_LIMIT := 300

model:
	@command -v rumur >/dev/null || apt-get install -y rumur
	@mkdir -p $(BUILD)/model
	@set -e; models="$(wildcard model/*.m)"; \
	if [ -z "$$models" ]; then echo "model: no Murphi model under model/"; exit 1; fi; \
	for m in $$models; do \
	  name=$$(basename $$m .m); dir=$(BUILD)/model/$$name; mkdir -p $$dir; \
	  echo "model: $$name"; \
	  rumur --output $$dir/$$name.c $$m; \
	  cc -std=c11 -O2 -mcx16 -o $$dir/$$name $$dir/$$name.c -lpthread; \
	  status=0; timeout $(MODEL_LIMIT) $$dir/$$name > $$dir/run.log 2>&1 || status=$$?; \
	  if [ $$status -eq 124 ]; then \
	    echo "model: $$name FAILED, still running after $(MODEL_LIMIT) s"; exit 1; fi; \
	  if [ $$status -ne 0 ]; then \
	    tail -n 30 $$dir/run.log; echo "model: $$name FAILED"; exit 1; fi; \
	  grep -E "states|rules fired" $$dir/run.log | tail -n 2; \
	  echo "model: $$name passed"; \
	done

# ============================================================================
# Mutants
# ============================================================================

mutants:
	python3 dv/mutants/run.py --sim '$(HN_SIM_RUN)' --build '$(HN_SIM_BUILD)' \
	  --sim-cached '$(HN_SIM_RUN_CACHED)' --out $(BUILD)/mutants

mutants-ci:
	python3 dv/mutants/run.py --sim '$(HN_SIM_RUN)' --build '$(HN_SIM_BUILD)' \
	  --sim-cached '$(HN_SIM_RUN_CACHED)' --out $(BUILD)/mutants --ci-units dv/mutants/ci_units.txt

# ============================================================================
# Synthesis and layout
# ============================================================================

synth:
	$(HN_SYNTH) $(TOP) $(BUILD)/synth/large

# The layout runs on one unit at reduced size, and its unit test runs on
# the routed netlist
PNR_UNIT   ?= hn_power_mgr
PNR_PARAMS ?= -GNUM_FUNC=16
PNR_TEST   ?= dv/unit/power/power.f tb_power_mgr 1

pnr:
	HN_NETLIST_TEST='$(PNR_TEST)' $(HN_PNR) $(BUILD)/pnr/$(PNR_UNIT) $(PNR_UNIT) $(PNR_PARAMS)

clean:
	rm -rf $(BUILD)/elab $(BUILD)/test $(BUILD)/test-verilator $(BUILD)/model \
	  $(BUILD)/mutants $(BUILD)/synth $(BUILD)/pnr $(BUILD)/formal $(BUILD)/cov
