// =============================================================================
// dy_model.vlt : lint waivers of the reference model
// =============================================================================

`verilator_config

// Class members are written and read through handles, which lint does not follow
lint_off -rule UNDRIVEN -file "*dv/model/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/model/*"

// Model arithmetic is done in int and longint, so record fields widen on purpose
lint_off -rule WIDTHEXPAND -file "*dv/model/*"

// The package includes several files, each holding a few classes
lint_off -rule DECLFILENAME -file "*dv/model/*"

// The model uses only part of the shared package
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/dy_pkg.sv"
