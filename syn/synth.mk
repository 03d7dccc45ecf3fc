# =============================================================================
# synth.mk : synthesis, timing and RAM mapping check
# =============================================================================

# Variant (8b or 10b) of the whole design, the units synthesized alone under
# the 10-bit configuration, and the tree that is synthesized
SYNTH_VARIANT ?= 10b
SYNTH_UNITS   ?= dy_fetch dy_packer dy_regs dy_sched dy_neighbor dy_quadtree dy_pred dy_rdo
SYNTH_ROOT    ?= $(CURDIR)
SYNTH_TIMEOUT ?= 3600
STA           ?= sta

# Work folder, flow call and results of one design name
synth_dir     = $(CURDIR)/$(BUILD)/synth/$(1)
synth_flow    = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
                WORK_HOME=$(call synth_dir,$(1)) DY_VARIANT=$(SYNTH_VARIANT) DY_UNIT=$(2) \
                DY_ROOT=$(SYNTH_ROOT)
synth_results = $(call synth_dir,$(1))/results/asap7/$(1)/base
synth_reports = $(call synth_dir,$(1))/reports/asap7/$(1)/base

.PHONY: synth synth-top synth-ram

# =============================================================================
# OpenROAD flow synthesis and slow-corner timing
# =============================================================================

# Yosys worker threads overflow their stacks in opt_clean on this design
# and the process dies on SIGSEGV, so Yosys runs on one thread with a 1 GB
# stack. Runs go one after another to keep memory within the machine.
define synth_run
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(call synth_dir,$(1))
	ulimit -s 1048576 && YOSYS_MAX_THREADS=1 timeout $(SYNTH_TIMEOUT) $(call synth_flow,$(1),$(2)) synth \
	  > $(call synth_dir,$(1))/flow.log 2>&1 || \
	  { tail -20 $(call synth_dir,$(1))/flow.log; echo "$(1): synthesis failed or ran past $(SYNTH_TIMEOUT) s"; exit 1; }
	STA_LIBS="$$($(call synth_flow,$(1),$(2)) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	STA_NETLIST=$(call synth_results,$(1))/1_2_yosys.v \
	STA_TOP=$(1) STA_SCOPE=$(3) \
	STA_SDC=$(CURDIR)/syn/constraint.sdc \
	$(STA) -no_splash -exit syn/sta.tcl > $(call synth_dir,$(1))/sta.rpt 2>&1 || \
	  { tail -20 $(call synth_dir,$(1))/sta.rpt; exit 1; }
	@awk -v unit=$(1) '/Chip area/ { area = $$NF } END { printf "%-12s area %s um2\n", unit, area }' \
	  $(call synth_reports,$(1))/synth_stat.txt
	@sed -n '/^Cells/,/^Worst paths/p' $(call synth_dir,$(1))/sta.rpt | grep -v '^Worst paths'
endef

synth: $(addprefix synth-,$(SYNTH_UNITS))

synth-dy_%:
	$(call synth_run,dy_$*,dy_$*,)

synth-top:
	$(call synth_run,dy_imd_$(SYNTH_VARIANT),,u_top.)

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

# =============================================================================
# Generic size check of one module
# =============================================================================

# make size-dy_fetch counts the cells and flops of dy_fetch under the 10-bit
# configuration, with the RAM macros as black boxes. A run past ten minutes or
# 10 GB is stopped and fails.
SIZE_VARIANT ?= 10b
SIZE_DIR     := $(BUILD)/size

size-%:
	mkdir -p $(SIZE_DIR)
	ulimit -v 10485760 && SIZE_MODULE=$* SIZE_VARIANT=$(SIZE_VARIANT) SIZE_REPORT=$(SIZE_DIR)/$*.rpt \
	  /usr/bin/time -f "size-$*: %e s, %M kB" timeout 600 $(YOSYS) -q -l $(SIZE_DIR)/$*.log -c syn/size.tcl \
	  || { echo "size-$*: failed, stopped at ten minutes or 10 GB, or a Yosys error (see $(SIZE_DIR)/$*.log)"; exit 1; }
	@awk '/ objects\.$$/ { count[++n] = $$1 } \
	  END { if (n != 3) exit 1; printf "size-$*: %s cells, %s flops, %s macros\n", count[1], count[2], count[3] }' \
	  $(SIZE_DIR)/$*.rpt
