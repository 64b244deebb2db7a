`verilator_config

// Waive the unused package parameters when the soft decoder is linted alone. The
// whole top uses them, and its lint does not read this file.
lint_off -rule UNUSEDPARAM -file "*rtl/ks_pkg.sv"
