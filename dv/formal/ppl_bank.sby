[tasks]
--pycode-begin--
for size in (12, 24, 36, 48, 60, 72, 96, 108, 120, 128):
  output(f"n{size}")
--pycode-end--

[options]
mode bmc
timeout 600
# the bank map is combinational, so one step covers it
depth 1

[engines]
smtbmc bitwuzla

[script]
--pycode-begin--
if task:
  size = int(task[1:])
  exponents = [0, 0, 0]
  for slot, factor in enumerate((2, 3, 5)):
    while size % factor == 0:
      size //= factor
      exponents[slot] += 1
  output("read_slang -DSYNTHESIS -DFORMAL --top ppl_formal_bank "
         + " ".join(f"-G P{factor}={value}" for factor, value in zip((2, 3, 5), exponents))
         + " ppl_pkg.sv ppl_size_rom_pkg.sv ppl_plan_pkg.sv ppl_bank_map.sv"
         + " ppl_formal_ref_pkg.sv ppl_formal_bank.sv")
--pycode-end--
prep -top ppl_formal_bank
check -assert

[files]
rtl/ppl_pkg.sv
rtl/ppl_size_rom_pkg.sv
rtl/ppl_plan_pkg.sv
rtl/ppl_bank_map.sv
dv/formal/ppl_formal_ref_pkg.sv
dv/formal/ppl_formal_bank.sv
