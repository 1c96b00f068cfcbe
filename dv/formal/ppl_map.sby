[tasks]
--pycode-begin--
for kind in ("load", "drain"):
  for size in (12, 24, 36, 48, 60, 72, 96, 108, 120, 128):
    output(f"{kind}_n{size}")
for task in ("load_stall_n12", "drain_stall_n12", "drain_stall_n36"):
  output(task)
--pycode-end--

[options]
mode bmc
timeout 600
--pycode-begin--
# stall cycles allowed in the run
stall_limits = {"load_stall_n12": 4, "drain_stall_n12": 4, "drain_stall_n36": 8}
if task:
  kind, size = task.split("_n")
  kind = kind.split("_")[0]
  beats = int(size) // 4
  # reset, the load's three setup cycles, every beat, the harness latency allowance and two more
  output(f"depth {(beats + 16 if kind == 'load' else beats + 13) + stall_limits.get(task, 0)}")
--pycode-end--

[engines]
smtbmc bitwuzla

[script]
--pycode-begin--
stall_limits = {"load_stall_n12": 4, "drain_stall_n12": 4, "drain_stall_n36": 8}
if task:
  kind, size = task.split("_n")
  kind = kind.split("_")[0]
  size = int(size)
  exponents = [0, 0, 0]
  for slot, factor in enumerate((2, 3, 5)):
    while size % (factor ** (exponents[slot] + 1)) == 0:
      exponents[slot] += 1
  design = {"load": "ppl_digit_reverse.sv ppl_load_map.sv",
            "drain": "ppl_fifo.sv ppl_drain_index.sv"}[kind]
  # Free beat timing makes every counter symbolic, so only a few small runs stall, within a
  # budget of stall cycles.
  limit = stall_limits.get(task, 0)
  stalls = f"-G Stalls=1 -G StallLimit={limit}" if limit else "-G Stalls=0"
  # the 36-point drain stalls in one run, long enough to fill the output queue
  if task == "drain_stall_n36":
    stalls += " -G OneStallRun=1"
  fixed = "-G Interleave=0 " + stalls if kind == "load" else stalls
  output(f"read_slang -DSYNTHESIS -DFORMAL --top ppl_formal_{kind} {fixed} "
         + " ".join(f"-G P{factor}={value}" for factor, value in zip((2, 3, 5), exponents))
         + " ppl_pkg.sv ppl_size_rom_pkg.sv ppl_plan_pkg.sv ppl_bank_map.sv " + design
         + f" ppl_formal_ref_pkg.sv ppl_formal_{kind}.sv")
  output(f"prep -top ppl_formal_{kind}")
--pycode-end--
check -assert

[files]
rtl/ppl_pkg.sv
rtl/ppl_size_rom_pkg.sv
rtl/ppl_plan_pkg.sv
rtl/ppl_bank_map.sv
rtl/ppl_digit_reverse.sv
rtl/ppl_load_map.sv
rtl/ppl_fifo.sv
rtl/ppl_drain_index.sv
dv/formal/ppl_formal_ref_pkg.sv
dv/formal/ppl_formal_load.sv
dv/formal/ppl_formal_drain.sv
