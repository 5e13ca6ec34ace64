# ============================================================================
# coverage.mk : line, branch and cover-point coverage target
# ============================================================================
# Make turns every failing recipe into its own status 2, so the status of
# the coverage script is also left in $(COV_BUILD)/exit_status: 0 target
# met, 1 coverage could not be measured, 2 a test outside known-fail failed,
# 3 every test ran but the target was missed.

COV_BUILD ?= $(BUILD)/cov
COV_JOBS  ?= $(NPROC)

.PHONY: coverage

coverage:
	python3 dv/coverage/coverage.py --root $(HN_ROOT) --build-dir $(COV_BUILD) \
	  --jobs $(COV_JOBS) --tests '$(TESTS)'
