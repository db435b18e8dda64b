`verilator_config

// the package holds constants for units that a given top or build may not use
lint_off -rule UNUSEDPARAM -file "*/crs_pkg.sv"
// "abort" is a C++ library name only; the struct field keeps the specification's name
lint_off -rule SYMRSVDWORD -file "*/crs_pkg.sv"
// field functions take the polynomial as an int and use only its low m bits
lint_off -rule UNUSEDSIGNAL -file "*/crs_gf_pkg.sv" -match "*poly*"
// the edge copy of each reset samples the synchronized release on purpose
lint_off -rule SYNCASYNCNET -file "*/crs_reset_sync.sv"
// a context narrower than 384 bits a row indexes its rows with the 9-bit header bit number,
// which stays below the row width
lint_off -rule WIDTHTRUNC -file "*/crs_hdr_ctx.sv" -match "Bit extraction of var*requires*bit index, not 9 bits."
