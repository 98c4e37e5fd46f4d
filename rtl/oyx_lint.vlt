`verilator_config

// Shared constants of the package are not all used by every build
lint_off -rule UNUSEDPARAM -file "*rtl/oyx_pkg.sv"

// The W slot, occasion and kill fields of a filter row are spent by the fold
// in oyx_wht, so the filter store does not read them
lint_off -rule UNUSEDSIGNAL -file "*rtl/oyx_fbuf.sv" -match "*'wr_i'*"
