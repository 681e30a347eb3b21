`verilator_config

// Checkers take records whole and read only the fields their properties need.
// A checker port that is not read at all is still reported.
lint_off -rule UNUSEDSIGNAL -file "*_checker.sv" -match "Bits of *"

// The lint counts the reset named by disable iff as a synchronous use of it.
// The design alone has no such use, which the design lint checks.
lint_off -rule SYNCASYNCNET -file "*/lmc_top.sv" -match "*'lmc_top.core_rst_n'"
lint_off -rule SYNCASYNCNET -file "*/lmc_top.sv" -match "*'lmc_top.apb_rst_n'"

// A clock-seen flag takes its value at declaration because it records the
// first clock edge and so cannot be cleared by the reset it qualifies. The
// checkers are never synthesized.
lint_off -rule PROCASSINIT -file "*_checker.sv" -match "*'clk_seen'"
lint_off -rule PROCASSINIT -file "*_checker.sv" -match "*'pclk_seen'"
