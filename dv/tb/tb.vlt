`verilator_config

// the upset campaign forces copies of voted flops and synchronizer flops
lint_off -rule MULTIDRIVEN -file "*/kk_tmr_copy.sv"
lint_off -rule MULTIDRIVEN -file "*/kk_reset_sync.sv"

// testbench functions take whole records and integers and read only some of their bits
lint_off -rule UNUSEDSIGNAL -file "*/dv/tb/*"
