# =============================================================================
# top_own.tcl : synthesis of the top's own logic around the units
# =============================================================================

# Every unit is emptied to a black box under its own module name, so the
# netlist links against the unit netlists of make synth. Inputs come from
# the environment: TOP_VARIANT, TOP_UNITS, TOP_LIBS, TOP_DFF_LIB, TOP_OUT.
set variant $::env(TOP_VARIANT)
set top     dy_imd_$variant
set out     $::env(TOP_OUT)

yosys read_slang -D SYNTHESIS --keep-hierarchy --top $top -f rtl/dy_imd_$variant.f {*}[glob syn/models/*.sv]
yosys hierarchy -top $top

# =============================================================================
# Units as black boxes
# =============================================================================

yosys tee -q -o $out.modules ls
set handle [open $out.modules]
set modules [regexp -all -inline {\S+} [read $handle]]
close $handle

foreach unit $::env(TOP_UNITS) {
  set found [lsearch -all -inline -glob $modules "$unit\$$top.*"]
  if {[llength $found] != 1} {
    error "top_own.tcl: [llength $found] instances of $unit, expected one"
  }
  yosys blackbox =[lindex $found 0]
  yosys rename [lindex $found 0] $unit
  yosys chtype -map [lindex $found 0] $unit
}
yosys hierarchy -top $top

# =============================================================================
# Mapping to ASAP7
# =============================================================================

set dont_use {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $cell
}
set lib_args {}
foreach lib $::env(TOP_LIBS) {
  yosys read_liberty -overwrite -setattr liberty_cell -lib $lib
  lappend lib_args -liberty $lib
}

yosys synth -top $top -flatten -noabc
yosys dfflibmap -liberty $::env(TOP_DFF_LIB) {*}$dont_use
yosys abc {*}$lib_args {*}$dont_use -D 1739
yosys setundef -zero
yosys splitnets
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys insbuf -buf BUFx2_ASAP7_75t_R A Y
yosys tee -q -o $out.stat stat
yosys write_verilog -noattr -noexpr -nohex -nodec $out
