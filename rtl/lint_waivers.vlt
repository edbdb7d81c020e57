`verilator_config

// The package holds the constants of both builds, and each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/common/lbg_pkg.sv"

// Each lbg_recip instance reads only the seed table of its own function
lint_off -rule UNUSEDPARAM -file "*rtl/common/lbg_recip_seed_pkg.sv"
