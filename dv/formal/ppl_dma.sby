[tasks]
read
write
bursts
--pycode-begin--
for stride in (1, 2, 3, 4):
  output(f"samples_s{stride}")
output("samples_wide")
--pycode-end--

[options]
mode bmc
timeout 600
read: depth 16
write: depth 16
bursts: depth 14
--pycode-begin--
if task.startswith("samples"):
  output("depth 13")
--pycode-end--

[engines]
abc bmc3

[script]
--pycode-begin--
sources = ("ppl_pkg.sv ppl_fifo.sv ppl_dma_arbiter.sv ppl_dma_split.sv ppl_dma_read.sv"
           " ppl_dma_write.sv ppl_dma.sv ppl_formal_dma.sv")
# one side and one or two property groups per task, to keep each unrolling small
groups = {"read": "-G WriteSide=0 -G Bursts=0 -G Strobes=0 -G Addresses=0",
          "write": "-G ReadSide=0 -G Bursts=0 -G Strobes=0 -G Addresses=0",
          "bursts": "-G ReadSide=0 -G Handshakes=0 -G Strobes=0 -G Addresses=0 -G MaxBursts=2"}
if task.startswith("samples"):
  # Strides 1 to 4 get a task each. Strides 5 to 8 give every lane pattern of a wide stride,
  # and a larger one only adds a larger value to the word address.
  low, high = (5, 8) if task == "samples_wide" else (int(task.split("_s")[1]),) * 2
  stride = f"-G MinStride={low} -G MaxStride={high}"
  options = ("-G ReadSide=0 -G Handshakes=0 -G Bursts=0 -G NumWriters=1 -G MaxBursts=2"
             f" {stride} -G AddressBits=10 -G MaxBeats=8")
else:
  options = groups[task]
output(f"read_slang -DSYNTHESIS -DFORMAL --top ppl_formal_dma {options} {sources}")
--pycode-end--
prep -top ppl_formal_dma
check -assert

[files]
rtl/ppl_pkg.sv
rtl/ppl_fifo.sv
rtl/ppl_dma_arbiter.sv
rtl/ppl_dma_split.sv
rtl/ppl_dma_read.sv
rtl/ppl_dma_write.sv
rtl/ppl_dma.sv
dv/formal/ppl_formal_dma.sv
