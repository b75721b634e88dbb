`verilator_config
// The assertion macros use rst_ni in disable iff next to the asynchronous resets
lint_off -rule SYNCASYNCNET
