`verilator_config

// the shared package serves every unit, and a unit build reads only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/kk_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/kk_pkg.sv"
