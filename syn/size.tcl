# =============================================================================
# size.tcl : generic Yosys size check of one module
# =============================================================================

set top     $::env(SIZE_MODULE)
set variant $::env(SIZE_VARIANT)

# Macro models are read only to be emptied, so the RAMs count as macros
yosys read_slang -D SYNTHESIS --keep-hierarchy --top $top -f rtl/dy_imd_$variant.f {*}[glob syn/models/*.sv]
yosys hierarchy -top $top
yosys blackbox fakeram* fakeregfile*
yosys synth -flatten -noabc -top $top

# =============================================================================
# Counts
# =============================================================================

yosys tee -q -o $::env(SIZE_REPORT) stat
yosys tee -q -a $::env(SIZE_REPORT) select -count t:* t:\$scopeinfo %d
yosys tee -q -a $::env(SIZE_REPORT) select -count t:\$_*DFF*
yosys tee -q -a $::env(SIZE_REPORT) select -count t:fake*
