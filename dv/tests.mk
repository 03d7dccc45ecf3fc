# =============================================================================
# tests.mk : test targets of the project
# =============================================================================

include dv/model/model.mk
include dv/tb/tests.mk
include dv/mutants/mutants.mk

.PHONY: test check-regs-header
test: check-regs-header model-hevc test-unit test-tb test-tb-selftest

check-regs-header:
	$(PYTHON) sw/check_regs_header.py
