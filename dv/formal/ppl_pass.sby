[tasks]
--pycode-begin--
for size in (12, 24, 36, 48, 60, 72, 96, 108, 120, 128):
  exponents = [0, 0, 0]
  for slot, factor in enumerate((2, 3, 5)):
    while size % (factor ** (exponents[slot] + 1)) == 0:
      exponents[slot] += 1
  for number in range((exponents[0] + 2) // 3 + exponents[1] + exponents[2]):
    output(f"n{size}_p{number}")
--pycode-end--

[options]
mode bmc
timeout 600
--pycode-begin--
if task:
  size, number = (int(field) for field in task[1:].split("_p"))
  exponents = [0, 0, 0]
  for slot, factor in enumerate((2, 3, 5)):
    while size % (factor ** (exponents[slot] + 1)) == 0:
      exponents[slot] += 1
  twos = (exponents[0] + 2) // 3
  if number < twos:
    groups = (size + 7) // 8
  elif number < twos + exponents[1]:
    groups = size // 6
  else:
    groups = size // 5
  # reset, start, the pass itself, the start-up allowance of the harness and two cycles after it
  output(f"depth {groups + 10 + 4}")
--pycode-end--

[engines]
smtbmc bitwuzla

[script]
--pycode-begin--
if task:
  size, number = (int(field) for field in task[1:].split("_p"))
  exponents = [0, 0, 0]
  for slot, factor in enumerate((2, 3, 5)):
    while size % (factor ** (exponents[slot] + 1)) == 0:
      exponents[slot] += 1
  output("read_slang -DSYNTHESIS -DFORMAL --top ppl_formal_pass "
         + " ".join(f"-G P{factor}={value}" for factor, value in zip((2, 3, 5), exponents))
         + f" -G Pass={number}"
         + " ppl_pkg.sv ppl_size_rom_pkg.sv ppl_plan_pkg.sv ppl_bank_map.sv ppl_addr_gen.sv"
         + " ppl_formal_ref_pkg.sv ppl_formal_pass.sv")
--pycode-end--
prep -top ppl_formal_pass
check -assert

[files]
rtl/ppl_pkg.sv
rtl/ppl_size_rom_pkg.sv
rtl/ppl_plan_pkg.sv
rtl/ppl_bank_map.sv
rtl/ppl_addr_gen.sv
dv/formal/ppl_formal_ref_pkg.sv
dv/formal/ppl_formal_pass.sv
