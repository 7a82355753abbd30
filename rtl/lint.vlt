`verilator_config
// the package holds constants for every build and for the testbenches; a unit uses only some
lint_off -rule UNUSEDPARAM -file "*/kk_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/kk_pkg.sv"
// the cells' assertions sample the reset nets in disable iff, which Verilator counts as synchronous use
lint_off -rule SYNCASYNCNET -file "*/kk_reset_sync.sv"
lint_off -rule SYNCASYNCNET -file "*/kk_tmr_reg.sv"
