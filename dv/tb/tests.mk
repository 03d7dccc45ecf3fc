# =============================================================================
# tests.mk : top-level and unit testbench targets
# =============================================================================

TB_BUILD       := $(BUILD)/tb
TB_JOBS        ?= 4
TB_OPT         ?=
TB_OPT_FAST    ?= -O1
TB_COVERAGE    ?= 1
TB_GROUPS      ?= 16

# The model's fast-path C++ is compiled at -O1, because gcc 12 at Verilator's
# default -Os spends minutes on some of the large evaluation functions, and
# the build then costs more than the test lists. TB_OPT sets every level.
# Verilator joins the generated files of a top-level bench into TB_GROUPS
# compiler inputs of about equal size for each path, and a file larger than
# that share stays on its own. Each input loads a precompiled header of over
# 100 MB, so a cold build then runs about a third as many compiles. A
# mutant copy recompiles only the inputs that its line changes.
TB_FLAGS        = --binary --timing --assert --coverage-user -Wno-fatal -Wno-lint -Wno-style \
                  --x-assign unique --x-initial unique --output-groups $(TB_GROUPS) \
                  $(if $(TB_COVERAGE),--coverage-line dv/tb/coverage.vlt) \
                  -j $(TB_JOBS) $(if $(TB_OPT),$(foreach opt,FAST SLOW GLOBAL,-MAKEFLAGS OPT_$(opt)=$(TB_OPT)), \
                  -MAKEFLAGS OPT_FAST=$(TB_OPT_FAST))
TB_RUN         := bash dv/scripts/run_tests.sh
TB_KNOWN       := dv/tb/known_issues.list
TB_MODEL       := +incdir+dv/model dv/model/dy_model_pkg.sv
TB_DEFINE_8b   :=
TB_DEFINE_10b  := -DDY_VARIANT_10B

UNIT_PRED_SRC  := rtl/pkg/dy_pkg.sv -y rtl/pred -y rtl/common
UNIT_RDO_SRC   := rtl/pkg/dy_pkg.sv rtl/rdo/dy_rdo_pkg.sv -y rtl/rdo -y rtl/common
UNIT_PRUNE_SRC := rtl/pkg/dy_pkg.sv $(wildcard rtl/pruner/*_pkg.sv) -y rtl/pruner -y rtl/common

# The build targets are pattern rules, which make skips for phony targets, so
# only the test targets are declared phony
.PHONY: test-tb test-tb-long test-tb-selftest test-tb-cov test-rdcost test-unit test-dct coverage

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

# Throughput lines of the perf tests, with the PERF lines of the design's
# monitor where it prints them
define perf-summary
for log in $(TB_BUILD)/logs_$(1)/perf_*.log; do \
  echo "== $$log"; \
  grep -e '^performance:' -e '^PERF ' -e '^TEST ' "$$log"; \
  grep -q '^PERF ' "$$log" || echo "no PERF lines in this log"; \
done > $(TB_BUILD)/perf_summary_$(1).txt; cat $(TB_BUILD)/perf_summary_$(1).txt
endef

# Every test of the default list again from two more random initial states,
# seeds 1000 and 2000 above the test seed. Tests whose own lines already name
# init seeds run them in make test.
TB_INIT_LIST := $(TB_BUILD)/tests_init.list

$(TB_INIT_LIST): dv/tb/tests.list
	mkdir -p $(TB_BUILD)
	awk 'NR == FNR { if (/init:/) done[$$1 " " $$2] = 1; next } \
	  $$1 !~ /^#/ && NF >= 2 && !(($$1 " " $$2) in done) { \
	    for (k = 1; k <= 2; k++) print $$1, $$2, "init:" ($$2 + 1000 * k) }' $< $< > $@

# The throughput runs take several minutes each on a loaded machine
test-tb-long: $(addprefix tb-build-,$(VARIANTS)) $(TB_INIT_LIST)
	TEST_TIMEOUT=1800 $(TB_RUN) $(TB_BUILD)/tb_8b/dy_tb_8b dv/tb/tests_long.list $(TB_BUILD)/logs_8b $(TB_KNOWN); \
	  status=$$?; $(call perf-summary,8b); exit $$status
	TEST_TIMEOUT=1800 $(TB_RUN) $(TB_BUILD)/tb_10b/dy_tb_10b dv/tb/tests_long.list $(TB_BUILD)/logs_10b $(TB_KNOWN); \
	  status=$$?; $(call perf-summary,10b); exit $$status
	$(foreach variant,$(VARIANTS),$(TB_RUN) $(TB_BUILD)/tb_$(variant)/dy_tb_$(variant) $(TB_INIT_LIST) \
	  $(TB_BUILD)/logs_init_$(variant) $(TB_KNOWN) &&) true

test-tb-selftest: $(addprefix test-selftest-,$(VARIANTS))

test-selftest-%: tb-build-%
	$(TB_RUN) $(TB_BUILD)/tb_$*/dy_tb_$* dv/tb/tests_selftest.list $(TB_BUILD)/logs_selftest_$* $(TB_KNOWN)

# Covergroup bins over the default list, read from the merged coverage files
test-tb-cov: test-tb
	for variant in $(VARIANTS); do \
	  bash dv/scripts/cov_merge.sh $(TB_BUILD)/cov_$$variant.dat \
	    $(TB_BUILD)/tb_$$variant/dy_tb_$$variant dv/tb/tests.list $(TB_BUILD)/logs_$$variant || exit 1; \
	  echo "Covergroups, $$variant variant, default list"; \
	  $(PYTHON) dv/scripts/cov_report.py --bins-only $(TB_BUILD)/cov_$$variant.dat || exit 1; \
	done

# Summed RD cost against the exhaustive search, per source and QP
test-rdcost: $(addprefix tb-build-,$(VARIANTS))
	status=0; \
	for variant in $(VARIANTS); do \
	  TEST_TIMEOUT=3600 $(TB_RUN) $(TB_BUILD)/tb_$$variant/dy_tb_$$variant dv/tb/tests_rdcost.list \
	    $(TB_BUILD)/logs_$$variant $(TB_KNOWN) || status=1; \
	  for test in rdcost_35 rdcost_model_36; do \
	    grep -h -e "^rdcost:" -e "^ERROR" $(TB_BUILD)/logs_$$variant/$$test.log || status=1; \
	  done; \
	done; \
	exit $$status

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

unit-build-pruner-%:
	mkdir -p $(TB_BUILD)
	$(VERILATOR) $(TB_FLAGS) $(TB_DEFINE_$*) --top-module dy_unit_pruner_tb $(UNIT_PRUNE_SRC) \
	  $(TB_MODEL) dv/unit/pruner/dy_unit_pruner_tb.sv -Mdir $(TB_BUILD)/unit_pruner_$* \
	  -o dy_unit_pruner_$*

# -----------------------------------------------------------------------------
# Verilator runtime objects
# -----------------------------------------------------------------------------

# Every bench links the same runtime objects, which the compiler cache serves
# once one build has stored them. Benches built side by side would each
# compile them, so when make builds more than one bench, a one-module bench
# with the same flags compiles them first. Its class and delay pull in the
# randomization and timing objects.
TB_RUNTIME := $(TB_BUILD)/runtime
TB_BENCHES := $(addprefix tb-build-,$(VARIANTS)) \
              $(foreach unit,pred rdo pruner,$(addprefix unit-build-$(unit)-,$(VARIANTS)))
TB_MANY    := $(filter test test-% coverage,$(MAKECMDGOALS))$(word 2,$(filter $(TB_BENCHES),$(MAKECMDGOALS)))

.PHONY: tb-runtime
tb-runtime:
	mkdir -p $(TB_RUNTIME)
	printf '%s\n' 'module dy_tb_runtime;' '  class item;' '    rand int value;' '  endclass' \
	  '  item entry = new;' '  initial begin' '    void'"'"'(entry.randomize());' '    #1 $$finish;' \
	  '  end' 'endmodule' > $(TB_RUNTIME)/dy_tb_runtime.sv
	$(VERILATOR) $(TB_FLAGS) --top-module dy_tb_runtime $(TB_RUNTIME)/dy_tb_runtime.sv \
	  -Mdir $(TB_RUNTIME)/obj -o dy_tb_runtime

$(TB_BENCHES): | $(if $(TB_MANY),tb-runtime)

test-unit: test-dct $(foreach unit,pred rdo pruner,$(addprefix test-unit-$(unit)-,$(VARIANTS)))

test-unit-pred-%: unit-build-pred-%
	$(TB_RUN) $(TB_BUILD)/unit_pred_$*/dy_unit_pred_$* dv/unit/pred/tests.list $(TB_BUILD)/logs_unit_pred_$* $(TB_KNOWN)

test-unit-rdo-%: unit-build-rdo-%
	$(TB_RUN) $(TB_BUILD)/unit_rdo_$*/dy_unit_rdo_$* dv/unit/rdo/tests.list $(TB_BUILD)/logs_unit_rdo_$* $(TB_KNOWN)

test-unit-pruner-%: unit-build-pruner-%
	$(TB_RUN) $(TB_BUILD)/unit_pruner_$*/dy_unit_pruner_$* dv/unit/pruner/tests.list $(TB_BUILD)/logs_unit_pruner_$* $(TB_KNOWN)

test-dct:
	$(PYTHON) dv/unit/rdo/dct_bound.py

# -----------------------------------------------------------------------------
# Line, branch and covergroup coverage
# -----------------------------------------------------------------------------

COV_BUILD   := $(BUILD)/coverage
COV_EXCLUDE := dv/tb/coverage_exclusions.list
COV_ISSUES  := dv/tb/coverage_issues.list
COV_TARGET  := 90
COV_RUNS     = $(foreach variant,$(VARIANTS), \
                 $(TB_BUILD)/tb_$(variant)/dy_tb_$(variant) dv/tb/tests.list $(TB_BUILD)/logs_$(variant) \
                 $(foreach unit,pred rdo pruner,$(TB_BUILD)/unit_$(unit)_$(variant)/dy_unit_$(unit)_$(variant) \
                   dv/unit/$(unit)/tests.list $(TB_BUILD)/logs_unit_$(unit)_$(variant)))

# The default top-level list and the unit tests of both variants, merged
coverage: test-tb test-unit
	@test -n "$(TB_COVERAGE)" || { echo "coverage needs TB_COVERAGE=1"; exit 1; }
	rm -rf $(COV_BUILD)
	mkdir -p $(COV_BUILD)
	bash dv/scripts/cov_merge.sh $(COV_BUILD)/merged.dat $(COV_RUNS)
	$(PYTHON) dv/scripts/cov_report.py --exclusions $(COV_EXCLUDE) --issues $(COV_ISSUES) \
	  --target $(COV_TARGET) --out $(COV_BUILD) $(COV_BUILD)/merged.dat
