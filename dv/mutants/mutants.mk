# =============================================================================
# mutants.mk : deliberate test bugs (mutants) applied to copies of the tree
# =============================================================================

MUTANT_UNITS ?=

# The test targets are pattern rules, which make skips for phony targets
.PHONY: mutants

# Every row of the table for the listed units, each on its own copy
mutants:
	bash dv/mutants/run.sh $(MUTANT_UNITS)

# Test targets named in the table, run inside a mutant's copy
mutant-top-%: tb-build-%
	bash dv/scripts/run_tests.sh $(TB_BUILD)/tb_$*/dy_tb_$* dv/mutants/tests_top.list $(TB_BUILD)/mutant_logs_$*

mutant-unit-rdo-%: unit-build-rdo-%
	bash dv/scripts/run_tests.sh $(TB_BUILD)/unit_rdo_$*/dy_unit_rdo_$* dv/unit/rdo/tests.list $(TB_BUILD)/mutant_unit_logs_$*

mutant-unit-pred-%: unit-build-pred-%
	bash dv/scripts/run_tests.sh $(TB_BUILD)/unit_pred_$*/dy_unit_pred_$* dv/unit/pred/tests.list $(TB_BUILD)/mutant_unit_logs_$*
