`verilator_config

// Package constants serve every build and tests, not all of them each unit
lint_off -rule UNUSEDPARAM -file "*rtl/common/bvx_pkg.sv"

// Every unit receives the whole configuration and reads only its own fields
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'cfg'*"

// Interfaces carry clock and reset for the checkers bound to them
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/bvx_*_if.sv" -match "*'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/bvx_*_if.sv" -match "*'rst_n'*"

// Initialization flags of the free lists are checked by the bound register checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/reg/bvx_reg.sv" -match "*_init_done'*"

// Lost-cell reservations are released by the credit scheduler's write-off, which needs no source
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/bvx_egress_status_if.sv" -match "*'skip_source'*"

