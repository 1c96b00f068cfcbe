rtl/ppl_pkg.sv
rtl/ppl_size_rom_pkg.sv
rtl/ppl_plan_pkg.sv
rtl/ppl_digit_reverse.sv
rtl/ppl_bank_map.sv
rtl/ppl_load_map.sv
rtl/ppl_load_window.sv
rtl/ppl_load.sv
