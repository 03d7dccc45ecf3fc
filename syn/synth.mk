# =============================================================================
# synth.mk : synthesis, timing and RAM mapping check
# =============================================================================

# Variant (8b or 10b) and the tree that is synthesized
SYNTH_VARIANT ?= 10b
SYNTH_ROOT    ?= $(CURDIR)

SYNTH_DIR     := $(CURDIR)/$(BUILD)/synth/$(SYNTH_VARIANT)
SYNTH_FLOW     = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
                 WORK_HOME=$(SYNTH_DIR) DY_VARIANT=$(SYNTH_VARIANT) DY_ROOT=$(SYNTH_ROOT)
SYNTH_RESULTS  = $(SYNTH_DIR)/results/asap7/dy_imd_$(SYNTH_VARIANT)/base
SYNTH_REPORTS  = $(SYNTH_DIR)/reports/asap7/dy_imd_$(SYNTH_VARIANT)/base
STA           ?= sta

.PHONY: synth synth-flow synth-sta synth-ram

synth: synth-sta

# =============================================================================
# OpenROAD flow synthesis
# =============================================================================

# Yosys worker threads overflow their stacks in opt_clean on this design
# and the process dies on SIGSEGV, so Yosys runs on one thread with a 1 GB
# stack.
synth-flow:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(SYNTH_DIR)
	ulimit -s 1048576 && YOSYS_MAX_THREADS=1 $(SYNTH_FLOW) synth
	@grep -i 'chip area\|cells$$' $(SYNTH_REPORTS)/synth_stat.txt | tail -4

# =============================================================================
# Static timing at the slow corner
# =============================================================================

synth-sta: synth-flow
	STA_LIBS="$$($(SYNTH_FLOW) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	STA_NETLIST=$(SYNTH_RESULTS)/1_2_yosys.v \
	STA_TOP=dy_imd_$(SYNTH_VARIANT) \
	STA_SDC=$(CURDIR)/syn/constraint.sdc \
	$(STA) -no_splash -exit syn/sta.tcl > $(SYNTH_DIR)/sta.rpt 2>&1 || \
	  { tail -20 $(SYNTH_DIR)/sta.rpt; exit 1; }
	@sed -n '/^Cells/,/^Worst paths/p' $(SYNTH_DIR)/sta.rpt | grep -v '^Worst paths'
	@echo "Full report in $(SYNTH_DIR)/sta.rpt"

# =============================================================================
# RAM wrapper mapping check
# =============================================================================

# The mapped wrappers (SYNTHESIS, with the macro models) and the behavioural
# ones run the same stimulus on every shape the design instantiates, and
# their read data must match cycle for cycle.
SYNTH_RAM_DIR := $(BUILD)/synth/ram
SYNTH_RAM_SRC  = rtl/common/dy_ram_sp.sv rtl/common/dy_ram_1r1w.sv \
                 syn/tb/dy_ram_sp_check.sv syn/tb/dy_ram_1r1w_check.sv syn/tb/dy_ram_map_tb.sv

synth-ram:
	mkdir -p $(SYNTH_RAM_DIR)
	for variant in 8b 10b; do \
	  $(VERILATOR) --json-only -Wno-fatal -Wno-lint -Wno-style --top-module dy_imd_$$variant \
	    -f rtl/dy_imd_$$variant.f --Mdir $(SYNTH_RAM_DIR)/json_$$variant || exit 1; \
	done
	$(PYTHON) syn/ram_shapes.py $(SYNTH_RAM_DIR)/dy_ram_map_list.svh \
	  $(SYNTH_RAM_DIR)/json_8b/Vdy_imd_8b.tree.json $(SYNTH_RAM_DIR)/json_10b/Vdy_imd_10b.tree.json
	$(VERILATOR) --binary --timing -I$(SYNTH_RAM_DIR) --top-module dy_ram_map_tb \
	  --Mdir $(SYNTH_RAM_DIR)/obj_behav -o Vtb $(SYNTH_RAM_SRC) > $(SYNTH_RAM_DIR)/build_behav.log
	$(VERILATOR) --binary --timing -I$(SYNTH_RAM_DIR) --top-module dy_ram_map_tb \
	  -DSYNTHESIS --Mdir $(SYNTH_RAM_DIR)/obj_mapped -o Vtb $(SYNTH_RAM_SRC) syn/models/*.sv \
	  > $(SYNTH_RAM_DIR)/build_mapped.log
	for build in behav mapped; do \
	  rm -rf $(SYNTH_RAM_DIR)/run_$$build && mkdir -p $(SYNTH_RAM_DIR)/run_$$build && \
	  (cd $(SYNTH_RAM_DIR)/run_$$build && ../obj_$$build/Vtb) || exit 1; \
	done
	for trace in $(SYNTH_RAM_DIR)/run_behav/*.trace; do \
	  cmp $$trace $(SYNTH_RAM_DIR)/run_mapped/$$(basename $$trace) || exit 1; \
	done
	@echo "synth-ram: mapped and behavioural read data match on $$(ls $(SYNTH_RAM_DIR)/run_behav/*.trace | wc -l) shapes"
