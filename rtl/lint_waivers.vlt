`verilator_config

// the synchronizer's last flop is the asynchronous reset of the whole block, which is its purpose
lint_off -rule SYNCASYNCNET -file "*rtl/common/pfd_rst_sync.v"
