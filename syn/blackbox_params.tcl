# =============================================================================
# blackbox_params.tcl : drop parameters of black-box instances
# =============================================================================

# A black box keeps its instance parameters, and the flow writes them into
# the netlist as #( ) overrides, which OpenSTA cannot read. The parameters
# of every cell of a SYNTH_BLACKBOXES module are removed after elaboration.
# Hierarchical synthesis sizes every module before it chooses the ones to
# keep, and stops on a black box without a size, so each black box is given
# a size of zero gates.
if {[info exists ::env(SYNTH_BLACKBOXES)] && $::env(SYNTH_BLACKBOXES) ne ""} {
  set dump $::env(RESULTS_DIR)/blackbox_params.il
  foreach module $::env(SYNTH_BLACKBOXES) {
    tee -q -o $dump dump t:$module
    set names {}
    set handle [open $dump]
    foreach line [split [read $handle] "\n"] {
      if {[regexp {^\s*parameter\s+\\(\S+)\s} $line -> name]} {
        lappend names $name
      }
    }
    close $handle
    foreach name [lsort -unique $names] {
      setparam -unset $name t:$module
    }
    setattr -mod -set gate_cost_equivalent 0 =$module
  }
}
