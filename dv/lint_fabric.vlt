`verilator_config

// Fabric lint around the stub tile. The packages' constants and the stub's
// ports are read inside the tiles, which the tile lints check with the same
// packages, so an unused one there is still reported.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/stub/cz_tile.sv"
lint_off -rule UNUSEDSIGNAL -file "*/stub/cz_tile.sv"
// The stub ties every output to zero, the link class enum included
lint_off -rule ENUMVALUE -file "*/stub/cz_tile.sv"
