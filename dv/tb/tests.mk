# =============================================================================
# tests.mk : top-level and unit testbench targets
# =============================================================================

TB_BUILD       := $(BUILD)/tb
TB_JOBS        ?= 4
TB_OPT         ?=
TB_FLAGS        = --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(TB_JOBS) \
                  $(if $(TB_OPT),$(foreach opt,FAST SLOW GLOBAL,-MAKEFLAGS OPT_$(opt)=$(TB_OPT)))
TB_RUN         := bash dv/scripts/run_tests.sh
TB_KNOWN       := dv/tb/known_issues.list
TB_MODEL       := +incdir+dv/model dv/model/dy_model_pkg.sv
TB_DEFINE_8b   :=
TB_DEFINE_10b  := -DDY_VARIANT_10B

UNIT_PRED_SRC  := rtl/pkg/dy_pkg.sv -y rtl/pred -y rtl/common
UNIT_RDO_SRC   := rtl/pkg/dy_pkg.sv rtl/rdo/dy_rdo_pkg.sv -y rtl/rdo -y rtl/common

# The build targets are pattern rules, which make skips for phony targets, so
# only the test targets are declared phony
.PHONY: test-tb test-tb-long test-tb-selftest test-unit test-dct

# -----------------------------------------------------------------------------
# Top-level testbench, one model per variant, tests chosen by plusargs
# -----------------------------------------------------------------------------

tb-build-%:
	mkdir -p $(TB_BUILD)
	$(VERILATOR) $(TB_FLAGS) $(TB_DEFINE_$*) --top-module dy_tb_top \
	  -f rtl/dy_imd_$*.f -f dv/tb/tb.f -Mdir $(TB_BUILD)/tb_$* -o dy_tb_$*

test-tb: $(addprefix test-tb-,$(VARIANTS))

test-tb-%: tb-build-%
	$(TB_RUN) $(TB_BUILD)/tb_$*/dy_tb_$* dv/tb/tests.list $(TB_BUILD)/logs_$* $(TB_KNOWN)

test-tb-long: $(addprefix tb-build-,$(VARIANTS))
	$(TB_RUN) $(TB_BUILD)/tb_8b/dy_tb_8b dv/tb/tests_long.list $(TB_BUILD)/logs_8b $(TB_KNOWN)
	$(TB_RUN) $(TB_BUILD)/tb_10b/dy_tb_10b dv/tb/tests_long.list $(TB_BUILD)/logs_10b $(TB_KNOWN)

test-tb-selftest: $(addprefix test-selftest-,$(VARIANTS))

test-selftest-%: tb-build-%
	$(TB_RUN) $(TB_BUILD)/tb_$*/dy_tb_$* dv/tb/tests_selftest.list $(TB_BUILD)/logs_selftest_$* $(TB_KNOWN)

# -----------------------------------------------------------------------------
# Unit testbenches
# -----------------------------------------------------------------------------

unit-build-pred-%:
	mkdir -p $(TB_BUILD)
	$(VERILATOR) $(TB_FLAGS) $(TB_DEFINE_$*) --top-module dy_unit_pred_tb $(UNIT_PRED_SRC) \
	  $(TB_MODEL) dv/unit/pred/dy_unit_pred_tb.sv -Mdir $(TB_BUILD)/unit_pred_$* -o dy_unit_pred_$*

unit-build-rdo-%:
	mkdir -p $(TB_BUILD)
	$(VERILATOR) $(TB_FLAGS) $(TB_DEFINE_$*) --top-module dy_unit_rdo_tb $(UNIT_RDO_SRC) \
	  $(TB_MODEL) dv/unit/rdo/dy_unit_rdo_tb.sv -Mdir $(TB_BUILD)/unit_rdo_$* -o dy_unit_rdo_$*

test-unit: test-dct $(addprefix test-unit-pred-,$(VARIANTS)) $(addprefix test-unit-rdo-,$(VARIANTS))

test-unit-pred-%: unit-build-pred-%
	$(TB_RUN) $(TB_BUILD)/unit_pred_$*/dy_unit_pred_$* dv/unit/pred/tests.list $(TB_BUILD)/logs_unit_pred_$* $(TB_KNOWN)

test-unit-rdo-%: unit-build-rdo-%
	$(TB_RUN) $(TB_BUILD)/unit_rdo_$*/dy_unit_rdo_$* dv/unit/rdo/tests.list $(TB_BUILD)/logs_unit_rdo_$* $(TB_KNOWN)

test-dct:
	$(PYTHON) dv/unit/rdo/dct_bound.py
