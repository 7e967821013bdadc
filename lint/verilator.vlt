`verilator_config

// Lint waivers, each with its reason

// A macro column is wider than the slice of the word that it holds, so the
// top bits of the last column are never read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ram/tio_ram_1r1w.sv" -match "*'rdata'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ram/tio_ram_1rw.sv" -match "*'rdata'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ram/tio_ram_1rw_tiles.sv" -match "*'rdata'*"

// The trigger has no tiled memory, so the package's setting for a kind
// picked by the tiled wrapper goes unused there.
lint_off -rule UNUSEDPARAM -file "*rtl/ram/tio_ram_pkg.sv" -match "*'KIND_AUTO'*"
