[tasks]
ownership

[options]
mode prove
depth 8
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL --top ppl_formal_pool ppl_pkg.sv fakeram7_256x32.sv fakeram_512x8.sv ppl_sram_sp.sv ppl_buffer_pool_bank.sv ppl_buffer_pool.sv ppl_formal_pool.sv
prep -top ppl_formal_pool
check -assert

[files]
rtl/ppl_pkg.sv
syn/macros/fakeram7_256x32.sv
syn/macros/fakeram_512x8.sv
rtl/ppl_sram_sp.sv
rtl/ppl_buffer_pool_bank.sv
rtl/ppl_buffer_pool.sv
dv/formal/ppl_formal_pool.sv
