`verilator_config

// Coverage exclusions, one group of files a line with its reason
coverage_off -file "*dv/*"                // testbench, reference model and stack model, not design
coverage_off -file "*rtl/*_checker.sv"    // bound assertion checkers, never synthesized
coverage_off -file "*rtl/lmc_cover_*.sv"  // cover modules, whose points are reported by name
