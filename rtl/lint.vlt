`verilator_config

// the package holds constants of the whole design, and one unit's build uses a part
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gt_pkg.sv"

// bound checkers sample the asynchronous reset in disable iff, which counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"
