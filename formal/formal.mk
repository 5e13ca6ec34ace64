# ============================================================================
# formal.mk : formal proofs at small sizes
# ============================================================================

# Every run is cut off after FORMAL_LIMIT seconds, which counts as a failure.
# Each proof alone takes about a minute, but the runs share the machine.
FORMAL_LIMIT ?= 600
FORMAL_JOBS  ?= $(shell nproc)
FORMAL_DIR    = $(or $(BUILD),$(CURDIR)/build)/formal
FORMAL_ROOT   = $(or $(HN_ROOT),$(CURDIR))

# Mutant rows proved equivalent, each written with its fault to a renamed
# copy of its module under the build folder before the runs
FORMAL_MUTANTS := M055 M056

FORMAL_RUNS := \
  fifo:prove        fifo:prove_d2     fifo:prove_d3 \
  fifo:prove_bypass fifo:prove_bypass_d2 \
  fifo:cover        fifo:cover_bypass \
  tagq:order_prove  tagq:order_cover \
  tagq:fill_prove   tagq:fill_cover \
  pool:vq_prove     pool:vq_cover \
  pool:vi_prove     pool:vi_cover \
  mux:write_prove   mux:write_cover \
  mux:fence_prove   mux:fence_cover \
  mux:route_prove   mux:route_cover \
  power:prove       power:cover \
  cpl:epoch_bmc     cpl:epoch_cover \
  dm:done_bmc       dm:done_cover \
  sgl_equiv:m055_prove   sgl_equiv:m055_cover \
  sgl_equiv:m056_prove   sgl_equiv:m056_cover \
  sgl_equiv:caller_prove sgl_equiv:caller_cover

.PHONY: formal

formal:
	@command -v sby > /dev/null || { echo "formal: sby not found"; exit 1; }
	status=0; \
	python3 $(FORMAL_ROOT)/formal/mutant_copy.py $(abspath $(FORMAL_DIR))/mutants \
	  $(FORMAL_MUTANTS) || status=1; \
	HN_FORMAL_MUTANTS=$(abspath $(FORMAL_DIR))/mutants \
	  bash $(FORMAL_ROOT)/formal/run_formal.sh $(FORMAL_DIR) $(FORMAL_LIMIT) \
	  $(FORMAL_JOBS) $(FORMAL_RUNS) || status=1; \
	exit $$status
