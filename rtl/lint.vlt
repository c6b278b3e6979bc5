`verilator_config
// the synchronizer chain is clocked normally and its last stage drives the
// asynchronous resets of the block, which is its purpose
lint_off -rule SYNCASYNCNET -file "*/bgl_reset_sync.sv"
