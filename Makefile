# =============================================================================
# Makefile : lint, elaboration and tests of Deyang-IMD
# =============================================================================

VARIANTS  := 8b 10b
BUILD     := build
VERILATOR ?= verilator
SLANG     ?= slang
VERIBLE   ?= verible-verilog-format
YOSYS     ?= yosys
PYTHON    ?= python3

.PHONY: all lint lint-format elab test formal clean
all: lint elab test

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint: $(addprefix lint-verilator-,$(VARIANTS)) $(addprefix lint-slang-,$(VARIANTS)) lint-format

# Every RTL file must be left unchanged by Verible's formatter
lint-format:
	@command -v $(VERIBLE) > /dev/null || { echo "lint-format: FAILED, $(VERIBLE) not found"; exit 1; }
	@status=0; for file in $(wildcard rtl/*/*.sv); do \
	  $(VERIBLE) --verify $$file > /dev/null 2>&1 || { echo "lint-format: $$file is not formatted"; status=1; }; \
	done; exit $$status

lint-verilator-%:
	$(VERILATOR) --lint-only -Wall --top-module dy_imd_$* rtl/lint/waivers.vlt -f rtl/dy_imd_$*.f

lint-slang-%:
	$(SLANG) -Wextra -Werror --top dy_imd_$* -f rtl/dy_imd_$*.f

# -----------------------------------------------------------------------------
# Elaboration in Yosys
# -----------------------------------------------------------------------------

elab: $(addprefix elab-,$(VARIANTS))

elab-%:
	mkdir -p $(BUILD)/elab
	VARIANT=$* $(YOSYS) -q -l $(BUILD)/elab/elab_$*.log -c syn/elab.tcl

# -----------------------------------------------------------------------------
# Proofs in SymbiYosys
# -----------------------------------------------------------------------------

SBY ?= sby

formal:
	mkdir -p $(BUILD)/formal
	$(SBY) -f -d $(BUILD)/formal/dy_sched_prove dv/formal/dy_sched.sby prove
	$(SBY) -f -d $(BUILD)/formal/dy_sched_cover dv/formal/dy_sched.sby cover
	$(SBY) -f -d $(BUILD)/formal/dy_commit_walk dv/formal/dy_commit.sby walk
	$(SBY) -f -d $(BUILD)/formal/dy_commit_pass dv/formal/dy_commit.sby pass
	$(SBY) -f -d $(BUILD)/formal/dy_commit_cover dv/formal/dy_commit.sby cover

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

include dv/tests.mk
include syn/synth.mk
include syn/pnr.mk

clean:
	rm -rf $(BUILD)
