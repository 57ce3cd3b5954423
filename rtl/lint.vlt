`verilator_config

// Package constants and helper functions serve every unit; a build that
// leaves units out leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*/cz_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/cz_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/cz_sock_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/cz_sock_pkg.sv"
