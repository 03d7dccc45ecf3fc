# =============================================================================
# elab.tcl : Yosys elaboration check of one variant
# =============================================================================

set variant $::env(VARIANT)
set top     dy_imd_$variant

yosys read_slang -D SYNTHESIS --keep-hierarchy --top $top -f rtl/$top.f {*}[glob syn/models/*.sv]
yosys hierarchy -check -top $top
yosys proc
yosys opt_clean

# Undriven or multiply driven nets and combinational loops
yosys check -assert

# No latch anywhere
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_*
yosys stat -top $top
