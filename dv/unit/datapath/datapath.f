rtl/ppl_pkg.sv
rtl/ppl_twiddle_rom_pkg.sv
rtl/ppl_twiddle.sv
rtl/ppl_butterfly_operand.sv
rtl/ppl_butterfly_cmul.sv
rtl/ppl_butterfly_rotate.sv
rtl/ppl_butterfly_scale.sv
rtl/ppl_butterfly_radix3.sv
rtl/ppl_butterfly_radix5.sv
rtl/ppl_butterfly_kernel.sv
rtl/ppl_butterfly_store.sv
rtl/ppl_butterfly.sv
rtl/ppl_bfp.sv
