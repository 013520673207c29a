`verilator_config

// Macro columns past WIDTH are written with zeros and never read back.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/jnp_ram_*.sv" -match "*'wide_rdata'*"

// A checker file holds its checker modules together with their bind statements.
lint_off -rule DECLFILENAME -file "*rtl/sva/*.sv"

// Package constants serve every unit and the testbenches, so not each one is read by the RTL.
lint_off -rule UNUSEDPARAM -file "*rtl/common/jnp_*pkg.sv"

// The scratchpad row drops the low address bits, which select the bank.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/jnp_pkg.sv" -match "*'waddr'*"

// An empty named connection is how an output is marked as deliberately unused.
lint_off -rule PINCONNECTEMPTY

// The job interface's abort request keeps the register's name; it is a C++ keyword only to Verilator's output.
lint_off -rule SYMRSVDWORD -file "*rtl/common/jnp_job_if.sv" -match "*'abort'*"

// The magnitude sums arrive in index order and are counted, so the index is kept for the testbenches.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/jnp_mag_if.sv" -match "*'index'*"
