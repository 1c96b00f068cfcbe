`verilator_config

// the package carries constants that only the testbench and the register header use
lint_off -rule UNUSEDPARAM -file "*rtl/ppl_pkg.sv"
// the generated table package names its own widths whether or not a reader uses them
lint_off -rule UNUSEDPARAM -file "*rtl/ppl_twiddle_rom_pkg.sv"
