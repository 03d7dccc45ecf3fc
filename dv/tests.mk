# =============================================================================
# tests.mk : test targets of the project
# =============================================================================

include dv/model/model.mk
include dv/tb/tests.mk
include dv/mutants/mutants.mk

.PHONY: test check-regs-header
# The top-level builds take longest, so make starts them first
test: test-tb test-tb-selftest test-unit model-hevc check-regs-header

check-regs-header:
	$(PYTHON) sw/check_regs_header.py
