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

These are the commands that CI runs through `.ci/run`. On a clean clone with an empty HOME, `.ci/run` took 27 minutes 18 seconds on an eight-core machine with nothing else running (commit d416960), within the half hour that CI aims at. With the cases, count plans and proofs added since, it took 27 minutes 24 seconds (commit bb83d28) on the same machine, beside layouts of small units running at the lowest priority and a rerun of eight deliberate test bugs. `make coverage` runs `make test` with coverage instrumentation and then merges and checks the data, so the suite runs once. `make test` runs the unit testbenches under `dv/unit/`, the reference model's self-check, every top-level test with its fixed seed, including the throughput and small-job measurements of the `perf` test, and the accuracy run. The testbench is constrained-random, and its `randomize()` calls need the z3 solver. `make formal` runs the SymbiYosys proofs of `doc/formal.rst` and their simulation. `make mutants` applies each deliberate fault of `dv/mutants/mutants.tsv` to a copy of the RTL and checks that its test fails, or proves it equivalent, either because both copies elaborate to an identical netlist or with eqy. `doc/verification.rst` is the test plan.

Outside CI, `make regress SEEDS=n COVERAGE=` runs every top-level test, or those named in `REGRESS_TESTS`, on n fresh seeds without coverage instrumentation, `make synth` synthesizes the whole top, `make pnr` lays out each unit of `PNR_UNITS` (`make pnr-<module>` one of them, `make pnr-table` the table below) and `make gls` runs the synthesized netlist (`make gls-rtl` runs the same testbench on the RTL in Verilator). Other targets are `make accuracy` and `make accuracy-model`. Every target writes under `build`, or under the folder given as `BUILD=<dir>` on the make command line.

## Measured results

| figure | result | target | make target |
|---|---|---|---|
| Gaussian SQNR, 12 dB below full scale, lowest job, power-of-two sizes | 81.2 dB (1,024 inverse) | 76 dB | `make accuracy` |
| Gaussian SQNR, 12 dB below full scale, lowest job, precoding sizes | 80.2 dB (2,400 forward) | 72 dB | `make accuracy` |
| bin-centred full-scale tone SQNR, lowest | 97.6 dB (power of two), 89.0 dB (144 points, precoding) | 70 dB | `make accuracy` |
| half-bin full-scale tone SQNR, for information | 63.6 dB at 4,096 points | none | `make accuracy` |
| Parseval ratio, Gaussian jobs | within 1 +/- 3.0e-5 | 1 +/- 3.2e-4 | `make accuracy-model` |
| four 4,096-point FFTs and one 3,240-point IDFT, doorbell to the last record's B, 100-cycle memory | 13,933 cycles | 14,000 cycles | `make test-top` (perf) |
| 12-point IDFT jobs with eight queued, mean interval between records | 64.2 cycles | 96 cycles | `make test-top` (perf) |
| mix of 12- to 48-point jobs in both directions, for information | 70.7 cycles per job | none | `make test-top` (perf) |
| pass turnaround, last read to first read, every radix | 14 cycles | 15 cycles (budget of the plan) | `make test-top` (perf) |
| gap in compute between jobs already loaded | 1 cycle | none | `make test-top` (perf) |
| drain idle cycles inside one job, W always ready | 0 (power of two), 3 (2^a * 3^b), 11 (with 5^c) | 0 | `make test-buffers-drain` |
| drain idle cycles between back-to-back 12-point jobs | at most 2 | 3 (drain testbench) | `make test-buffers-drain` |
| client rate at strides 1 to 4, load and output | one beat a cycle, except the precoding drain losses above | one beat a cycle | `make test-top` (stride_rate) |
| rate at strides of 5 or more, L-cycle memory | 8 samples per (L + 1) cycles (load), per (L + 2) cycles (output) | the specification's bound | `make test-top` (stride_rate), `make test-dma-rate` |
| top-level tests on fresh seeds, 2 per test (commit 4311b34) | 50 runs, 48 passed, 2 known issues (`stride_rate` on the known drain loss), 0 failed | no failure outside the known issues | `make regress SEEDS=2 COVERAGE=` |
| top-level tests on fresh seeds, 40 per test (commit 84f051e, before the known-failure match and the kernel's port registers) | 968 runs, 928 passed, 40 failed, every failure `stride_rate` on the known drain loss | no failure outside the known issues | `make regress SEEDS=40 COVERAGE=` |
| line and branch coverage, unit and top-level suites merged | 99.3 % of lines, 99.5 % of branches | 90 % | `make coverage` |
| cover points of the test plan | 336 of 336 bins hit | every bin | `make coverage` |
| worst setup slack after synthesis, slow corner, 1,627.6 ps clock, before placement (commit 36a49f6) | +249.3 ps | 0 ps or more | `make synth` |
| cells after synthesis, including 96 SRAM macros (commit 36a49f6) | 460,320 | none | `make synth` |
| area after synthesis (commit 36a49f6) | 87,180 um^2 | none | `make synth` |
| synthesized top of commit 36a49f6 started from X in Icarus: control outputs after reset | every one known (13 of 15 control output bits at X before reset), register read accepted in the first cycle after reset | every one known | `make gls` |
| synthesized top of commit 36a49f6, 15 jobs in three batches: 128- and 60-point jobs in both directions at strides 1 to 6 with one fenced, one ended by an R error and one rejected, four cut by a reset in mid-traffic, then a dynamic, a fixed-mode 128-point and an unscaled 24-point job | 11 records and 844 output samples bit-exact, the error records and their untouched outputs, every word of the cut jobs old or final, no word between samples written | bit-exact | `make gls` |

The synthesis and gate-level figures are from commit 36a49f6, whose RTL is the current one. `make synth` took 54 minutes of wall time and 1.5 GB. `make gls` on its netlist ran 72 cycles for the reset test and 2,023 for the job test. Its Icarus compile took about 3 minutes and the two runs about 20 minutes, in about 2 GB each, on a machine shared with layouts, so it runs outside CI. The Verilator route with Liberty cells was dropped after the flat 190 MB netlist passed 10.8 GB in Verilator. Cells and area per unit after synthesis (`make synth`, hierarchical, so small modules count in their parent):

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

The synthesis figures come from the stock OpenROAD flow with ideal clocks and no wires, and the asynchronous reset is left untimed until placement, so they are not sign-off figures. `doc/synthesis.rst` breaks cells and area down by unit. The compute stage is the largest unit (46 % of the cells), and its eight complex multipliers are the largest single item, ahead of the load and drain windows. Building the pool's crossbar by bank took the pool from 56,363 cells and 34,659 um^2 (commit ecb6bd9) to 22,560 cells and 30,772 um^2.

## Layout

`make pnr` takes each unit of `PNR_UNITS` through the stock OpenROAD flow on ASAP7 as the top of its own die, from one config and one SDC (`syn/pnr`), at 614.4 MHz at the WC and BC corners, with a maximum and a minimum delay on every port (`doc/synthesis.rst`). The table is `make pnr-table` over the units whose runs finished. The registers and plan were laid out from commit 10a3a1b, whose RTL is the current one, and the address generator from commit d561a74, which differs from the current RTL only in width names of the packages, with the same values. The other seven rows are from earlier RTL: the completion stage from commit 82b48cb, the DMA, drain index and complex multiplier from commit 807b817, the job queue and load map from commit 6e788f0 and the pool bank from commit b2a211c. The design-rule fixes have since given resets to control registers in each of these seven units, and the job queue, load map and DMA changed some control sums into registered ones, so these seven rows must be run again. Runs of them on the new RTL were started twice and stopped, first to leave the memory to the detailed router of the reduced buffer pool and then to land. Slack is in ps, and a runtime is the wall time of the last flow invocation on a machine shared with the test suites and other layouts.

| unit | cells | area (um^2) | utilization | WC setup | WC hold | BC setup | BC hold | unrouted nets | DRC | runtime | peak memory |
|---|---|---|---|---|---|---|---|---|---|---|---|
| ppl_regs | 1867 | 231.9 | 22.8 % | 262.9 | 2.1 | 346.2 | 2.8 | 0 | 0 | 51:09.36 | 1.7 GB |
| ppl_addr_gen | 4352 | 552.9 | 49.9 % | 207.8 | 3.8 | 654.5 | 2.9 | 0 | 0 | 1:13:38 | 1.9 GB |
| ppl_plan | 3427 | 403.9 | 24.1 % | 275.2 | 1.1 | 372.2 | 8.0 | 0 | 0 | 55:51.84 | 1.9 GB |
| ppl_completion | 6174 | 864.7 | 21.2 % | 222.1 | 17.1 | 350.4 | 7.3 | 0 | 0 | 56:33.26 | 3.3 GB |
| ppl_dma | 8946 | 1170.2 | 48.2 % | 190.7 | 3.2 | 348.9 | 4.7 | 0 | 0 | 58:47.62 | 3.1 GB |
| ppl_drain_index | 9713 | 1395.9 | 45.8 % | 161.6 | 10.4 | 631.6 | 6.1 | 0 | 0 | 50:30.26 | 6.2 GB |
| ppl_butterfly_cmul | 10982 | 1355.5 | 20.5 % | 32.3 | 16.4 | 724.6 | 7.4 | 0 | 0 | 48:07.92 | 4.7 GB |
| ppl_buffer_pool_bank | 2100 | 1072.5 | 21.7 % | 186.5 | 72.9 | 599.5 | 17.3 | 0 | 0 | 26:06.28 | 2.9 GB |
| ppl_job_queue | 15597 | 2346.6 | 45.8 % | 299.5 | 5.9 | 684.3 | 5.7 | 0 | 0 | 50:26.07 | 5.5 GB |
| ppl_load_map | 12336 | 1849.8 | 46.1 % | 131.4 | 1.9 | 616.3 | 4.7 | 0 | 0 | 52:57.53 | 4.7 GB |
The complex multiplier missed the slow corner by 207.3 ps in its first attempt, with its inputs given 35 % of the period like every other port. They are driven by registers of `ppl_butterfly` through at most two gates, and with 15 % for them (`PNR_INPUT_SHARE` in `syn/syn.mk`) the second attempt closed with +32.3 ps, so the row above is that attempt. The inputs of the multiplier are still driven that way in the current RTL.

The pool bank's runtime covers detailed routing and the stages after it, which were resumed after a stop. The stages before took 11 minutes 54 seconds.
The job queue's second attempt was stopped in detailed routing to leave the machine to the buffer pool and then resumed from its global routing, so its runtime covers detailed routing and the stages after it. The stages before took about 28 minutes.

The full buffer pool (52,701 cells with 96 macros) missed after three attempts and is no longer in `PNR_UNITS`. Its best figure is +6.5 ps WC setup after global routing, reached in the second and third attempts (25 % utilization, density 0.45, no routability inflation). The first two detailed routings shared the machine with other layouts and were killed for memory at 18 GB. The third ran with eight router threads. It reached 21 GB in track assignment before any routing worker started and was killed by the kernel at 24.4 GB, one fifth of the way through its first iteration, with nothing else running on the machine. The pool is therefore laid out as one bank with its macros and port selection (`ppl_buffer_pool_bank`, the row above) and as a reduced pool of 64 words a bank on two `fakeram_64x20` macros each (`ppl_buffer_pool_reduced`), which keeps the free list, the port registers, the crossbars of all 32 banks and the read return of all four buffers. The full pool of 512 words a bank was not laid out.

The other units missed after two attempts or have not finished:

| unit | attempts | best figure | what stopped it |
|---|---|---|---|
| ppl_buffer_pool_reduced (48,669 cells after synthesis with 64 macros, 10,102 um^2, 26.6 % after global routing) | 2, missed | +179.8 ps WC setup after global routing (commit e8a4d7d, before the pool's registers were given resets) | the detailed router needs more memory than the machine has. The first attempt (eight router threads) was killed by the kernel at 22.5 GB, 70 % of the way through its first iteration with 32,858 violations, while six small layouts and test builds beside it were held. The second resumed from the first's global routing with four router threads and nothing else running. It reached 21.4 GB and the same 70 % and 32,858 violations after 50 minutes of routing, and was stopped there because the time for this layout had run out, so fewer threads did not lower the memory. A lower utilization or placement density was not tried. |
| ppl_butterfly_kernel (44,796 cells, 6,510.5 um^2, 45.9 %) | 2, missed | routed with 0 unrouted nets and 0 DRC: WC setup +147.1, WC hold -1.6, BC setup +894.7, BC hold +0.7 (2:20:13, 15.1 GB, from commit ecb6bd9, whose kernel logic is the current one, its assertions aside) | the first attempt's detailed router was killed for memory at 13 GB beside other layouts, and its failing setup paths through the ports were fixed in the RTL at unchanged latency. The second attempt misses hold at WC by 1.6 ps on the input `term_im_i[61]`, whose minimum delay is referred to a register on a clock leaf 10 ps earlier than the capturing one (`doc/synthesis.rst`). |
| ppl_twiddle (22,580 cells) | 2, missed | +273.6 ps WC setup after global routing, in both attempts (commit ecb6bd9, before its address and table selects were given resets) | the detailed router did not converge in either. The first was paused to leave memory to other layouts and its figures were taken while it still ran. The second ran with four threads, held stopped for 50 minutes while the kernel routed, and had 15,947 violations after its first iteration and 14,702 part way through its second when it was stopped after about an hour of routing, because the time for this layout had run out (commit ecb6bd9). A lower utilization or placement density was not tried. |
| ppl_load_window (56,051 cells) | 1 | none | stopped after global placement to leave memory for the buffer pool |
| ppl_drain_window (62,289 cells) | 0 | none | not run |

A global placement of the whole top was not run. It is not needed for the unit-by-unit layout, and its memory would crowd out the unit runs. The parents' own glue (`ppl_fft_top`, `ppl_compute`, `ppl_butterfly`, `ppl_load`, `ppl_drain` and the modules they flatten) is not laid out, and its slack is the one from `make synth`.

## Known issues

- The drain of precoding sizes loses up to 3 cycles per job (2^a * 3^b) or 11 cycles per job (with a factor of 5, worst at 2,700 points) where neighbouring outputs share banks, so such a drain moves slightly fewer than four words a cycle. A larger window and a start threshold were tried and cost more than they saved, and two insertions a cycle would save 34 cycles over all 53 sizes for about 4 % more drain cells (`make test-buffers-drain`). The top-level case `stride_rate:123` fails on it (a 3,240-point output at stride 1 takes 811 cycles for 810 beats). It is kept in `make test-top` as a listed known issue, and `make regress` counts a `stride_rate` run on any seed as this issue only when that check is its one failure.
- The throughput run meets its target with 67 cycles to spare. The compute stage is busy for every cycle it can be, so more margin needs the first load or the last drain to be hidden.
- The cell count has not been reduced. The multipliers, the load and drain windows and the bank crossbars dominate it (`doc/synthesis.rst`), and none of them was replaced by a smaller structure.
- `SAT_COUNT` cannot reach its hold at 65,535 through the ports. A 4,096-point job has at most 57,344 conversions that can clamp (pass 0 never clamps), and the most found by search is about 20,700. The hold is tested in the drain unit test from an intake count near 65,535 (`make test-buffers-drain`), and the compute stage's own hold is the one line of `ppl_compute` that coverage does not reach.
- Coverage reads 0 on a case item or `if` arm of a function that ends in `return`, and Verilator places no points in package functions, so `ppl_pkg` and `ppl_plan_pkg` are outside the figures (`doc/verification.rst`). `ppl_dma_split.sv` handles a zero stride that the descriptor check already rejects, and no test drives it.
- The SymbiYosys proofs are bounded, except the buffer-pool ownership proof, which is by induction. Stalls in the load and drain maps are proved at 12 and 36 points only, the DMA proofs use reduced configurations, the progress bounds hold for a bus that answers within one or two cycles, and compute and drain are abstracted in the order proofs (`doc/formal.rst`).
- The reference model's self-check allows 2 lsb instead of 1 lsb on full-scale DC and alternating-sign inputs at precoding sizes, and 1.25 lsb rms instead of 1.0 on impulses. The tighter bounds were missed by 1.05 lsb at 972 and 1,944 points and by 1.045 lsb at 1,024 points, and the figures were traced by hand through the specification's arithmetic (`make test-model`).
- Constrained-random draws do not reach the sizes uniformly (128 points comes up in about 20 % of free draws), so the directed sweeps `fft_sizes` and `precoding_sizes` carry every size.
- The layout is incomplete, so release 1.0 is not marked. Of the 15 units of `make pnr`, 10 have rows that finished clean, but only those of the registers, plan and address generator are of the current RTL. The other seven are of RTL from before the design-rule fixes and must be run again (see Layout). The butterfly kernel missed after two attempts: the second routed every net with no violation and closed setup at both corners, but missed WC hold by 1.6 ps on one input port. The twiddle unit missed after two attempts, its detailed router not converging (best figure +273.6 ps WC setup after global routing). The full buffer pool missed after three attempts (best figure +6.5 ps WC setup after global routing) and the reduced pool of 64 words a bank after two (best figure +179.8 ps after global routing), both on the detailed router's memory, which passed 21 GB in the first routing iteration of each. The load window (one attempt, stopped after global placement) and the drain window (not run) have not finished. No global placement of the whole top was run (`doc/synthesis.rst`), and `make synth` and `make gls` have not run on the current RTL.
- Of the deliberate test bugs in `dv/mutants/mutants.tsv`, two rows are waived (m10 and m29), each with its reason in the table, and 8 are proved equivalent instead of being caught by a test (m15, m23, m26, m32, m34, m54, m58, m61). m47 and m59 add only out-of-range reads, which Verilator folds to zero, and m41 and m42 add only out-of-range writes, which Verilator drops while Yosys turns them into writes of an unknown value to element 0. These four are caught by the bounded proofs of `formal-data`, which leave every unknown value free, and not by a simulation. m41 and m42 were proved equivalent until the Winograd kernels took registered terms, after which eqy no longer could. m44 left the table when the descriptor queue's credit update was rewritten and its line went.
- The top-level scoreboard keeps alternative readings (at most 32) where the specification leaves an order free: load bursts that several jobs could take, including jobs with identical inputs, and output bursts of jobs whose outputs share no word. An overflow can only fail a test. The most readings seen were 9 for loads (`overlap_inputs`) and 2 for outputs (`interleaved_outputs`). The engine drains in descriptor order, so the pairs of `interleaved_outputs` posted higher-first never compete for an AW and check only the placement, and no case places outputs at strides of 8 or more that interleave at odd-beat offsets. An interleaved AW is settled by the strobes of its data, so a strobe fault there may be reported against the other job of the pair. The engine never loaded the later of two twins first on the seeds run, so `twin_error` shows that order to the scoreboard through a replayed bus as well.
- The register-port meet checks are held to four hits of each exact meet cycle in `status_race`, `read_update` and `reset_cut`. In `ring_indices` the `ENABLE` write's B follows the doorbell's by two or three cycles, the closest that the one-write-at-a-time register slave allows, and its no-fetch check was seen to fail only on faults planted in the testbench, because the verifiers open no RTL body. Some unit count plans remain floors: the FIFO's words and the register block's responses depend on handshakes, and the compute testbench's gap and reset-phase checks on the design's accept timing. The descriptor-queue random jobs and the parts ranges and peaks are planned as the stimulus runs, so a loop cut short inside the posting or closing code would lower the plan with the count. A missing count line counts as no verdict for `make mutants`, not as a kill.
- A `DRING_PROD` written back below a value it held one or two cycles earlier lets the queue fetch past the new value. The specification requires software to only advance `DRING_PROD`, and the queue's assertion `a_no_fetch_past_prod` stops a simulation that breaks that rule. Holding fetch decisions for two cycles after every doorbell write would remove the case, at the cost of delaying fetches while doorbells come every two cycles, and was not done.

