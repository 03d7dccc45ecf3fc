# =============================================================================
# synth.mk : synthesis, timing and RAM mapping check
# =============================================================================

# Variant of the whole design and the runs of make synth, longest first so
# that the parallel jobs end close together. A run past SYNTH_TIMEOUT seconds
# or SYNTH_MEMORY kB of virtual memory fails. The neighbor manager,
# predictor, quadtree and RDO datapath are synthesized in parts, and the
# whole design is timed by the link of the unit netlists (make sta-top),
# the last step of make synth.
SYNTH_VARIANT ?= 10b
SYNTH_PARTS   ?= dy_nbr_refs dy_neighbor_own dy_qt_tile dy_qt_tile_1 dy_qt_tile_2 dy_qt_tile_3 \
                 dy_pred_own dy_pred_array dy_quadtree_own \
                 dy_rdo_fast dy_rdo_dct_fwd32 dy_rdo_dct_inv32 \
                 dy_rdo_xform_fwd32 dy_rdo_xform_inv32 dy_rdo_xform_fwd8 dy_rdo_xform_inv8 \
                 dy_rdo_quant dy_rdo_rate_small dy_rdo_rate_large \
                 dy_rdo_load_small dy_rdo_col_small dy_rdo_out_small \
                 dy_rdo_load_large dy_rdo_col_large dy_rdo_out_large \
                 dy_rdo_lane_small_own dy_rdo_lane_large_own dy_rdo_own
SYNTH_UNITS   ?= dy_pruner dy_fetch dy_packer dy_regs dy_sched
SYNTH_RUNS    ?= $(SYNTH_PARTS) $(SYNTH_UNITS)
SYNTH_JOBS    ?= 2
SYNTH_TIMEOUT ?= 2400
SYNTH_MEMORY  ?= 12000000
SYNTH_DIR      = $(BUILD)/synth$(if $(filter 8b,$(SYNTH_VARIANT)),/8b)
SYNTH_SUMMARY  = $(SYNTH_DIR)/summary.txt

# Variant of a run
# A module elaborates its Cfg default, the 10-bit configuration, so a run of
# the 8-bit variant passes SYNTH_CFG_8b to every module that declares Cfg and
# writes to $(BUILD)/synth/8b. A module without Cfg elaborates the same in
# both variants, and its 10-bit run stands for the 8-bit one.
SYNTH_CFG_8b    = Cfg dy_pkg::DyCfg8bit
synth_module    = $(or $(synth_module_$(1)),$(1))
synth_file      = $(shell find rtl -name $(call synth_module,$(1)).sv)
synth_has_cfg   = $(if $(call synth_file,$(1)),$(shell grep -Eq 'parameter +([A-Za-z_:]+ +)*Cfg *=' \
                    $(call synth_file,$(1)) && echo 1))
synth_top       = $(filter dy_imd_%,$(call synth_module,$(1)))
synth_is_8b     = $(filter 8b,$(SYNTH_VARIANT))
synth_own_8b    = $(and $(synth_is_8b),$(or $(call synth_top,$(1)),$(call synth_has_cfg,$(1))))
synth_shared_8b = $(and $(synth_is_8b),$(if $(call synth_own_8b,$(1)),,1))
synth_dir_of    = $(BUILD)/synth$(if $(call synth_own_8b,$(1)),/8b)
synth_params_of = $(strip $(synth_params_$(1)) $(if $(and $(synth_is_8b),$(call synth_has_cfg,$(1))),$(SYNTH_CFG_8b)))

# Runs that differ from a module with its defaults, flat: the module, its top
# parameters, hierarchical synthesis and the instance path of the units

# Whole runs outside make synth. None finishes within the limits, and their
# logic is timed by the part runs and the link: the neighbor manager by
# dy_neighbor_own and dy_nbr_refs, the predictor by dy_pred_own and
# dy_pred_array, the RDO datapath by the dy_rdo_* parts, the quadtree by
# dy_quadtree_own and the four tiles, and the whole design by make sta-top.
synth_hier_dy_neighbor           = 1
synth_hier_dy_pred               = 1
synth_hier_dy_rdo                = 1
synth_hier_dy_quadtree           = 1

synth_module_dy_imd_8b           = dy_imd_8b
synth_hier_dy_imd_8b             = 1
synth_scope_dy_imd_8b            = u_top.
synth_module_dy_imd_10b          = dy_imd_10b
synth_hier_dy_imd_10b            = 1
synth_scope_dy_imd_10b           = u_top.

# Parts of the units whose whole run does not finish here: one quadtree tile
# (the four differ only in their tile number) and the quadtree's own logic,
# the predictor's and the neighbor manager's own logic, each with the large
# submodule as a black box, and that submodule alone
synth_hier_dy_qt_tile            = 1
synth_module_dy_quadtree_own     = dy_quadtree
synth_blackboxes_dy_quadtree_own = dy_qt_tile
synth_module_dy_pred_own         = dy_pred
synth_blackboxes_dy_pred_own     = dy_pred_array
synth_memory_bits_dy_pred_own    = 4864
synth_module_dy_neighbor_own     = dy_neighbor
synth_blackboxes_dy_neighbor_own = dy_nbr_refs

# The neighbor manager's reference logic is a part of its own, with its
# reference slots inside. A black box takes the ports of its module's default
# parameters, so with the slots as black boxes the own-logic run cut every
# slot port to the 80 bits of span 8. The reference logic keeps its
# hierarchy, because its flat run stopped in ABC at the time limit.
synth_hier_dy_nbr_refs           = 1

# Parts of the RDO datapath: the butterfly engines and transforms of each size
# and direction. The transforms cannot be left as black boxes in a stage run
# because the slang front end refuses a black box with a type parameter
# (meta_t), so the large lane's runs leave out the 32-point engines instead.
# One engine takes 110,000 cells, and a stage with two or four of them does
# not finish in ABC within the time limit.
synth_module_dy_rdo_dct_fwd32    = dy_rdo_dct_fwd
synth_params_dy_rdo_dct_fwd32    = MaxLog2n 5
synth_module_dy_rdo_dct_inv32    = dy_rdo_dct_inv
synth_params_dy_rdo_dct_inv32    = MaxLog2n 5
synth_module_dy_rdo_xform_fwd32  = dy_rdo_xform
synth_params_dy_rdo_xform_fwd32  = MaxLog2n 5 Inverse 0
synth_blackboxes_dy_rdo_xform_fwd32 = dy_rdo_dct_fwd
synth_module_dy_rdo_xform_inv32  = dy_rdo_xform
synth_params_dy_rdo_xform_inv32  = MaxLog2n 5 Inverse 1
synth_blackboxes_dy_rdo_xform_inv32 = dy_rdo_dct_inv
synth_module_dy_rdo_xform_fwd8   = dy_rdo_xform
synth_params_dy_rdo_xform_fwd8   = MaxLog2n 3 Inverse 0
synth_module_dy_rdo_xform_inv8   = dy_rdo_xform
synth_params_dy_rdo_xform_inv8   = MaxLog2n 3 Inverse 1

# Stages of each lane with the lane's parameters: the row transform and load
# (load), the column transforms, quantization and rate (col), and the inverse
# row transform and results (out). Quantization and rate also run alone.
synth_module_dy_rdo_rate_small   = dy_rdo_rate
synth_params_dy_rdo_rate_small   = Slots 16
synth_module_dy_rdo_rate_large   = dy_rdo_rate
synth_params_dy_rdo_rate_large   = Slots 3
synth_module_dy_rdo_load_small   = dy_rdo_load
synth_params_dy_rdo_load_small   = MaxLog2n 3 PredDepth 96 SideDepth 80 T1Slots 8
synth_module_dy_rdo_load_large   = dy_rdo_load
synth_params_dy_rdo_load_large   = MaxLog2n 5 PredDepth 448 SideDepth 320 T1Slots 3
synth_blackboxes_dy_rdo_load_large = dy_rdo_dct_fwd
synth_module_dy_rdo_col_small    = dy_rdo_col
synth_params_dy_rdo_col_small    = MaxLog2n 3 T1Slots 8 T2Slots 16
synth_module_dy_rdo_col_large    = dy_rdo_col
synth_params_dy_rdo_col_large    = MaxLog2n 5 T1Slots 3 T2Slots 3
synth_blackboxes_dy_rdo_col_large = dy_rdo_dct_fwd dy_rdo_dct_inv
# The small column stage keeps its hierarchy, because its flat run stopped
# at the time limit in ABC. The large one runs flat, because the flow cannot
# size a black box when it decides which hierarchy to keep.
synth_hier_dy_rdo_col_small      = 1
synth_module_dy_rdo_out_small    = dy_rdo_out
synth_params_dy_rdo_out_small    = MaxLog2n 3 SideDepth 80 T2Slots 16 NumEntries 16 BeatPlanDepth 11 RspPlanDepth 13
synth_module_dy_rdo_out_large    = dy_rdo_out
synth_params_dy_rdo_out_large    = MaxLog2n 5 SideDepth 320 T2Slots 3 NumEntries 8 BeatPlanDepth 11 RspPlanDepth 13
synth_blackboxes_dy_rdo_out_large = dy_rdo_dct_inv

# The lanes' and the datapath's own logic, with the stages, the 4x4 fast path
# and the lanes as black boxes. Paths into a black box end untimed at its
# pins, so the stage runs time the far side of each boundary.
synth_module_dy_rdo_lane_small_own = dy_rdo_lane
synth_params_dy_rdo_lane_small_own = LargeLane 0
synth_blackboxes_dy_rdo_lane_small_own = dy_rdo_load dy_rdo_col dy_rdo_out dy_rdo_fast
synth_module_dy_rdo_lane_large_own = dy_rdo_lane
synth_params_dy_rdo_lane_large_own = LargeLane 1
synth_blackboxes_dy_rdo_lane_large_own = dy_rdo_load dy_rdo_col dy_rdo_out dy_rdo_fast
synth_module_dy_rdo_own          = dy_rdo
synth_blackboxes_dy_rdo_own      = dy_rdo_lane

# Each lane whole, with the fast path inside. These runs are not in make
# synth: the large lane holds eight 32-point engines (about 900,000 cells),
# and both lanes are timed as their own logic and stages in the join.
synth_module_dy_rdo_lane_small   = dy_rdo_lane
synth_params_dy_rdo_lane_small   = LargeLane 0
synth_hier_dy_rdo_lane_small     = 1
synth_module_dy_rdo_lane_large   = dy_rdo_lane
synth_params_dy_rdo_lane_large   = LargeLane 1
synth_hier_dy_rdo_lane_large     = 1

# The 4x4 fast path, kept hierarchical because its flat run stops in ABC
synth_hier_dy_rdo_fast           = 1

# Tiles 1 to 3 of the quadtree
synth_module_dy_qt_tile_1        = dy_qt_tile
synth_params_dy_qt_tile_1        = Tile 1
synth_hier_dy_qt_tile_1          = 1
synth_module_dy_qt_tile_2        = dy_qt_tile
synth_params_dy_qt_tile_2        = Tile 2
synth_hier_dy_qt_tile_2          = 1
synth_module_dy_qt_tile_3        = dy_qt_tile
synth_params_dy_qt_tile_3        = Tile 3
synth_hier_dy_qt_tile_3          = 1

# Two flop arrays exceed the flow's 4,096-bit guard on inferred memories. The
# pruner accumulates the 8x8 histograms of two buffers in 2 x 2,432 bits with
# every bin updated in a cycle, and the predictor queues three reference sets
# of 1,440 bits. No macro serves either, so the guard is raised for the runs
# that contain them and both are built from flops as written.
synth_memory_bits_dy_pruner      = 4864
synth_memory_bits_dy_pred        = 4864
synth_memory_bits_dy_imd_8b      = 4864
synth_memory_bits_dy_imd_10b     = 4864

.PHONY: synth synth-ram synth-check

# =============================================================================
# OpenROAD flow synthesis and slow-corner timing
# =============================================================================

# The runs go SYNTH_JOBS at a time, and each goes on after a failed one. Two
# jobs at the 12 GB limit of each run fit in the 24 GB of the machine. The
# link of the unit netlists follows the last run, and make synth fails if any
# run failed or missed timing, or if the link failed.
synth:
	@mkdir -p $(SYNTH_DIR)
	@start=$$(date +%s); \
	  $(MAKE) --no-print-directory -k -j$(SYNTH_JOBS) $(addprefix synth-,$(SYNTH_RUNS)); \
	  { $(foreach run,$(SYNTH_RUNS),\
	    $(if $(call synth_shared_8b,$(run)),printf '%-24s the 10-bit run (no Cfg parameter)\n' $(run);) \
	    cat $(call synth_dir_of,$(run))/$(run)/summary.txt 2>/dev/null || \
	      printf '%-24s FAILED  no summary\n' $(run);) } > $(SYNTH_SUMMARY); \
	  echo "synth: link of the unit netlists, report in $(SYNTH_DIR)/sta_top.log"; \
	  rm -f $(STA_TOP_DIR)/sta.rpt; \
	  $(MAKE) --no-print-directory sta-top > $(SYNTH_DIR)/sta_top.log 2>&1; \
	  link=$$?; \
	  usage=$$(sed -n 's/^sta-top: \([0-9.]* s, peak [0-9]* kB\)$$/\1/p' $(SYNTH_DIR)/sta_top.log); \
	  wns=$$(awk '/^worst slack max/ { print $$4 }' $(STA_TOP_DIR)/sta.rpt 2>/dev/null); \
	  below=$$(awk '/^Boundary paths below/ { print $$NF }' $(STA_TOP_DIR)/sta.rpt 2>/dev/null); \
	  if [ $$link -eq 0 ]; then \
	    printf '%-24s MET      worst slack %s ps, %s paths between units below +$(STA_MARGIN) ps (%s)\n' \
	      sta-top "$$wns" "$$below" "$$usage" >> $(SYNTH_SUMMARY); \
	  else \
	    reason=$$(grep '^\(sta-top: \(FAILED\|INCOMPLETE\)\|netlist_rename.py: \|qt-parts: \)' \
	      $(SYNTH_DIR)/sta_top.log | tail -1 | sed 's/^sta-top: \(FAILED, \)*//'); \
	    printf '%-24s FAILED  %s\n' sta-top "$${reason:-error $$link, see $(SYNTH_DIR)/sta_top.log}" \
	      >> $(SYNTH_SUMMARY); \
	    test -z "$$wns" || echo "  worst slack $$wns ps, $${below:-?} paths between units below +$(STA_MARGIN) ps" \
	      >> $(SYNTH_SUMMARY); \
	  fi; \
	  echo "make synth: $$(( $$(date +%s) - start )) s, $(words $(SYNTH_RUNS)) runs on $(SYNTH_JOBS) jobs and the link" \
	    >> $(SYNTH_SUMMARY); \
	  echo "Summary in $(SYNTH_SUMMARY)"; cat $(SYNTH_SUMMARY); \
	  ! grep -q "FAILED\|VIOLATED" $(SYNTH_SUMMARY)

synth-%:
	@test -n "$(FLOW_HOME)" || { printf '%-24s FAILED  FLOW_HOME is not set\n' $*; exit 1; }
	$(if $(call synth_shared_8b,$*),$(call synth_shared_recipe,$*),$(call synth_run_recipe,$*))

synth_run_recipe = SYNTH_VARIANT=$(SYNTH_VARIANT) SYNTH_DIR=$(SYNTH_DIR) SYNTH_TIMEOUT=$(SYNTH_TIMEOUT) \
  SYNTH_MEMORY=$(SYNTH_MEMORY) SYNTH_PARAMS="$(call synth_params_of,$(1))" SYNTH_HIER=$(or $(synth_hier_$(1)),0) \
  SYNTH_MEMORY_BITS=$(synth_memory_bits_$(1)) SYNTH_BLACKBOX_LIST="$(synth_blackboxes_$(1))" \
  bash syn/synth_run.sh $(1) $(call synth_module,$(1)) $(synth_scope_$(1))
synth_shared_recipe = @echo "synth-$(1): $(call synth_module,$(1)) has no Cfg parameter, so the 10-bit run stands for the 8-bit one"; \
  test -s $(BUILD)/synth/$(1)/summary.txt || { echo "synth-$(1): FAILED, no 10-bit run, make synth-$(1) first"; exit 1; }; \
  cat $(BUILD)/synth/$(1)/summary.txt

# The slang front end ignores a top parameter that the module does not
# declare, so a renamed parameter would silently synthesize the default.
# make synth-check fails on a run whose module, parameter or black box is
# not declared in rtl/, and lists the runs whose module has no Cfg, which
# are the same in both variants.
synth-check:
	@status=0; \
	$(foreach run,$(SYNTH_RUNS),\
	  module=$(or $(synth_module_$(run)),$(run)); file=$$(find rtl -name $$module.sv); \
	  if [ -z "$$file" ]; then echo "synth-check: $(run): no module $$module"; status=1; else \
	    $(if $(or $(call synth_top,$(run)),$(call synth_has_cfg,$(run))),,\
	      echo "synth-check: $(run): $$module has no Cfg parameter, so its 8-bit run is its 10-bit run";) \
	    set -- $(call synth_params_of,$(run)); while [ $$# -gt 0 ]; do \
	      grep -Eq "parameter +([A-Za-z_:]+ +)*$$1 *=" $$file || \
	        { echo "synth-check: $(run): $$module has no parameter $$1"; status=1; }; \
	      shift 2; \
	    done; \
	    for box in $(synth_blackboxes_$(run)); do \
	      test -n "$$(find rtl -name $$box.sv)" || { echo "synth-check: $(run): no black box $$box"; status=1; }; \
	    done; \
	  fi;) \
	test $$status -eq 0 && echo "synth-check: $(words $(SYNTH_RUNS)) runs declared"

# =============================================================================
# RAM wrapper mapping check
# =============================================================================

# The mapped wrappers (SYNTHESIS, with the macro models) and the behavioural
# ones run the same stimulus on every shape the design instantiates, and
# their read data must match cycle for cycle.
SYNTH_RAM_DIR := $(BUILD)/synth/ram
SYNTH_RAM_SRC  = rtl/common/dy_ram_pkg.sv rtl/common/dy_ram_row_mux.sv rtl/common/dy_ram_sp.sv rtl/common/dy_ram_1r1w.sv \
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

# =============================================================================
# Whole-design timing from the unit netlists
# =============================================================================

# make sta-top links the netlists of make synth-<unit> under the top's own
# logic and times the whole at the slow corner. STA_SYNTH_DIR holds one
# synth run folder per unit, and a unit whose run is <unit>_parts is joined
# from its parts first. A module defined in two netlists fails the run,
# because the link would silently keep one of them. OpenSTA runs under
# STA_TOP_MEMORY kB of virtual memory, the limit of one synthesis run, which
# it needs for the whole design (it ran out at 9 GB).
# Units named in STA_TOP_OPEN are left as empty cells, paths through them
# are not timed, and the run then fails as incomplete after its report. A
# path between units below STA_MARGIN ps also fails the run, as does any
# other cell that the link leaves empty.
STA_TOP_UNITS  ?= dy_regs dy_fetch dy_pruner dy_neighbor dy_pred dy_rdo dy_quadtree dy_packer
STA_TOP_OPEN   ?=
STA_TOP_LINKED  = $(filter-out $(STA_TOP_OPEN),$(STA_TOP_UNITS))
STA_SYNTH_DIR  ?= $(BUILD)/synth
STA_TOP_DIR    := $(BUILD)/sta_top
STA_TOP_MEMORY ?= $(SYNTH_MEMORY)
STA_MARGIN     ?= 174
sta_top_run_dy_quadtree ?= dy_quadtree_parts
sta_top_run_dy_pred     ?= dy_pred_parts
sta_top_run_dy_neighbor ?= dy_neighbor_parts
sta_top_run_dy_rdo      ?= dy_rdo_parts
sta_top_join_dy_quadtree = qt-parts
sta_top_join_dy_pred     = pred-parts
sta_top_join_dy_neighbor = nbr-parts
sta_top_join_dy_rdo      = rdo-parts
sta_top_netlist = $(STA_SYNTH_DIR)/$(or $(sta_top_run_$(1)),$(1))/results/asap7/$(1)/base/1_2_yosys.v
sta_top_joins   = $(foreach unit,$(STA_TOP_LINKED),$(if $(filter $(unit)_parts,$(sta_top_run_$(unit))),$(sta_top_join_$(unit))))

.PHONY: sta-top

# The link and the joins read the runs of the 10-bit variant only. A unit
# run of the 8-bit variant lies in $(BUILD)/synth/8b, so an 8-bit link would
# otherwise join 10-bit units under the 8-bit top.
sta-top:
	@test -n "$(FLOW_HOME)" || { echo "sta-top: FLOW_HOME is not set"; exit 1; }
	@test "$(SYNTH_VARIANT)" = 10b || { echo "sta-top: FAILED, only the 10-bit variant is linked"; exit 1; }
	$(if $(strip $(sta_top_joins)),$(MAKE) --no-print-directory $(strip $(sta_top_joins)))
	@$(foreach unit,$(STA_TOP_LINKED),test -s $(call sta_top_netlist,$(unit)) || \
	  { echo "sta-top: FAILED, no netlist of $(unit)"; exit 1; };) true
	mkdir -p $(STA_TOP_DIR)
	libs="$$(make -s -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk DY_ROOT=$(CURDIR) \
	  WORK_HOME=$(CURDIR)/$(STA_TOP_DIR)/flow print-LIB_FILES | sed -n 's/^LIB_FILES: //p')"; \
	  test -n "$$libs" || { echo "sta-top: FAILED, no Liberty files from the flow"; exit 1; }; \
	  TOP_VARIANT=$(SYNTH_VARIANT) TOP_UNITS="$(STA_TOP_UNITS)" TOP_LIBS="$$libs" \
	  TOP_DFF_LIB="$$(echo $$libs | tr ' ' '\n' | grep _SEQ_ | head -1)" \
	  TOP_OUT=$(CURDIR)/$(STA_TOP_DIR)/dy_imd_$(SYNTH_VARIANT)_own.v \
	  $(YOSYS) -q -l $(STA_TOP_DIR)/own.log -c syn/top_own.tcl
	@grep -h '^module' $(STA_TOP_DIR)/dy_imd_$(SYNTH_VARIANT)_own.v \
	  $(foreach unit,$(STA_TOP_LINKED),$(call sta_top_netlist,$(unit))) | \
	  awk '{ sub(/\(.*/, "", $$2); print $$2 }' | sort | uniq -d > $(STA_TOP_DIR)/duplicates.txt
	@test ! -s $(STA_TOP_DIR)/duplicates.txt || \
	  { echo "sta-top: FAILED, modules defined twice:"; cat $(STA_TOP_DIR)/duplicates.txt; exit 1; }
	libs="$$(make -s -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk DY_ROOT=$(CURDIR) \
	  WORK_HOME=$(CURDIR)/$(STA_TOP_DIR)/flow print-LIB_FILES | sed -n 's/^LIB_FILES: //p')"; \
	  ulimit -v $(STA_TOP_MEMORY); \
	  STA_LIBS="$$libs" STA_TOP=dy_imd_$(SYNTH_VARIANT) STA_SDC=syn/constraint.sdc \
	  STA_NETLISTS="$(STA_TOP_DIR)/dy_imd_$(SYNTH_VARIANT)_own.v \
	    $(foreach unit,$(STA_TOP_LINKED),$(call sta_top_netlist,$(unit)))" \
	  STA_UNITS="$(foreach unit,$(STA_TOP_LINKED),u_top.u_$(patsubst dy_%,%,$(unit)))" \
	  STA_RESET_NET=u_top.rst_n STA_MARGIN=$(STA_MARGIN) \
	  /usr/bin/time -f "sta-top: %e s, peak %M kB" -o $(STA_TOP_DIR)/time.txt \
	  sta -no_splash -exit syn/sta_top.tcl > $(STA_TOP_DIR)/sta.rpt 2>&1; \
	  status=$$?; cat $(STA_TOP_DIR)/time.txt; \
	  test $$status -eq 0 || { tail -5 $(STA_TOP_DIR)/sta.rpt; echo "sta-top: FAILED, OpenSTA error $$status"; exit 1; }
	@grep -v '^Warning' $(STA_TOP_DIR)/sta.rpt | sed -n '1,/^Boundary paths below/p' | sed '$$d'
	@grep -q '^worst slack max' $(STA_TOP_DIR)/sta.rpt || { echo "sta-top: FAILED, no slack line"; exit 1; }
	@grep 'Creating black box' $(STA_TOP_DIR)/sta.rpt | \
	  grep -v -e '^$$' $(foreach unit,$(STA_TOP_OPEN),-e 'module $(unit) not found') > $(STA_TOP_DIR)/black_boxes.txt; \
	  test ! -s $(STA_TOP_DIR)/black_boxes.txt || \
	  { echo "sta-top: FAILED, cells without a netlist:"; cat $(STA_TOP_DIR)/black_boxes.txt; exit 1; }
	@sed -n '/^Boundary paths below/,/^Startpoint/p' $(STA_TOP_DIR)/sta.rpt | sed '$$d' | head -60
	@grep -q '^Boundary paths below' $(STA_TOP_DIR)/sta.rpt || { echo "sta-top: FAILED, no boundary list"; exit 1; }
	@test -z "$(STA_TOP_OPEN)" || { echo "sta-top: INCOMPLETE, not linked: $(STA_TOP_OPEN)"; exit 1; }
	@! grep -q '^Boundary paths clipped' $(STA_TOP_DIR)/sta.rpt || { echo "sta-top: FAILED, boundary list clipped"; exit 1; }
	@awk '/^Boundary paths below/ { exit ($$NF != 0) }' $(STA_TOP_DIR)/sta.rpt || \
	  { echo "sta-top: FAILED, paths between units below +$(STA_MARGIN) ps"; exit 1; }
	@! awk '/^worst slack max/ { exit !($$4 < 0) }' $(STA_TOP_DIR)/sta.rpt

# =============================================================================
# Unit netlists from their parts
# =============================================================================

# The quadtree, predictor, neighbor manager and RDO datapath are joined from
# their part runs for make sta-top, because their whole runs do not finish
# here. A join reads the runs in STA_SYNTH_DIR and writes the run folder
# <unit>_parts there. Every part netlist has its modules renamed apart, and
# each black box of an own-logic run is given the module of its part.
part_netlist = $(STA_SYNTH_DIR)/$(1)/results/asap7/$(2)/base/1_2_yosys.v
parts_dir    = $(STA_SYNTH_DIR)/$(1)_parts/results/asap7/$(1)/base
rename       = $(PYTHON) syn/netlist_rename.py

.PHONY: unit-parts qt-parts pred-parts nbr-parts rdo-parts

unit-parts: qt-parts pred-parts nbr-parts rdo-parts

# Quadtree: the own logic and one run per tile. The tile number sets the
# tile field of every request and the tile compares of every response, so
# the four tiles are four different netlists.
QT_TILE_RUNS ?= dy_qt_tile dy_qt_tile_1 dy_qt_tile_2 dy_qt_tile_3

qt-parts:
	@test $(words $(QT_TILE_RUNS)) -eq 4 || { echo "qt-parts: QT_TILE_RUNS must name four runs"; exit 1; }
	rm -rf $(call parts_dir,dy_quadtree) && mkdir -p $(call parts_dir,dy_quadtree)
	$(rename) $(call part_netlist,dy_quadtree_own,dy_quadtree) $(call parts_dir,dy_quadtree)/own.v qt__ \
	  dy_quadtree=dy_quadtree $(foreach tile,0 1 2 3,'dy_qt_tile@g_tile[$(tile)]=qt_tile_$(tile)')
	set -- $(QT_TILE_RUNS); for tile in 0 1 2 3; do \
	  $(rename) $(call part_netlist,$$1,dy_qt_tile) $(call parts_dir,dy_quadtree)/tile_$$tile.v \
	    tile$${tile}__ dy_qt_tile=qt_tile_$$tile || exit 1; \
	  shift; \
	done
	cat $(addprefix $(call parts_dir,dy_quadtree)/,own.v tile_0.v tile_1.v tile_2.v tile_3.v) \
	  > $(call parts_dir,dy_quadtree)/1_2_yosys.v

# Predictor: the own logic and the prediction array
pred-parts:
	rm -rf $(call parts_dir,dy_pred) && mkdir -p $(call parts_dir,dy_pred)
	$(rename) $(call part_netlist,dy_pred_own,dy_pred) $(call parts_dir,dy_pred)/own.v pred__ \
	  dy_pred=dy_pred 'dy_pred_array@u_array=pred_array'
	$(rename) $(call part_netlist,dy_pred_array,dy_pred_array) $(call parts_dir,dy_pred)/array.v \
	  array__ dy_pred_array=pred_array
	cat $(addprefix $(call parts_dir,dy_pred)/,own.v array.v) > $(call parts_dir,dy_pred)/1_2_yosys.v

# Neighbor manager: the own logic and the reference logic with its slots
nbr-parts:
	rm -rf $(call parts_dir,dy_neighbor) && mkdir -p $(call parts_dir,dy_neighbor)
	$(rename) $(call part_netlist,dy_neighbor_own,dy_neighbor) $(call parts_dir,dy_neighbor)/own.v nbr__ \
	  dy_neighbor=dy_neighbor 'dy_nbr_refs@u_refs=nbr_refs'
	$(rename) $(call part_netlist,dy_nbr_refs,dy_nbr_refs) $(call parts_dir,dy_neighbor)/refs.v refs__ \
	  dy_nbr_refs=nbr_refs
	cat $(addprefix $(call parts_dir,dy_neighbor)/,own.v refs.v) > $(call parts_dir,dy_neighbor)/1_2_yosys.v

# RDO datapath: the own logic, each lane's own logic, its three stages, the
# 4x4 fast path of the small lane, and the 32-point engines that the large
# lane's stages leave as black boxes. Every engine of one direction has the
# same parameters, so one netlist serves all of them.
RDO_ENGINES_large := dy_rdo_dct_fwd=rdo_dct_fwd32 dy_rdo_dct_inv=rdo_dct_inv32

rdo-parts:
	rm -rf $(call parts_dir,dy_rdo) && mkdir -p $(call parts_dir,dy_rdo)
	$(rename) $(call part_netlist,dy_rdo_own,dy_rdo) $(call parts_dir,dy_rdo)/own.v rdo__ \
	  dy_rdo=dy_rdo 'dy_rdo_lane@gen_lane[0]=rdo_lane_small' 'dy_rdo_lane@gen_lane[1]=rdo_lane_large'
	for size in small large; do \
	  engines="$(RDO_ENGINES_large)"; test $$size = large || engines=; \
	  $(rename) $(call part_netlist,dy_rdo_lane_$${size}_own,dy_rdo_lane) \
	    $(call parts_dir,dy_rdo)/lane_$$size.v lane_$${size}__ dy_rdo_lane=rdo_lane_$$size \
	    dy_rdo_load=rdo_load_$$size dy_rdo_col=rdo_col_$$size dy_rdo_out=rdo_out_$$size || exit 1; \
	  for stage in load col out; do \
	    $(rename) $(call part_netlist,dy_rdo_$${stage}_$$size,dy_rdo_$$stage) \
	      $(call parts_dir,dy_rdo)/$${stage}_$$size.v $${stage}_$${size}__ dy_rdo_$$stage=rdo_$${stage}_$$size \
	      $$engines || exit 1; \
	  done; \
	done
	$(rename) $(call part_netlist,dy_rdo_fast,dy_rdo_fast) $(call parts_dir,dy_rdo)/fast.v \
	  fast__ dy_rdo_fast=dy_rdo_fast
	$(rename) $(call part_netlist,dy_rdo_dct_fwd32,dy_rdo_dct_fwd) $(call parts_dir,dy_rdo)/dct_fwd32.v \
	  dct_fwd32__ dy_rdo_dct_fwd=rdo_dct_fwd32
	$(rename) $(call part_netlist,dy_rdo_dct_inv32,dy_rdo_dct_inv) $(call parts_dir,dy_rdo)/dct_inv32.v \
	  dct_inv32__ dy_rdo_dct_inv=rdo_dct_inv32
	cat $(addprefix $(call parts_dir,dy_rdo)/,own.v lane_small.v lane_large.v load_small.v col_small.v \
	  out_small.v load_large.v col_large.v out_large.v fast.v dct_fwd32.v dct_inv32.v) \
	  > $(call parts_dir,dy_rdo)/1_2_yosys.v
