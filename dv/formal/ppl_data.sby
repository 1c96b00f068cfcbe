[tasks]
pool_bank bank_files
load_peak load_files
load_peak_cover load_files
winograd winograd_files

[options]
pool_bank: mode bmc
pool_bank: depth 8
load_peak: mode bmc
load_peak: depth 20
load_peak_cover: mode cover
load_peak_cover: depth 20
winograd: mode bmc
winograd: depth 8
timeout 600
# yosys sim writes the trace from the witness, because smtbmc takes minutes to dump the load
bank_files: vcd_sim on
load_files: vcd_sim on
# yosys sim hangs when it replays the kernel witness, while smtbmc dumps it in a second
winograd_files: vcd_sim off

[engines]
smtbmc bitwuzla

[script]
bank_files: read_slang -DSYNTHESIS -DFORMAL --top ppl_formal_pool_bank ppl_pkg.sv fakeram7_256x32.sv fakeram_512x8.sv ppl_sram_sp.sv ppl_buffer_pool_bank.sv ppl_formal_pool_bank.sv
bank_files: hierarchy -top ppl_formal_pool_bank
load_files: read_slang -DSYNTHESIS -DFORMAL --top ppl_formal_load_peak ppl_pkg.sv ppl_size_rom_pkg.sv ppl_plan_pkg.sv ppl_bank_map.sv ppl_digit_reverse.sv ppl_fifo.sv ppl_load_map.sv ppl_load_window.sv ppl_load.sv ppl_formal_ref_pkg.sv ppl_formal_load_peak.sv
load_files: hierarchy -top ppl_formal_load_peak
winograd_files: read_slang -DSYNTHESIS -DFORMAL --top ppl_formal_winograd ppl_pkg.sv ppl_butterfly_scale.sv ppl_butterfly_radix3.sv ppl_butterfly_radix5.sv ppl_formal_winograd.sv
winograd_files: hierarchy -top ppl_formal_winograd
# every x that the frontend leaves becomes a free value in each cycle before opt can pick a side
proc
setundef -anyseq
prep
check -assert

[files]
rtl/ppl_pkg.sv
bank_files:
syn/macros/fakeram7_256x32.sv
syn/macros/fakeram_512x8.sv
rtl/ppl_sram_sp.sv
rtl/ppl_buffer_pool_bank.sv
dv/formal/ppl_formal_pool_bank.sv
load_files:
rtl/ppl_size_rom_pkg.sv
rtl/ppl_plan_pkg.sv
rtl/ppl_bank_map.sv
rtl/ppl_digit_reverse.sv
rtl/ppl_fifo.sv
rtl/ppl_load_map.sv
rtl/ppl_load_window.sv
rtl/ppl_load.sv
dv/formal/ppl_formal_ref_pkg.sv
dv/formal/ppl_formal_load_peak.sv
winograd_files:
rtl/ppl_butterfly_scale.sv
rtl/ppl_butterfly_radix3.sv
rtl/ppl_butterfly_radix5.sv
dv/formal/ppl_formal_winograd.sv
