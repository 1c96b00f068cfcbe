rtl/ppl_pkg.sv
rtl/ppl_size_rom_pkg.sv
rtl/ppl_plan_pkg.sv
rtl/ppl_bank_map.sv
rtl/ppl_fifo.sv
rtl/ppl_bfp_out_shift.sv
rtl/ppl_drain_convert.sv
rtl/ppl_drain_peak.sv
rtl/ppl_drain_index.sv
rtl/ppl_drain_window.sv
rtl/ppl_drain.sv
dv/unit/buffers/drain_ref_pkg.sv
