`verilator_config

// Lint waivers, each with its reason

// A macro column is wider than the slice of the word that it holds, so the
// top bits of the last column are never read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ram/tio_ram_1r1w.sv" -match "*'rdata'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ram/tio_ram_1rw.sv" -match "*'rdata'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ram/tio_ram_1rw_tiles.sv" -match "*'rdata'*"
