`verilator_config
// Lint waivers for the shipped builds, each with its reason

// Table sizes in the package are read by the testbench and the reference
// model, not by the RTL, which works with the index widths.
lint_off -rule UNUSEDPARAM -file "*rtl/hs_pkg.sv" -match "*_ENTRIES*"

// MSHR_TARGETS sizes the target lists of MSHR merging, which is specified
// but not built yet; the parameter stays so the builds keep one definition.
lint_off -rule UNUSEDPARAM -file "*rtl/hs_pkg.sv" -match "*MSHR_TARGETS*"
