`verilator_config
// the synchronizer chain is clocked normally and its last stage drives the
// asynchronous resets of the block, which is its purpose
lint_off -rule SYNCASYNCNET -file "*/bgl_reset_sync.sv"
// the skew FIFO limit is a package constant read only by the diversity
// selector, which the single-path build does not contain
lint_off -rule UNUSEDPARAM -file "*/bgl_pkg.sv" -match "*SEL_FIFO_BITS*"
