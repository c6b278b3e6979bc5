`verilator_config
// the package defines widths and helpers used by only some builds
lint_off -rule UNUSEDPARAM -file "*/bgl_pkg.sv"
