rtl/ppl_pkg.sv
rtl/ppl_size_rom_pkg.sv
rtl/ppl_plan_pkg.sv
rtl/ppl_twiddle_rom_pkg.sv
rtl/ppl_addr_gen.sv
rtl/ppl_bank_map.sv
rtl/ppl_bfp.sv
rtl/ppl_bfp_out_shift.sv
rtl/ppl_bfp_range.sv
rtl/ppl_buffer_pool.sv
rtl/ppl_buffer_pool_bank.sv
rtl/ppl_butterfly_radix3.sv
rtl/ppl_butterfly_radix5.sv
rtl/ppl_butterfly_scale.sv
rtl/ppl_butterfly.sv
rtl/ppl_butterfly_cmul.sv
rtl/ppl_butterfly_kernel.sv
rtl/ppl_butterfly_operand.sv
rtl/ppl_butterfly_rotate.sv
rtl/ppl_butterfly_store.sv
rtl/ppl_completion.sv
rtl/ppl_compute.sv
rtl/ppl_digit_reverse.sv
rtl/ppl_dma.sv
rtl/ppl_dma_arbiter.sv
rtl/ppl_dma_read.sv
rtl/ppl_dma_split.sv
rtl/ppl_dma_write.sv
rtl/ppl_drain_index.sv
rtl/ppl_drain_window.sv
rtl/ppl_drain.sv
rtl/ppl_drain_convert.sv
rtl/ppl_drain_peak.sv
rtl/ppl_fifo.sv
rtl/ppl_job_queue.sv
rtl/ppl_job_queue_check.sv
rtl/ppl_load_map.sv
rtl/ppl_load_window.sv
rtl/ppl_load.sv
rtl/ppl_plan.sv
rtl/ppl_regs.sv
rtl/ppl_sram_sp.sv
rtl/ppl_twiddle.sv
rtl/ppl_fft_top.sv
