# =============================================================================
# tests.mk : test targets of the project
# =============================================================================

include dv/model/model.mk
include dv/tb/tests.mk
include dv/mutants/mutants.mk

.PHONY: test
test: model-selftest model-hevc test-unit test-tb test-tb-selftest
