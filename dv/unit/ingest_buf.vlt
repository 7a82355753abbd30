`verilator_config

// the shared package serves every unit, and a unit build reads only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/kk_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/kk_pkg.sv"

// the reference classes share one package, and the harness reads their members directly
lint_off -rule DECLFILENAME -file "*dv/unit/tb_ingest_buf_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/tb_ingest_buf_pkg.sv"

// the harness passes channel indices and rows as int and uses only their low bits
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/tb_ingest_buf_env.sv"

// the cycle engine counts cycles with blocking assignments in its clocked process
lint_off -rule BLKSEQ -file "*dv/unit/tb_ingest_buf_env.sv"
