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
comma     := ,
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
        mutants mutants-ci synth pnr pnr-report netlist-test netlist-reset clean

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

# The verdicts of make test stand for the unchanged design when the sources
# have not changed since
mutants:
	python3 dv/mutants/run.py --sim '$(HN_SIM_RUN)' --build '$(HN_SIM_BUILD)' \
	  --sim-cached '$(HN_SIM_RUN_CACHED)' --out $(BUILD)/mutants \
	  --verdicts $(BUILD)/test/results.tsv

mutants-ci:
	python3 dv/mutants/run.py --sim '$(HN_SIM_RUN)' --build '$(HN_SIM_BUILD)' \
	  --sim-cached '$(HN_SIM_RUN_CACHED)' --out $(BUILD)/mutants --ci-units dv/mutants/ci_units.txt \
	  --verdicts $(BUILD)/test/results.tsv

# ============================================================================
# Synthesis and layout
# ============================================================================

synth:
	$(HN_SYNTH) $(TOP) $(BUILD)/synth/large

# Each unit of syn/units.txt is laid out in its own folder, PNR_JOBS at a
# time with PNR_CORES threads each, and the table of all results follows.
# PNR_UNITS takes a subset.
PNR_UNITS_FILE := $(HN_ROOT)/syn/units.txt
PNR_UNITS      ?= $(shell awk '!/^\#/ && NF == 3 {print $$1}' $(PNR_UNITS_FILE))
PNR_JOBS       ?= 3
PNR_CORES      ?= 3
PNR_REPORT     := $(HN_PNR_REPORT) --units-file $(PNR_UNITS_FILE) --build $(BUILD)/pnr

pnr_field = $(shell awk '$$1 == "$(1)" {print $$$(2)}' $(PNR_UNITS_FILE))

pnr:
	@started=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-unit-,$(PNR_UNITS)) || status=1; \
	echo "pnr: $(words $(PNR_UNITS)) units in $$(( $$(date +%s) - started )) s"; \
	$(PNR_REPORT) $(PNR_UNITS) || status=1; \
	exit $$status

pnr-unit-%:
	@mkdir -p $(BUILD)/pnr
	@echo "pnr: $* started"
	@NUM_CORES=$(PNR_CORES) \
	  HN_NETLIST_TEST='$(subst :, ,$(filter-out -,$(call pnr_field,$*,3)))' \
	  $(HN_PNR) $(BUILD)/pnr/$* $* \
	  $(addprefix -G,$(subst $(comma), ,$(filter-out -,$(call pnr_field,$*,2)))) \
	  > $(BUILD)/pnr/$*.log 2>&1 \
	  && echo "pnr: $* done" || { echo "pnr: $* failed, see $(BUILD)/pnr/$*.log"; exit 1; }

pnr-report:
	@$(PNR_REPORT) $(PNR_UNITS)

# ============================================================================
# Netlist simulation
# ============================================================================
# The whole-design netlist of make synth runs one top-level test and a reset
# from X. Synthesis runs first when the netlist is missing or older than the
# RTL.

NETLIST         ?= $(BUILD)/synth/large/$(TOP).v
NETLIST_TEST    ?= top_pf_vf1
NETLIST_TIMEOUT ?= 10800
NETLIST_RUN      = python3 dv/run_tests.py \
                   --sim '$(HN_NETLIST_SIM) $(abspath $(NETLIST)) {filelist} {top} {seed} {plusargs}' \
                   --build-dir $(BUILD)/netlist --jobs 1 --timeout $(NETLIST_TIMEOUT)

$(BUILD)/synth/large/$(TOP).v: $(wildcard $(HN_ROOT)/rtl/*.sv $(HN_ROOT)/rtl/include/*.svh)
	$(MAKE) synth

netlist-test: $(NETLIST)
	$(NETLIST_RUN) --tests '$(NETLIST_TEST)'

netlist-reset: $(NETLIST)
	$(NETLIST_RUN) --list dv/netlist/tests.txt --tests netlist_reset

clean:
	rm -rf $(BUILD)/elab $(BUILD)/test $(BUILD)/test-verilator $(BUILD)/model \
	  $(BUILD)/mutants $(BUILD)/synth $(BUILD)/pnr $(BUILD)/formal $(BUILD)/cov \
	  $(BUILD)/netlist
