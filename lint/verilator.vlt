`verilator_config
// The assertion macros use rst_ni in disable iff next to the asynchronous resets
lint_off -rule SYNCASYNCNET
// The macro simulation models stamp out one shell per macro name in a single file
lint_off -rule DECLFILENAME -file "*syn/models/gd_model_macros.sv"
