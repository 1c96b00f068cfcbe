# Poplar-FFT

Poplar-FFT is a run-time-sized complex DFT engine for the 5G NR uplink. Software posts 32-byte descriptors on a ring in memory, and the engine loads each job's 16-bit I/Q samples over an AXI4 master, transforms them in block floating point and writes the output with one block exponent and a 16-byte completion record. One clock drives the block, which targets 614.4 MHz on ASAP7.

```
            AXI4-Lite                                                          irq_o
               |                                                                 ^
          +----v-----+  cfg   +-----------+  job  +------+        +------------+  |
          | ppl_regs |------->| ppl_job_  |------>| ppl_ |------->| ppl_load   |  |
          |          |<-------| queue     |       | plan |        | 2 contexts |  |
          +----------+ status +-----------+       +------+        +------------+  |
               ^                 |  descriptor reads      sample reads |  |tokens |
               |                 v                                     v  |       |
          +----+--------+   +---------------------------------------------+       |
          | ppl_        |<--| ppl_dma  AXI4 128-bit master, 8 reads and    |       |
          | completion  |-->|          8 writes outstanding               |------> AXI4
          +-------------+   +---------------------------------------------+
               ^   ^ results               ^ output writes
               |   +-----------------------+--------------+
               |                                          |
               |          +-------------+           +-----+------+
               +----------| ppl_compute |---------->| ppl_drain  |
                          | passes      |           | s_out,     |
                          +------+------+           | peak       |
                                 |                  +-----+------+
          +----------------------v------------------------v------------+
          | ppl_buffer_pool   4 buffers x 8 banks of ppl_sram_sp        |
          +-------------------------------------------------------------+
   inside ppl_compute: ppl_addr_gen, ppl_bank_map, ppl_twiddle, ppl_butterfly, ppl_bfp
```

The interface, register map, descriptor and record layouts, and the exact arithmetic are in `doc/interface.rst`. The unit structure and pipeline latencies are in `doc/microarchitecture.rst`, and the review of the plan is in `doc/design_review.rst`. Software uses the register header `sw/ppl_regs.h`.

## Features

- Power-of-two FFTs of 128 to 4,096 points, forward and inverse, through a radix-2 or radix-4 first pass and radix-8 passes.
- Dynamic block-floating-point scaling from an OR peak per pass, with convergent rounding everywhere and an output shift taken from the range of the final words, so no dynamic job saturates.
- Completion records with block exponent, true peak magnitude, saturation count, tag and a phase bit, in descriptor order.
- Descriptor checks that reject illegal sizes, modes, schedules, strides and addresses without any bus transfer.
- Load, compute and drain of different jobs at the same time, with a 14-cycle pass turnaround and no gap between jobs in compute.
- AXI4 bursts of up to 16 beats with eight reads and eight writes outstanding. An R or B error ends only its own job, and failed record writes are reported through `CRING_PROD`, `ERR_STATUS` and `ERR_COUNT`.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with NumPy, and the OpenROAD flow in `$FLOW_HOME` for synthesis.

```
make lint test elab mutants
```

This is the command that CI runs through `.ci/run`. `make test` runs the unit testbenches under `dv/unit/`, the reference model's self-check, every top-level test with its fixed seed and the accuracy run. `make mutants` applies each deliberate fault of `dv/mutants/mutants.tsv` to a copy of the RTL and checks that its test fails. Other targets are `make accuracy`, `make accuracy-model` and `make synth`.

## Measured results

| figure | result | target | make target |
|---|---|---|---|
| Gaussian SQNR, 12 dB below full scale, lowest job per size | 81.5 dB (512 forward) to 85.7 dB (2,048 forward) | 76 dB | `make accuracy` |
| bin-centred full-scale tone SQNR, lowest | 97.6 dB | 70 dB | `make accuracy` |
| half-bin full-scale tone SQNR, for information | 63.6 dB at 4,096 points to 73.5 dB at 512 points | none | `make accuracy` |
| Parseval ratio, Gaussian jobs | within 1 +/- 6.0e-6 | 1 +/- 3.2e-4 | `make accuracy` |
| pass turnaround, last read to first read | 14 cycles | 15 cycles (budget of the plan) | `make test-top` (perf) |
| four 4,096-point FFTs, doorbell to the fourth record's B, 100-cycle memory | 10,661 cycles | none stated for this run | `make test-top` (perf) |
| gap in compute between jobs already loaded | none (1 cycle from last read to first read) | none | `make test-top` (perf) |
| worst setup slack after synthesis, slow corner, 1,627.6 ps clock, before placement | +249 ps | 0 ps or more | `make synth` |
| cells after synthesis, including 96 SRAM macros | 277,005 | none | `make synth` |
| area after synthesis | 63,609 um^2 | none | `make synth` |

The synthesis figures come from the stock OpenROAD flow with ideal clocks and no wires, and the asynchronous reset is left untimed until placement, so they are not sign-off figures.

## Known issues

- Transform precoding sizes (12 to 3,240 points) are not built. Radix-3 and radix-5 kernels, the 729- and 125-point tables, the Good-Thomas maps, the load window and drain reorder buffer that they need are missing, and such jobs complete with `NOT_SUPPORTED`.
- Fixed and unscaled scaling modes are not enabled at the top, so those jobs complete with `NOT_SUPPORTED`. The datapath and the reference model already carry their arithmetic.
- Strides other than 1 and the `FENCE` bit are not built, and such jobs complete with `NOT_SUPPORTED`.
- The throughput target (four 4,096-point FFTs and a 3,240-point IDFT in 14,000 cycles) and the small-job target (12-point IDFTs at one per 96 cycles) need the precoding path and have not been measured.
- Coverage and formal targets are not built. The SymbiYosys proof of conflict-free addressing up to 120 points needs the mixed-radix addressing. Until then the bank mapping is checked by exhaustive simulation of every power-of-two pass in `make test-addr`.
- The descriptor queue keeps one descriptor fetch outstanding, about eight descriptors per memory round trip.
- The drain takes one job at a time and leaves about 20 idle cycles between jobs.
- The load supports only power-of-two sizes at stride 1 and two contexts. Eight 128-point loads at 100-cycle latency take about 73 cycles each.
- `make pnr` is not set up, and no gate-level simulation has been run.
- Two planted faults of `dv/mutants/mutants.tsv` are waived (m10 and m29), each with its reason in the table. Three more (m15, m23, m26) are proved equivalent by eqy instead of being caught by a test.
