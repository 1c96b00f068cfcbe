[tasks]
completion_ring completion
completion_order completion
completion_progress completion
queue_order queue
queue_progress queue
fence fence_files
fence_cover fence_files

[options]
completion_ring: mode bmc
completion_ring: depth 16
completion_order: mode bmc
completion_order: depth 11
completion_progress: mode bmc
completion_progress: depth 20
queue_order: mode bmc
queue_order: depth 23
queue_progress: mode bmc
queue_progress: depth 24
fence: mode bmc
fence: depth 12
fence_cover: mode cover
fence_cover: depth 12
timeout 600

[engines]
smtbmc yices

[script]
completion_ring: read_slang -DSYNTHESIS -DFORMAL --top ppl_formal_order_completion -G Proof=1 ppl_pkg.sv ppl_fifo.sv ppl_completion.sv ppl_formal_order_records.sv ppl_formal_order_completion.sv
completion_order: read_slang -DSYNTHESIS -DFORMAL --top ppl_formal_order_completion -G Proof=2 ppl_pkg.sv ppl_fifo.sv ppl_completion.sv ppl_formal_order_records.sv ppl_formal_order_completion.sv
completion_progress: read_slang -DSYNTHESIS -DFORMAL --top ppl_formal_order_completion -G Proof=3 -G BusLatency=1 -G SoftwareLatency=1 -G RecordBound=8 ppl_pkg.sv ppl_fifo.sv ppl_completion.sv ppl_formal_order_records.sv ppl_formal_order_completion.sv
completion: prep -top ppl_formal_order_completion
queue_order: read_slang -DSYNTHESIS -DFORMAL --top ppl_formal_order_queue ppl_pkg.sv ppl_fifo.sv ppl_job_queue_check.sv ppl_job_queue.sv ppl_formal_order_queue.sv
queue_progress: read_slang -DSYNTHESIS -DFORMAL --top ppl_formal_order_queue -G BusLatency=2 -G QueueBound=12 ppl_pkg.sv ppl_fifo.sv ppl_job_queue_check.sv ppl_job_queue.sv ppl_formal_order_queue.sv
queue: prep -top ppl_formal_order_queue
fence_files: read_slang -DSYNTHESIS -DFORMAL --top ppl_formal_order_fence -G BusLatency=2 -G FenceBound=3 ppl_pkg.sv ppl_size_rom_pkg.sv ppl_plan_pkg.sv ppl_bank_map.sv ppl_digit_reverse.sv ppl_fifo.sv ppl_load_map.sv ppl_load_window.sv ppl_load.sv ppl_completion.sv ppl_formal_ref_pkg.sv ppl_formal_order_records.sv ppl_formal_order_fence.sv
fence_files: prep -top ppl_formal_order_fence
check -assert
# the FIFO memories become registers, and the unused rows of a three-entry FIFO are left free
memory_map
setundef -undriven -anyseq
opt -fast

[files]
completion:
rtl/ppl_pkg.sv
rtl/ppl_fifo.sv
rtl/ppl_completion.sv
dv/formal/ppl_formal_order_records.sv
dv/formal/ppl_formal_order_completion.sv
queue:
rtl/ppl_pkg.sv
rtl/ppl_fifo.sv
rtl/ppl_job_queue_check.sv
rtl/ppl_job_queue.sv
dv/formal/ppl_formal_order_queue.sv
fence_files:
rtl/ppl_pkg.sv
rtl/ppl_size_rom_pkg.sv
rtl/ppl_plan_pkg.sv
rtl/ppl_bank_map.sv
rtl/ppl_digit_reverse.sv
rtl/ppl_fifo.sv
rtl/ppl_load_map.sv
rtl/ppl_load_window.sv
rtl/ppl_load.sv
rtl/ppl_completion.sv
dv/formal/ppl_formal_ref_pkg.sv
dv/formal/ppl_formal_order_records.sv
dv/formal/ppl_formal_order_fence.sv
