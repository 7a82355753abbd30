`verilator_config

// the report reads the design's points only, and counters in testbench loops slow every run
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*"
