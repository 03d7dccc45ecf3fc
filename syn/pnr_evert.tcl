# =============================================================================
# pnr_evert.tcl : black-box instances turned into ports for layout
# =============================================================================

# A part of a unit is laid out without its large submodules, which have
# layout runs of their own. Every instance of a SYNTH_BLACKBOXES module is
# removed and its connections become ports of the part, so the paths to and
# from it are timed against the port delays of the constraint file.
foreach module $::env(SYNTH_BLACKBOXES) {
  expose -evert t:$module
}
