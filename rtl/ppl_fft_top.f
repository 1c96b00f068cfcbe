rtl/ppl_pkg.sv
rtl/ppl_twiddle_rom_pkg.sv
rtl/ppl_sram_sp.sv
rtl/ppl_regs.sv
rtl/ppl_job_queue.sv
rtl/ppl_plan.sv
rtl/ppl_digit_reverse.sv
rtl/ppl_bank_map.sv
rtl/ppl_addr_gen.sv
rtl/ppl_twiddle.sv
rtl/ppl_butterfly.sv
rtl/ppl_bfp.sv
rtl/ppl_buffer_pool.sv
rtl/ppl_load.sv
rtl/ppl_compute.sv
rtl/ppl_drain.sv
rtl/ppl_completion.sv
rtl/ppl_dma.sv
rtl/ppl_fft_top.sv
