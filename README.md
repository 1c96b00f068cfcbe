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

## Release 1.0

This is release 1.0. Its RTL is that of commit 36a49f6, and later commits change only the testbench, the documents, the register header, the synthesis constraints and the synthesis and layout scripts. `make synth` and `make gls` last ran on commit 2da546c, whose whole-top SDC times `rst_ni` like every other input. It holds every feature listed below, and no known data corruption or hang remains. Every unit of `PNR_UNITS` has a layout row of the current RTL or a listed miss after at least two attempts, and five of the fifteen are misses (Layout and Known issues).

## Features

- Power-of-two FFTs of 128 to 4,096 points and all 53 transform-precoding sizes 12 * 2^a * 3^b * 5^c up to 3,240 points, forward and inverse. Sizes are split by the Good-Thomas mapping into a 2-group of radix-2, -4 and -8 passes, a 3-group of Winograd radix-3 passes and a 5-group of Winograd radix-5 passes, with twiddles only inside a group.
- Conflict-free banked addressing for every pass of every size, with a load window and a drain reorder window that carry the Good-Thomas input and output maps at up to four samples a cycle.
- Dynamic block-floating-point scaling with an output shift taken from the range of the final words, so no dynamic job saturates. Fixed per-pass schedules from the descriptor and unscaled mode, with saturation counted.
- Convergent rounding at every point that drops bits, and 18-bit twiddle tables for 4,096, 729 and 125 points rounded to nearest.
- Completion records with block exponent, true peak magnitude, saturation count, tag and a phase bit, in descriptor order.
- Descriptor checks that reject illegal sizes, modes, schedules, strides and addresses without any bus transfer.
- Strided gather and scatter at every stride from 1 to 65,535, with write strobes only on the job's own samples, and a ``FENCE`` bit that holds a job's input until every earlier record is written.
- Load, compute and drain of different jobs at the same time, with a 14-cycle pass turnaround, no gap between jobs in compute and an overlapped drain.
- AXI4 bursts of up to 16 beats with eight reads and eight writes outstanding, two descriptor fetches and up to eight record writes in flight. An R or B error ends only its own job, and failed record writes are reported through `CRING_PROD`, `ERR_STATUS` and `ERR_COUNT`.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys and eqy, Python 3 with NumPy, the OpenROAD flow in `$FLOW_HOME` for synthesis and layout, and Icarus Verilog for `make gls`.

```
make -j4 --output-sync=target lint elab formal coverage
make mutants MUTANT_JOBS=6
```

These are the commands that CI runs through `.ci/run`. On a clean clone with an empty HOME, `.ci/run` took 27 minutes 18 seconds on an eight-core machine with nothing else running (commit d416960), within the half hour that CI aims at. On commit 2da546c it took 14 minutes 50 seconds on an eight-core machine, beside the Icarus compile and runs of `make gls`. `make coverage` runs `make test` with coverage instrumentation and then merges and checks the data, so the suite runs once. `make test` runs the unit testbenches under `dv/unit/`, the reference model's self-check, every top-level test with its fixed seed, including the throughput and small-job measurements of the `perf` test, and the accuracy run. The testbench is constrained-random, and its `randomize()` calls need the z3 solver. `make formal` runs the SymbiYosys proofs of `doc/formal.rst` and their simulation. `make mutants` applies each deliberate fault of `dv/mutants/mutants.tsv` to a copy of the RTL and checks that its test fails, or proves it equivalent, either because both copies elaborate to an identical netlist or with eqy. `doc/verification.rst` is the test plan.

Outside CI, `make regress SEEDS=n COVERAGE=` runs every top-level test, or those named in `REGRESS_TESTS`, on n fresh seeds without coverage instrumentation, `make synth` synthesizes the whole top, `make pnr` lays out each unit of `PNR_UNITS` (`make pnr-<module>` one of them, `make pnr-table` the table below) and `make gls` runs the synthesized netlist (`make gls-rtl` runs the same testbench on the RTL in Verilator). Other targets are `make accuracy` and `make accuracy-model`. Every target writes under `build`, or under the folder given as `BUILD=<dir>` on the make command line.

## Measured results

A figure whose row names no commit comes from `.ci/run` on commit 2da546c, whose RTL is that of commit 36a49f6.

| figure | result | target | make target |
|---|---|---|---|
| Gaussian SQNR, 12 dB below full scale, lowest job, power-of-two sizes | 81.2 dB (1,024 inverse) | 76 dB | `make accuracy` |
| Gaussian SQNR, 12 dB below full scale, lowest job, precoding sizes | 80.2 dB (2,400 forward) | 72 dB | `make accuracy` |
| bin-centred full-scale tone SQNR, lowest | 97.6 dB (power of two), 89.0 dB (144 points, precoding) | 70 dB | `make accuracy` |
| half-bin full-scale tone SQNR, for information | 63.6 dB at 4,096 points | none | `make accuracy` |
| Parseval ratio, 236 Gaussian jobs of the reference model (commit 4471166) | within 1 +/- 3.74e-5 | 1 +/- 3.2e-4 | `make accuracy-model` |
| four 4,096-point FFTs and one 3,240-point IDFT, doorbell to the last record's B, 100-cycle memory | 13,933 cycles | 14,000 cycles | `make test-top` (perf) |
| 12-point IDFT jobs with eight queued (software keeps eight jobs posted whose records have not yet returned, on the 100-cycle memory of the throughput row), mean interval between records | 64.2 cycles | 96 cycles | `make test-top` (perf) |
| mix of 12- to 48-point jobs in both directions, for information | 70.7 cycles per job | none | `make test-top` (perf) |
| pass turnaround, last read to first read, every radix | 14 cycles | 15 cycles (budget of the plan) | `make test-top` (perf) |
| gap in compute between jobs already loaded | 1 cycle | none | `make test-top` (perf) |
| drain idle cycles inside one job, W always ready | 0 (power of two), 3 (2^a * 3^b), 11 (with 5^c) | 0 | `make test-buffers-drain` |
| drain idle cycles between back-to-back 12-point jobs | at most 2 | 3 (drain testbench) | `make test-buffers-drain` |
| client rate at strides 1 to 4, load and output | one beat a cycle, except the precoding drain losses above | one beat a cycle | `make test-top` (stride_rate) |
| rate at strides of 5 or more, L-cycle memory | 8 samples per (L + 1) cycles (load), per (L + 2) cycles (output) | the specification's bound | `make test-top` (stride_rate), `make test-dma-rate` |
| top-level tests on fresh seeds, 3 per test, on the release RTL (commit 6fdfaef) | 111 runs of 37 tests, 108 passed, 3 known issues (`stride_rate` on the known drain loss), 0 failed | no failure outside the known issues | `make regress SEEDS=3 COVERAGE=` |
| the reset, error, aliasing and back-pressure tests on 6 more fresh seeds each (commit 6fdfaef) | 42 runs of `reset_cut`, `drain_error`, `twin_error`, `in_place`, `overlap_inputs`, `interleaved_outputs` and `backpressure`, 42 passed | no failure | `make regress SEEDS=6 COVERAGE= REGRESS_TESTS=...` |
| the register and ring latency tests on 8 fresh seeds each, after their latencies became checks against the specification (commit 5dc50b7) | 24 runs of `read_update`, `status_race` and `ring_indices`, 24 passed | no failure | `make regress SEEDS=8 COVERAGE= REGRESS_TESTS=...` |
| top-level tests on fresh seeds, 40 per test (commit 84f051e, before the known-failure match and the kernel's port registers) | 968 runs, 928 passed, 40 failed, every failure `stride_rate` on the known drain loss | no failure outside the known issues | `make regress SEEDS=40 COVERAGE=` |
| line and branch coverage, unit and top-level suites merged | 99.3 % of lines, 99.5 % of branches | 90 % | `make coverage` |
| cover points of the test plan | 336 of 336 bins hit | every bin | `make coverage` |
| worst setup slack after synthesis, slow corner, 1,627.6 ps clock, before placement (commit 2da546c) | +249.3 ps | 0 ps or more | `make synth` |
| worst setup slack of the paths from `rst_ni` after synthesis: recovery, the register port's READYs and the FIFO pushes (commit 2da546c) | +454.4 ps | 0 ps or more | `make synth` |
| worst hold and removal slack of the paths from `rst_ni` after synthesis, ideal clock and reset net, for information (commit 2da546c) | +30.7 ps to outputs, +27.3 ps to register data pins, -52.8 ps removal | none before placement | `make synth` |
| cells after synthesis, including 96 SRAM macros (commit 2da546c) | 460,320 | none | `make synth` |
| area after synthesis (commit 2da546c) | 87,180 um^2 | none | `make synth` |
| synthesized top of commit 2da546c started from X in Icarus: control outputs after reset | every one known (13 of 15 control output bits at X before reset), register read accepted in the first cycle after reset | every one known | `make gls` |
| synthesized top of commit 2da546c, 15 jobs in three batches: 128- and 60-point jobs in both directions at strides 1 to 6 with one fenced, one ended by an R error and one rejected, four cut by a reset in mid-traffic, then a dynamic, a fixed-mode 128-point and an unscaled 24-point job | 11 records and 844 output samples bit-exact, the error records and their untouched outputs, every word of the cut jobs old or final, no word between samples written | bit-exact | `make gls` |

The synthesis and gate-level figures are from commit 2da546c, whose RTL is that of commit 36a49f6, the current one. `make synth` took 17 minutes for the flow's synthesis (1.5 GB) and 2 minutes for its report (2.1 GB). `make gls` on its netlist ran 72 cycles for the reset test and 2,023 for the job test, and took 10 minutes 31 seconds in all, at most 5.3 GB in one process, beside the CI run, so it runs outside CI. The Verilator route with Liberty cells was dropped after the flat 190 MB netlist passed 10.8 GB in Verilator. Cells and area per unit after synthesis (`make synth`, hierarchical, so small modules count in their parent):

| unit | cells | area (um^2) |
|---|---|---|
| descriptor queue | 16,508 | 2,391 |
| DMA | 8,922 | 1,187 |
| load, with its 57,260-cell window | 81,509 | 10,749 |
| compute, with twiddle unit and butterfly | 212,255 | 27,431 |
| twiddle unit | 22,672 | 2,356 |
| butterfly, with 90,432 cells in its eight complex multipliers | 153,063 | 19,639 |
| drain, with its 63,550-cell window | 108,892 | 13,299 |
| buffer pool, with 96 SRAM macros of 28,090 um^2 | 22,560 | 30,772 |
| registers, plan, completion and top level | 9,674 | 1,351 |

The synthesis figures come from the stock OpenROAD flow with ideal clocks and no wires, and the reset net has no buffer tree, so they are not sign-off figures. `doc/synthesis.rst` breaks cells and area down by unit. The compute stage is the largest unit (46 % of the cells), and its eight complex multipliers are the largest single item, ahead of the load and drain windows. Building the pool's crossbar by bank took the pool from 56,363 cells and 34,659 um^2 (commit ecb6bd9) to 22,560 cells and 30,772 um^2.

## Layout

`make pnr` takes each unit of `PNR_UNITS` through the stock OpenROAD flow on ASAP7 as the top of its own die, from one config and one SDC (`syn/pnr`), at 614.4 MHz at the WC and BC corners, with a maximum and a minimum delay on every port (`doc/synthesis.rst`). The table is `make pnr-table` over the units whose runs finished, with the commit each was run from. Every row is of the current RTL of its unit. Since commit 10a3a1b only the buffer pool's two files have changed in `rtl/`, and the address generator's commit d561a74 differs from the current RTL only in width names of the packages, with the same values. Slack is in ps. A runtime is the wall time of the last flow invocation, on a machine shared with other layouts and the test suites, and the peak memory is that of its largest process. The small units of this table ran with three router threads, the pool bank with two.

| unit | cells | area (um^2) | utilization | WC setup | WC hold | BC setup | BC hold | unrouted nets | DRC | runtime | peak memory | commit |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| ppl_regs | 1867 | 231.9 | 22.8 % | 262.9 | 2.1 | 346.2 | 2.8 | 0 | 0 | 51:09.36 | 1.7 GB | 10a3a1b |
| ppl_addr_gen | 4352 | 552.9 | 49.9 % | 207.8 | 3.8 | 654.5 | 2.9 | 0 | 0 | 1:13:38 | 1.9 GB | d561a74 |
| ppl_plan | 3427 | 403.9 | 24.1 % | 275.2 | 1.1 | 372.2 | 8.0 | 0 | 0 | 55:51.84 | 1.9 GB | 10a3a1b |
| ppl_completion | 6057 | 857.4 | 21.2 % | 95.1 | 7.0 | 342.8 | 6.4 | 0 | 0 | 46:19.20 | 3.6 GB | 9fcacaa |
| ppl_dma | 9795 | 1256.5 | 48.2 % | 197.7 | 8.1 | 340.2 | 4.9 | 0 | 0 | 1:06:13 | 3.6 GB | 9fcacaa |
| ppl_drain_index | 10905 | 1486.6 | 47.4 % | 208.9 | 13.2 | 648.3 | 3.8 | 0 | 0 | 1:16:51 | 3.9 GB | 05b1d07 |
| ppl_butterfly_cmul | 10739 | 1326.5 | 20.3 % | 50.3 | 22.6 | 723.5 | 7.1 | 0 | 0 | 59:45.56 | 4.9 GB | 9fcacaa |
| ppl_buffer_pool_bank | 499 | 922.9 | 20.7 % | 549.1 | 33.8 | 752.4 | 9.8 | 0 | 0 | 19:03.61 | 1.9 GB | d6e8395 |
| ppl_job_queue | 17674 | 2489.3 | 46.8 % | 229.4 | 0.0 | 662.1 | 1.8 | 0 | 0 | 1:20:50 | 5.8 GB | 05b1d07 |
| ppl_load_map | 15752 | 2131.1 | 48.3 % | 55.5 | 4.8 | 568.8 | 2.5 | 0 | 0 | 1:04:41 | 5.2 GB | 05b1d07 |

The complex multiplier's inputs get 15 % of the period instead of 35 % (`PNR_INPUT_SHARE` in `syn/syn.mk`), because they are driven by registers of `ppl_butterfly` through at most two gates, which the current RTL still does. With 35 % an earlier attempt missed the slow corner by 207.3 ps.

The pool bank now receives only the bank-k request of each port, so its inputs reach the macro pins through one four-way select. Routed with no hold margin (commit 9fcacaa), it missed BC hold by 4.7 ps on an input into the write data of a `fakeram7_256x32`, whose library hold time is 50 ps, against the SDC's 15 ps minimum input delay. With `HOLD_SLACK_MARGIN=15` for this unit alone the repair pads those inputs, and the row above is that run.

The detailed routers of the job queue and the load map were killed for memory while the full pool routed beside them, and both were resumed from their global routing. Their runtime and peak memory therefore cover detailed routing and the stages after it, and the stages before took 26 and 23 minutes. The job queue's worst WC hold-side slack is +0.02 ps, which the table rounds to 0.0. It is the removal check of `rst_ni` (path group `asynchronous`), and its worst data hold slack is +1.17 ps.

These units missed, each after two or more attempts, with the best figure of each:

| unit | attempts | best figure | what stopped it |
|---|---|---|---|
| ppl_buffer_pool (24,289 cells after synthesis with 96 macros, 33,684 um^2, 27 % after global routing) | 3 with the broadcast crossbar, 2 with the bank-order crossbar, missed | +43.2 ps WC setup after global routing with no overflow, 1.39 m of wire (commit 36a49f6) | with the bank-order crossbar the first attempt (eight router threads) was killed for memory at 12.2 GB before 10 % of its first iteration, with three small layouts and the gate-level run beside it. The second, resumed from the same global routing with six threads, had 0 violations at 10 % at 14.3 GB and was stopped at 20.2 GB, with the gate-level run beside it. The router holds every tile of a batch until the batch ends, so its memory follows the die area and levels off part way through the first iteration (see the reduced pool). The full pool's die is 4.8 times the reduced pool's, so its router holds more tiles at once, and it has not been run alone to its peak. The broadcast crossbar's three attempts had reached 21 GB in track assignment. |
| ppl_buffer_pool_reduced (21,739 cells after synthesis with 64 macros, 6,981 um^2, 27 % after global routing) | 2 with the broadcast crossbar, 2 with the bank-order crossbar, missed | +212.4 ps WC setup after global routing with no overflow, 0.49 m of wire (commit 9fcacaa). Detailed routing: 16,038 violations after the first iteration (49 minutes, four threads, 14.8 GB peak) and 13,256 at 30 % of the second | the detailed router did not converge in the time it was given. With the bank-order crossbar the first attempt was stopped at 20 % of its first iteration at 10.9 GB to leave the machine to the CI run. The second ran alone with four threads: its memory climbed by about 0.4 GB per percent over the first 30 % of the first iteration and then levelled off, so memory is not what stops it. It was stopped after 70 minutes of detailed routing to leave the machine to the windows and the kernel. The broadcast crossbar's two attempts reached 21.4 GB and 22.5 GB at 70 % of the first iteration with 32,858 violations. |
| ppl_butterfly_kernel (44,796 cells, 6,510.5 um^2, 45.9 %) | 3, missed | second attempt, routed with 0 unrouted nets and 0 DRC: WC setup +147.1, WC hold -1.6, BC setup +894.7, BC hold +0.7 (2:20:13, 15.1 GB, from commit ecb6bd9, whose kernel logic is the current one, its assertions aside). Third attempt, with a 15 ps hold margin: +138.0 ps WC setup and +15.8 ps WC hold after global routing with no overflow (commit 2aed04a), then 12,593, 1,663 and 1,122 violations after the first three iterations of detailed routing (71 minutes, eight threads, 16.0 GB peak) | the first attempt's detailed router was killed for memory at 13 GB beside other layouts, and its failing setup paths through the ports were fixed in the RTL at unchanged latency. The second misses hold at WC by 1.6 ps on the input `term_im_i[61]`, whose minimum delay is referred to a register on a clock leaf 10 ps earlier than the capturing one (`doc/synthesis.rst`). The third gives the hold repair a 15 ps margin (`syn/syn.mk`), which inserted 777 hold buffers and closed hold with the margin after global routing. Its detailed router was stopped in its fourth iteration, still converging, to leave time for the reduced drain window and to land. |
| ppl_twiddle (22,580 cells) | 2, missed, and a third stopped in detailed routing | +273.6 ps WC setup after global routing in the first two attempts (commit ecb6bd9, before its address and table selects were given resets), +257.3 ps in the third at 29 % utilization (commit 45bb4bb, whose twiddle RTL is the current one) | the detailed router did not converge in the first two at 45 % utilization and a density of 0.60. The second had 15,947 violations after its first iteration and 14,702 part way through its second. The third, at 30 % and 0.45 (`syn/syn.mk`) with three router threads, had 2,857 violations at 30 % of its first iteration after 17.5 minutes of routing, at 5.3 GB, when it was stopped to land. A fourth at 30 % was not run, because the machine went to the kernel and the windows. |
| ppl_load_window_reduced (10 rows, 28,968 cells after synthesis, 45 %) | 2, missed | +240.6 ps WC setup after global routing with no overflow, 0.35 m of wire, M2 and M3 55 % used (commit 44344c7, whose window RTL is the current one). Detailed routing: 18,095 violations at 80 % of the first iteration after 32 minutes, four threads, 9.6 GB | the first attempt was stopped in global placement to land. The second reached detailed routing, where its violations still rose through the first iteration, and it was stopped there to leave the machine to the kernel. A looser die, as for the twiddle unit, was not tried. |
| ppl_drain_window_reduced (32 slots, 34,033 cells after synthesis) | 2, missed | first attempt at 45 %: +246.0 ps WC setup after global routing with no overflow, M2 and M3 49 % and 45 % used, then 14,628 violations after the first iteration of detailed routing (31 minutes, four threads, 9.5 GB peak), commit 2aed04a. Second attempt at 30 % and a density of 0.45: +211.3 ps after global routing with no overflow, M2 and M3 40 % and 38 % used, then 13,298 violations after the first iteration (30 minutes, four threads, 11.0 GB peak), commit ba0cdf0 | the first attempt was stopped at the start of its second iteration to leave the machine to the kernel, and its die was loosened in `syn/syn.mk` as the twiddle unit's was. The looser die cut the first iteration's violations by only 9 %, and the second attempt was stopped there to land. |

The full pool and the full windows are not in `PNR_UNITS` and run only by name (`make pnr-ppl_buffer_pool`, `make pnr-ppl_load_window`, `make pnr-ppl_drain_window`). The reduced units keep all their logic at a smaller size: the reduced pool has 64 words a bank on two `fakeram_64x20` macros, with the free list, the port stage, the crossbar and the read return of all 32 banks, and the reduced windows keep their bank pick, crossbar and retire logic with fewer rows or slots. A global placement of the whole top was not run. It is not needed for the unit-by-unit layout, and its memory would crowd out the unit runs. The parents' own glue (`ppl_fft_top`, `ppl_compute`, `ppl_butterfly`, `ppl_load`, `ppl_drain` and the modules they flatten) is not laid out, and its slack is the one from `make synth`, so its reset tree is not timed after placement (Known issues).

## Known issues

- The drain of precoding sizes loses up to 3 cycles per job (2^a * 3^b) or 11 cycles per job (with a factor of 5, worst at 2,700 points) where neighbouring outputs share banks, so such a drain moves slightly fewer than four words a cycle. A larger window and a start threshold were tried and cost more than they saved, and two insertions a cycle would save 34 cycles over all 53 sizes for about 4 % more drain cells (`make test-buffers-drain`). The top-level case `stride_rate:123` fails on it (a 3,240-point output at stride 1 takes 811 cycles for 810 beats). It is kept in `make test-top` as a listed known issue, and `make regress` counts a `stride_rate` run on any seed as this issue only when that check is its one failure.
- The throughput run meets its target with 67 cycles to spare. The compute stage is busy for every cycle it can be, so more margin needs the first load or the last drain to be hidden.
- The cell count has not been reduced. The multipliers, the load and drain windows and the bank crossbars dominate it (`doc/synthesis.rst`), and none of them was replaced by a smaller structure.
- `SAT_COUNT` cannot reach its hold at 65,535 through the ports. A 4,096-point job has at most 57,344 conversions that can clamp (pass 0 never clamps), and the most found by search is about 20,700.
- The layout of five of the 15 units of `PNR_UNITS` missed on detailed routing after two or three attempts each, and 10 have clean rows of the current RTL (see Layout). The reduced buffer pool fits the machine's memory alone (14.8 GB) but had 16,038 violations after its first iteration. The butterfly kernel routed clean in its second attempt but missed WC hold by 1.6 ps, and its third, with a 15 ps hold margin that closed hold after global routing, was stopped in its fourth routing iteration with 1,122 violations. The twiddle unit and the reduced load window did not converge at 45 % utilization, and a second run at a looser die was stopped part way (twiddle) or not made (load window). The reduced drain window had 14,628 violations after its first routing iteration at 45 % and 13,298 at 30 %, and both attempts were stopped there. The full pool, load window and drain window are not in `PNR_UNITS`, and no global placement of the whole top was run (`doc/synthesis.rst`). The block therefore has no complete layout, and the units that missed need a looser die, a smaller crossbar or more routing time before the block can be taped out.
- The recovery and removal of `rst_ni` at the flops of the parents' glue, among them the compute stage's track and result FIFOs and the drain's plan and output FIFOs, are timed only by `make synth`, before placement, with an ideal clock and no reset tree. They are untimed after placement because no layout holds the glue: no unit of `PNR_UNITS` contains it and the whole top was not placed. The removal slack of -52.8 ps that `make synth` reports is the SDC's 20 ps minimum input delay against the 30 ps clock uncertainty and the flop's removal time, with no insertion delay or hold repair, and is not checked. The units' own reset timing is part of their layout rows.
- A `DRING_PROD` written back below a value it held one or two cycles earlier lets the queue fetch past the new value. The specification requires software to only advance `DRING_PROD`, and the queue's assertion `a_no_fetch_past_prod` stops a simulation that breaks that rule. Holding fetch decisions for two cycles after every doorbell write would remove the case, at the cost of delaying fetches while doorbells come every two cycles, and was not done.
- The testbench, the coverage figures, the proofs and the planted faults have limitations of their own, which are listed in the test plan (`doc/verification.rst`, section "Limitations").
