`verilator_config
// the package defines widths and helpers used by only some builds
lint_off -rule UNUSEDPARAM -file "*/bgl_pkg.sv"
// the synchronizer chain is clocked normally and its last stage drives the
// asynchronous resets of the block, which is its purpose
lint_off -rule SYNCASYNCNET -file "*/bgl_reset_sync.sv"
