# =============================================================================
# pnr.mk : layout of the units through the OpenROAD flow
# =============================================================================

# Every unit of the design, each laid out whole or in the parts listed
# below. A unit above what one layout on this machine can take is laid out
# in the parts of its synthesis runs (syn/synth.mk), with the same
# parameters. A part whose submodules have runs of their own is laid out
# with their instances removed and their pins as ports (syn/pnr_evert.tcl).
# A run whose synthesized netlist exceeds PNR_MAX_CELLS stops there and
# fails. About 60,000 ASAP7 cells take 18 GB in detailed routing, so 70,000
# is near what the 24 GB machine holds with nothing else running.
PNR_UNITS     ?= dy_regs dy_sched dy_packer dy_fetch dy_pruner dy_neighbor dy_pred dy_quadtree dy_rdo
PNR_DIR       := $(BUILD)/pnr
PNR_CORES     ?= 2
PNR_MAX_CELLS ?= 70000
PNR_SUMMARY    = $(PNR_DIR)/summary.txt

pnr_runs_dy_neighbor = dy_nbr_refs dy_neighbor_own
pnr_runs_dy_pred     = dy_pred_array dy_pred_own
pnr_runs_dy_quadtree = dy_qt_tile dy_qt_tile_1 dy_qt_tile_2 dy_qt_tile_3 dy_quadtree_own
pnr_runs_dy_rdo      = dy_rdo_fast dy_rdo_load_small dy_rdo_col_small dy_rdo_out_small \
                       dy_rdo_load_large dy_rdo_col_large dy_rdo_out_large \
                       dy_rdo_dct_fwd32 dy_rdo_dct_inv32 \
                       dy_rdo_lane_small_own dy_rdo_lane_large_own dy_rdo_own
pnr_runs_of          = $(or $(pnr_runs_$(1)),$(1))
PNR_RUNS             = $(foreach unit,$(PNR_UNITS),$(call pnr_runs_of,$(unit)))

# Settings per run that differ from syn/config.mk
pnr_utilization_dy_regs = 30

# The fetch's 76 macros are placed in arrays. With halos of 2 um the
# channels between them hold no rows, and a repeater that the flow puts on a
# net across an array cannot be legalized. Halos of 4 um leave rows there.
pnr_halo_dy_fetch       = 4 4

.PHONY: pnr reset-check

# Every run goes on after a failed one, and make pnr fails if any run failed
# or missed
pnr:
	@for run in $(PNR_RUNS); do $(MAKE) --no-print-directory pnr-$$run; done; \
	  { $(foreach unit,$(PNR_UNITS),echo "$(unit):"; \
	    $(foreach run,$(call pnr_runs_of,$(unit)),\
	      cat $(PNR_DIR)/$(run)/summary.txt 2>/dev/null || printf '%-24s FAILED  no summary\n' $(run);)) \
	  } > $(PNR_SUMMARY); \
	  echo "Summary in $(PNR_SUMMARY)"; cat $(PNR_SUMMARY); \
	  ! grep -q "FAILED\|VIOLATED" $(PNR_SUMMARY)

pnr-%:
	@test -n "$(FLOW_HOME)" || { printf '%-24s FAILED  FLOW_HOME is not set\n' $*; exit 1; }
	NUM_CORES=$(PNR_CORES) PNR_MAX_CELLS=$(PNR_MAX_CELLS) PNR_UTILIZATION=$(pnr_utilization_$*) \
	  PNR_HALO="$(pnr_halo_$*)" PNR_PARAMS="$(synth_params_$*)" PNR_MEMORY_BITS=$(synth_memory_bits_$*) \
	  PNR_HIER=$(or $(synth_hier_$*),0) PNR_BLACKBOXES="$(synth_blackboxes_$*)" bash syn/pnr_run.sh $* $(call synth_module,$*); \
	  bash syn/pnr_report.sh $(PNR_DIR)/$* $* $(call synth_module,$*)

# =============================================================================
# Netlist reset check
# =============================================================================

# The synthesized netlist of a layout run is simulated in Icarus from X with
# the ASAP7 cell models and the macro models. Inputs stay at X except the
# listed control inputs, which are held low, and every listed control output
# must be 0 or 1 on each of 32 cycles after reset. Bit ranges inside struct
# ports follow the packed order of dy_pkg (apb_req_i[38:37] is psel and
# penable, axi_rsp_i[0] is r_valid, the low bit of an AXI4-Stream request is
# tvalid).
RESET_NETLIST ?= 1_2_yosys.v
RESET_CELLS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)

reset_zero_dy_regs    = apb_req_i[38:37] job_done_i pred_busy_i axi_error_i
reset_check_dy_regs   = apb_rsp_o job_o geom_o weights_o thresh_o lambda_o start_o busy_o \
                        irq_done_o irq_error_o
reset_zero_dy_sched   = start_i req_valid_i open_fire_i open_done_i pass_ready_i
reset_check_dy_sched  = grant_o pass_valid_o
reset_zero_dy_packer  = start_i out_region_valid_i syn_rsp_i rec_rsp_i
reset_check_dy_packer = out_region_ready_o region_free_valid_o region_rd_valid_o syn_req_o[0] \
                        rec_req_o[0] rows_done_o job_done_o
reset_zero_dy_fetch   = start_i axi_rsp_i[0] ctu_release_i prune_claim_ready_i prune_ready_i \
                        orig_region_release_i md_req_valid_i rdo_orig_req_valid_i
reset_check_dy_fetch  = axi_req_o[1:0] ctu_valid_o prune_claim_valid_o prune_wr_valid_o \
                        prune_filled_o orig_region_ready_o orig_next_ready_o md_req_ready_o \
                        md_rsp_valid_o axi_error_o
# The pruner's rd_rsp_o is read data, sampled only in the cycle after a read
# request, so it is not a control output
reset_zero_dy_pruner  = start_i claim_valid_i wr_valid_i filled_i ctu_done_i rd_valid_i
reset_check_dy_pruner = claim_ready_o ctu_ready_o

# Parts of the larger units (make synth-<part>) with their control ports. A
# part run names its netlist folder after its module (synth_module_<part>).
# The neighbor manager's reference slot has no reset and no control port,
# so it has no reset check.
reset_zero_dy_qt_tile   = start_i ctu_valid_i orig_region_ready_i orig_next_ready_i open_ready_i \
                          open_done_i commit_ready_i pass_grant_i pass_done_valid_i rmd_valid_i \
                          rdo_req_ready_i rdo_data_valid_i rdo_rsp_valid_i out_ready_i free_valid_i \
                          rd_valid_i
reset_check_dy_qt_tile  = ctu_release_o orig_region_release_o ctu_start_o open_valid_o commit_valid_o \
                          pass_valid_o rdo_req_valid_o out_valid_o
reset_zero_dy_rdo_fast  = req_valid_i shared_busy_i beat_taken_i rsp_taken_i
reset_check_dy_rdo_fast = req_ready_o pending_o issue_o data_valid_o rsp_valid_o
reset_zero_dy_rdo_quant = valid_i
reset_check_dy_rdo_quant = level_valid_o dequant_valid_o
reset_zero_dy_rdo_load_small  = start_i
reset_check_dy_rdo_load_small = ready_o pred_re_o orig_req_valid_o t1_we_o t1_done_o side_we_o
reset_zero_dy_rdo_col_small   = start_i
reset_check_dy_rdo_col_small  = ready_o t1_re_o t1_free_o coef_we_o t2_we_o t2_done_o rate_valid_o

# With SYNTH_VARIANT=8b the check reads the run of the 8-bit configuration
# from the folder 8b under PNR_DIR (make synth-<run> SYNTH_VARIANT=8b), or
# the 10-bit run where the module has no Cfg parameter.
RESET_BUILD    = $(BUILD)/reset$(if $(synth_is_8b),/8b)
reset_module   = $(or $(synth_module_$(1)),$(1))
reset_netlist  = $(PNR_DIR)$(if $(call synth_own_8b,$(1)),/8b)/$(1)/results/asap7/$(call reset_module,$(1))/base/$(RESET_NETLIST)

reset-check: $(addprefix reset-check-,$(PNR_UNITS))

reset-check-%:
	@test -n "$(reset_check_$*)" || { echo "reset-check-$*: FAIL, no control outputs listed"; exit 1; }
	@test -n "$(RESET_CELLS)" || { echo "reset-check-$*: FAIL, no ASAP7 cell models"; exit 1; }
	@test -s $(call reset_netlist,$*) || \
	  { echo "reset-check-$*: FAIL, no netlist $(call reset_netlist,$*)"; exit 1; }
	rm -rf $(RESET_BUILD)/$* && mkdir -p $(RESET_BUILD)/$*
	$(PYTHON) syn/reset_ports.py $(call reset_netlist,$*) $(call reset_module,$*) \
	  $(RESET_BUILD)/$*/dy_reset_check_ports.svh "$(reset_zero_$*)" "$(reset_check_$*)"
	iverilog -g2012 -o $(RESET_BUILD)/$*/sim -s dy_reset_check_tb -I $(RESET_BUILD)/$* \
	  syn/tb/dy_reset_check_tb.sv $(call reset_netlist,$*) \
	  $(RESET_CELLS) syn/models/*.sv > $(RESET_BUILD)/$*/build.log 2>&1 || \
	  { tail -20 $(RESET_BUILD)/$*/build.log; echo "reset-check-$*: FAIL, netlist does not compile"; exit 1; }
	vvp -n $(RESET_BUILD)/$*/sim | tee $(RESET_BUILD)/$*/sim.log
	@grep -q "reset check: PASS" $(RESET_BUILD)/$*/sim.log

# =============================================================================
# Interrupt pin check
# =============================================================================

# The interrupt pins of dy_regs are level outputs that an interrupt controller
# can sample in another clock domain, where a glitch would be latched. Each
# pin must be driven by one flop through buffers and inverters only. The
# netlist is the one that reset-check-dy_regs reads.
IRQ_PINS   = irq_done_o irq_error_o
IRQ_BUILD := $(BUILD)/irq

.PHONY: irq-check

irq-check:
	@test -n "$(FLOW_HOME)" || { echo "irq-check: FAIL, FLOW_HOME is not set"; exit 1; }
	@test -s $(call reset_netlist,dy_regs) || \
	  { echo "irq-check: FAIL, no netlist $(call reset_netlist,dy_regs)"; exit 1; }
	@mkdir -p $(IRQ_BUILD)
	@libs="$$(make -s -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk DY_ROOT=$(CURDIR) \
	  WORK_HOME=$(CURDIR)/$(IRQ_BUILD)/flow print-LIB_FILES | sed -n 's/^LIB_FILES: //p')"; \
	  test -n "$$libs" || { echo "irq-check: FAIL, no Liberty files from the flow"; exit 1; }; \
	  YOSYS=$(YOSYS) $(PYTHON) syn/irq_check.py $(call reset_netlist,dy_regs) dy_regs "$(IRQ_PINS)" $$libs

# =============================================================================
# Top-level test on unit netlists
# =============================================================================

# The top-level testbench of the 10-bit variant is built with the units of
# NETLIST_UNITS replaced by their synthesized netlists, the ASAP7 cell models
# and the macro models, and runs the tests of NETLIST_TESTS bit-exact against
# the model. NETLIST_DIR holds one flow run folder per unit, a synth run
# (build/synth) or a layout run (build/pnr, NETLIST_FILE=6_final.v). Each
# netlist is wrapped in a module with the unit's RTL name, parameters and
# ports, and the wrapper takes the place of the unit's RTL file in the file
# list. The build runs under NETLIST_MEMORY kB of virtual memory, and
# NETLIST_VFLAGS adds Verilator options. The C++ is compiled at -O0, which
# compiles the netlists' large evaluation functions several times faster
# than -O1, and smoke 1 still runs in about four minutes.
#
# The sequential cells come from syn/models/cells, because Verilator runs
# the platform's table primitives with blocking updates, and a flop then
# captures the new output of a flop that it follows (make test-cell-models
# compares the two sets in Icarus). NETLIST_SEQ_CELLS can be set to the
# platform's file to show the difference.
#
# A unit of NETLIST_BESIDE (one of NETLIST_UNITS) runs beside its RTL
# instead: the RTL drives the ports, the netlist gets the same inputs, and
# the test fails if an output of the two differs in any cycle out of reset.
# Its inputs and RTL outputs of every cycle are written to
# NETLIST_BUILD/UNIT_trace.txt, from which make netlist-replay-UNIT runs the
# netlist alone in Icarus.
NETLIST_UNITS  ?= dy_sched dy_regs dy_packer dy_fetch
NETLIST_BESIDE ?=
NETLIST_DIR    ?= $(BUILD)/synth
NETLIST_FILE   ?= 1_2_yosys.v
NETLIST_TESTS  ?= syn/tb/netlist_tests.list
NETLIST_MEMORY ?= 4000000
NETLIST_VFLAGS ?=
NETLIST_BUILD  ?= $(BUILD)/netlist
NETLIST_CELLS   = $(filter-out %/asap7sc7p5t_SEQ_RVT_TT_220101.v, \
                    $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*RVT*.v)) \
                  $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v) \
                  $(NETLIST_SEQ_CELLS)
NETLIST_SEQ_CELLS = syn/models/cells/asap7sc7p5t_seq.v
netlist_of      = $(NETLIST_DIR)/$(1)/results/asap7/$(1)/base/$(NETLIST_FILE)
netlist_usage   = awk -F': ' '/Elapsed/ { t = $$2 } /Maximum resident/ { m = $$2 } \
                    END { printf "test-netlist: $(1) %s, largest process %s kB\n", t, m }' \
                    $(NETLIST_BUILD)/$(2)_time.txt

.PHONY: test-netlist

test-netlist: TB_COVERAGE =
test-netlist: TB_JOBS = 2
test-netlist: TB_OPT = -O0
test-netlist:
	@test -n "$(FLOW_HOME)" || { echo "test-netlist: FAIL, FLOW_HOME is not set"; exit 1; }
	@test -n "$(word 6,$(NETLIST_CELLS))" || { echo "test-netlist: FAIL, no ASAP7 cell models"; exit 1; }
	@test -s "$(NETLIST_SEQ_CELLS)" || { echo "test-netlist: FAIL, no sequential cell models $(NETLIST_SEQ_CELLS)"; exit 1; }
	@test -z "$(filter-out $(NETLIST_UNITS),$(NETLIST_BESIDE))" || \
	  { echo "test-netlist: FAIL, NETLIST_BESIDE must be a subset of NETLIST_UNITS"; exit 1; }
	@for unit in $(NETLIST_UNITS); do \
	  test -s $(call netlist_of,$$unit) || { echo "test-netlist: FAIL, no netlist $(call netlist_of,$$unit)"; exit 1; }; \
	done
	rm -rf $(NETLIST_BUILD) && mkdir -p $(NETLIST_BUILD)/src

# Wrapped netlists
	for unit in $(NETLIST_UNITS); do \
	  rtl=$$(grep "/$$unit\.sv$$" rtl/dy_imd_10b.f); \
	  test -n "$$rtl" || { echo "test-netlist: FAIL, $$unit is not in rtl/dy_imd_10b.f"; exit 1; }; \
	  $(PYTHON) syn/netlist_rename.py $(call netlist_of,$$unit) $(NETLIST_BUILD)/src/$${unit}_netlist.v \
	    $${unit}__ $$unit=$${unit}_netlist || exit 1; \
	  case " $(NETLIST_BESIDE) " in \
	    *" $$unit "*) mkdir -p $(NETLIST_BUILD)/replay_$$unit; \
	      beside="--beside"; replay=$(NETLIST_BUILD)/replay_$$unit/dy_netlist_replay_ports.svh ;; \
	    *) beside=""; replay="" ;; \
	  esac; \
	  $(PYTHON) syn/netlist_wrap.py $$beside $$rtl $(NETLIST_BUILD)/src/$${unit}_netlist.v $$unit \
	    $(NETLIST_BUILD)/src/$$unit.sv $$replay || exit 1; \
	done

# File list with the wrappers in place of the units' RTL
	awk -v units="$(NETLIST_UNITS)" -v src=$(NETLIST_BUILD)/src \
	  'BEGIN { n = split(units, list, " "); for (i = 1; i <= n; i++) swap[list[i] ".sv"] = list[i] } \
	   { file = $$0; sub(/.*\//, "", file) } \
	   file in swap { print src "/" swap[file] ".sv"; print src "/" swap[file] "_netlist.v"; next } \
	   { print }' rtl/dy_imd_10b.f > $(NETLIST_BUILD)/files.f
	printf '%s\n' $(NETLIST_CELLS) syn/models/*.sv >> $(NETLIST_BUILD)/files.f

# Verilator exits before the C++ compile, so the two peaks do not add up
	ulimit -v $(NETLIST_MEMORY) && /usr/bin/time -v -o $(NETLIST_BUILD)/verilate_time.txt \
	  $(VERILATOR) $(filter-out --binary,$(TB_FLAGS)) --cc --exe --main -Wno-SPECIFYIGN $(NETLIST_VFLAGS) \
	  $(TB_DEFINE_10b) --top-module dy_tb_top -f $(NETLIST_BUILD)/files.f -f dv/tb/tb.f \
	  -Mdir $(NETLIST_BUILD)/tb -o dy_tb_netlist > $(NETLIST_BUILD)/verilate.log 2>&1 || \
	  { tail -20 $(NETLIST_BUILD)/verilate.log; echo "test-netlist: FAIL, Verilator error or memory limit"; exit 1; }
	@$(call netlist_usage,Verilator,verilate)
	ulimit -v $(NETLIST_MEMORY) && /usr/bin/time -v -o $(NETLIST_BUILD)/compile_time.txt \
	  $(MAKE) --no-print-directory -C $(NETLIST_BUILD)/tb -f Vdy_tb_top.mk -j $(TB_JOBS) \
	  $(if $(TB_OPT),$(foreach opt,FAST SLOW GLOBAL,OPT_$(opt)=$(TB_OPT)),OPT_FAST=$(TB_OPT_FAST)) \
	  > $(NETLIST_BUILD)/compile.log 2>&1 || \
	  { tail -20 $(NETLIST_BUILD)/compile.log; echo "test-netlist: FAIL, C++ compile error or memory limit"; exit 1; }
	@$(call netlist_usage,C++ compile,compile)
	ulimit -v $(NETLIST_MEMORY) && TEST_ARGS="$(TEST_ARGS) $(foreach unit,$(NETLIST_BESIDE), \
	  +$(unit)_trace=$(NETLIST_BUILD)/$(unit)_trace.txt)" /usr/bin/time -v -o $(NETLIST_BUILD)/run_time.txt \
	  $(TB_RUN) $(NETLIST_BUILD)/tb/dy_tb_netlist $(NETLIST_TESTS) $(NETLIST_BUILD)/logs $(TB_KNOWN)
	@$(call netlist_usage,tests,run)

# Each beside unit must report its comparison with no mismatch in every log
	@status=0; for unit in $(NETLIST_BESIDE); do for log in $(NETLIST_BUILD)/logs/*.log; do \
	  grep -h "^$$unit beside: .*\(differs\|output mismatches\)" $$log; \
	  grep -q "^$$unit beside: 0 output mismatches" $$log || \
	    { echo "test-netlist: FAIL, $$unit netlist differs from its RTL or did not report ($$log)"; status=1; }; \
	done; done; exit $$status
	@echo "test-netlist: netlists of $(NETLIST_UNITS) from $(NETLIST_DIR)$(if $(NETLIST_BESIDE), (beside the RTL: $(NETLIST_BESIDE)))"

# =============================================================================
# Netlist replay in Icarus
# =============================================================================

# The trace of a beside unit is replayed on its netlist in Icarus, with the
# ASAP7 cell models of the platform in place of Verilator's evaluation of
# them. NETLIST_REPLAY_CYCLES stops the replay early (0 is the whole trace).
NETLIST_REPLAY_CYCLES ?= 0

netlist-replay-%:
	@test -n "$(RESET_CELLS)" || { echo "netlist-replay-$*: FAIL, no ASAP7 cell models"; exit 1; }
	@test -s $(NETLIST_BUILD)/$*_trace.txt && test -s $(NETLIST_BUILD)/replay_$*/dy_netlist_replay_ports.svh || \
	  { echo "netlist-replay-$*: FAIL, no trace, run make test-netlist NETLIST_BESIDE=$* first"; exit 1; }
	iverilog -g2012 -o $(NETLIST_BUILD)/replay_$*/sim -s dy_netlist_replay_tb -I $(NETLIST_BUILD)/replay_$* \
	  syn/tb/dy_netlist_replay_tb.sv $(NETLIST_BUILD)/src/$*_netlist.v $(RESET_CELLS) syn/models/*.sv \
	  > $(NETLIST_BUILD)/replay_$*/build.log 2>&1 || \
	  { tail -20 $(NETLIST_BUILD)/replay_$*/build.log; echo "netlist-replay-$*: FAIL, netlist does not compile"; exit 1; }
	vvp -n $(NETLIST_BUILD)/replay_$*/sim +trace=$(NETLIST_BUILD)/$*_trace.txt \
	  +cycles=$(NETLIST_REPLAY_CYCLES) | tee $(NETLIST_BUILD)/replay_$*/sim.log
	@grep -q "replay: PASS" $(NETLIST_BUILD)/replay_$*/sim.log

# =============================================================================
# Sequential cell models
# =============================================================================

# The models of syn/models/cells, renamed with the prefix nba_, run beside
# the platform's sequential cells in Icarus on random inputs, and every
# output must match at every nanosecond. Then shift registers of the cells
# of NETLIST_SEQ_CELLS must match an RTL shift register in Verilator, which
# the platform's models fail.
CELLS_BUILD := $(BUILD)/cells

.PHONY: test-cell-models

test-cell-models: TB_JOBS = 2
test-cell-models:
	@test -s "$(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v" || \
	  { echo "test-cell-models: FAIL, no ASAP7 sequential cell models"; exit 1; }
	rm -rf $(CELLS_BUILD) && mkdir -p $(CELLS_BUILD)
	sed 's/^module \([A-Za-z0-9]*_ASAP7_75t_R\)/module nba_\1/' $(NETLIST_SEQ_CELLS) > $(CELLS_BUILD)/nba.v
	iverilog -g2012 -o $(CELLS_BUILD)/sim -s dy_cell_models_tb syn/tb/dy_cell_models_tb.sv $(CELLS_BUILD)/nba.v \
	  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v > $(CELLS_BUILD)/build.log 2>&1 || \
	  { tail -20 $(CELLS_BUILD)/build.log; echo "test-cell-models: FAIL, models do not compile"; exit 1; }
	vvp -n $(CELLS_BUILD)/sim | tee $(CELLS_BUILD)/sim.log
	@grep -q "cell models: PASS" $(CELLS_BUILD)/sim.log
	$(VERILATOR) --binary --timing -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -j $(TB_JOBS) \
	  --top-module dy_cell_shift_tb syn/tb/dy_cell_shift_tb.sv $(NETLIST_SEQ_CELLS) \
	  -Mdir $(CELLS_BUILD)/shift -o sim > $(CELLS_BUILD)/shift.log 2>&1 || \
	  { tail -20 $(CELLS_BUILD)/shift.log; echo "test-cell-models: FAIL, Verilator error"; exit 1; }
	$(CELLS_BUILD)/shift/sim | tee $(CELLS_BUILD)/shift_sim.log
	@grep -q "cell shift: PASS" $(CELLS_BUILD)/shift_sim.log
