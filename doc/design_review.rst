Design review
=============

The plan was reviewed before design work began by reviewers who had only the requirements and the plan. They worked concrete cases through it and reported faults that they could show. A second review of the plan added five cases, and the reference model's accuracy runs added one more. The table keeps every finding with its failing case, its severity, the fix or the reason for none, and the test or run that covers it. Test names are the top-level tests of ``make test-top`` unless a make target is given.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix or reason
     - covered by
   * - 1
     - With every digit weighted 1 in the bank sum, the radix-4 butterflies of a 12-point job take banks {t..t+3} for t = 0, 1, 2, so no two can be issued together, and 36-, 108- and 324-point passes collide the same way.
     - high
     - The first 2-group digit weighs 8 / r_0 and every other digit 1, with the odd digits' sum supplied by the index counters. The first pass reads aligned octets, which the bijection makes conflict-free, and a radix-3 pass pairs two butterflies that differ in the top bit of d_0, which weighs 4. The microarchitecture's section on banks gives the argument for every pass type.
     - ``make test-addr`` checks every pass of all 59 sizes exhaustively (distinct banks, each index read and written once, legs, twiddles, cycle count). ``make formal`` proves bijection and conflict freedom for every legal size up to 128 points.
   * - 2
     - A load or drain that takes only the longest in-order run of distinct banks moves 2.25 words a cycle at 128 and 1,024 points and 2.1 at 2,916 points, below the four words of a beat.
     - medium
     - The load writes from a window of 20 beats the oldest waiting word of every bank each cycle. The drain reads the oldest unread position of every bank from a 64-position window and restores the order in that window.
     - ``make test-buffers-load`` offers a beat every cycle for all 59 sizes and checks that the data ready never drops. ``make test-buffers-drain`` measures every size with W always ready: no idle cycle for powers of two, at most 3 per job for 2^a * 3^b and at most 11 per job with a factor of 5, which the README lists as a known issue.
   * - 3
     - With one context per stage a 12-point load holds its stage for about 104 cycles of read latency, so jobs complete at most one per 104 cycles, and compute cannot overlap one job's tail with the next job's head.
     - high
     - The load holds two contexts, compute has a read side and a write side, the drain hands its job on at the last W beat and the completion stage queues drained jobs until their B responses return.
     - ``make test-compute`` checks that back-to-back jobs leave no gap in compute. The top-level ``perf`` test measures 12-point inverse jobs with eight queued against 96 cycles per job.
   * - 4
     - When the buffer a finishing job last read returns to the free pool, a waiting load can take it, and the next compute job then waits about 1,050 cycles for a destination.
     - high
     - The compute stage keeps its destination buffer from reset on and hands each job's last source to the next job, so it never takes a destination from the free pool while jobs are loaded.
     - ``make test-compute`` (no gap between jobs) and the top-level ``perf`` test.
   * - 5
     - A compare-tree peak and a shift needed at the read put the pass turnaround near 22 cycles, and 18 turnarounds push the throughput run to about 14,060 cycles.
     - high
     - The peak is the OR of one's-complement magnitudes with a leading-one detect, the shift is applied at the butterfly input and the read-to-write depth is 13 cycles, so the turnaround is 14 cycles.
     - ``make test-compute`` measures the turnaround at every pass boundary. Timing is checked by ``make synth``.
   * - 6
     - An inverse unscaled 128-point job with x[0] = x[64] = (0, 16384) ends with Q = -32768, and a plain negation at the drain wraps to -32768 with no saturation counted.
     - high
     - Negations work one bit wider: at the load after sign extension, at the drain before the saturating conversion and in the trivial-twiddle path.
     - ``conjugate`` runs the case in dynamic mode, ``modes`` in fixed and unscaled modes and ``dynamic_stress`` with Q = -32768 on inverse jobs of every size.
   * - 7
     - After a B error on a completion record, the slot keeps an older record with OK status, and software takes it for the new job's record.
     - medium
     - Each record carries a phase bit that flips every lap, and the index of the first failed record is latched beside a sticky error bit.
     - ``record_error``
   * - 8
     - An illegal descriptor between two 4,096-point jobs waits behind the first job's drain in a single-context stage, and the next loaded job cannot enter compute.
     - medium
     - Failed jobs leave the pipeline as tokens through an in-order side queue and are merged with drained jobs by sequence number.
     - ``read_error``, ``rejected``
   * - 9
     - A reset of the block alone while the interconnect is not reset leaves stale R beats, owed W beats and stale B responses that the new traffic would take as its own.
     - high
     - ``rst_ni`` is ARESETn of both interfaces, so the attached ports reset with it. To reset the block alone, software clears ``ENABLE`` and waits for ``STATUS.IDLE``.
     - ``reset`` (reset in mid-pass with the memory port reset together, an access in the first cycle after reset, and quiesce then reset)
   * - 10
     - A full-scale tone between bins spreads over every bin, and 16-bit output rounding alone limits SQNR to about 62 to 65 dB at 4,096 points.
     - high
     - The 70 dB tone target is measured with bin-centred tones. Half-bin tones are measured for information.
     - ``make accuracy``
   * - 11
     - A record write fails on lap 1 and software skips the slot. On lap 2 the slot still holds the lap 0 record, whose phase equals the phase expected on lap 2, and software accepts it before the engine has written anything.
     - high
     - The interface specification requires software to write the failed lap's phase into a failed slot before it frees the slot.
     - ``record_error`` continues for two more laps after the failure.
   * - 12
     - A legal job waits for its load data, the illegal job behind it is rejected at once and its token enters the side queue first. The legal job then gets an R error and its token enters second, so the completion stage waits forever for the first sequence number.
     - high
     - Rejected jobs take a load context without a buffer or reads, and every token leaves from the head of the load queue, in job order.
     - ``read_error`` (R error in mid-load followed by an illegal job and a legal job) and the load unit test in ``make test-buffers``.
   * - 13
     - The last two records both fail their writes. Only the first index is latched, and the second slot keeps its old phase, which looks the same as a job still running, so software waits forever.
     - high
     - ``CRING_PROD`` advances when each record's write response returns, good or bad, so an old-phase slot behind it is known to have failed. ``ERR_COUNT`` counts the failures.
     - ``record_error`` (two consecutive failed records found through ``CRING_PROD``)
   * - 14
     - A 512-point inverse in dynamic mode with x[0] = (0, 16384) stores -2^15 after the last pass. The peak rule gives s_out = 0 and the drain's negation makes +32768, so every output saturates.
     - high
     - The output shift is the smallest shift with which no output clamps, taken from the largest and smallest I and negated Q of the final words, so dynamic jobs never saturate.
     - ``conjugate``
   * - 15
     - The completion record's peak was the OR of the magnitudes, so a result with 16,384 and 16,383 reports 32,767.
     - medium
     - The drain keeps the true largest magnitude of the output samples through a pipelined compare tree, off the turnaround path.
     - Every top-level test checks ``PEAK`` against the reference model.
   * - 16
     - With the output shift taken from the OR peak, the largest output of a job whose final peak lies just above a power of two is about 8,200 to 9,000, and a 512-point Gaussian job reached 75.99 dB against the 76 dB target.
     - high
     - The output shift is taken from the final range, as in finding 14, which lifts the worst Gaussian job to 81 dB in the model.
     - ``make accuracy`` and ``make accuracy-model``
   * - 17
     - With the drain holding up to eight jobs, a full completion ring stops the result queue while the drain's writes keep completing, and a done queue sized for two results and one spare overflows (``ring_full`` and ``reset`` stopped on the completion stage's room assertion).
     - high
     - The done queue holds ``Cfg.cpl_depth`` + ``Cfg.drain_contexts`` + 1 entries, one for every job whose write can complete before its result is taken.
     - ``ring_full`` and ``reset`` at every seed of ``make test-top``
   * - 18
     - A fenced job waits until the completion stage's oldest owed record has its own sequence number. If a write to ``DRING_SIZE`` cleared the sequence counter while the completion stage kept its count, a fenced job after the resize would wait forever.
     - high
     - Only reset clears the sequence counter and the completion stage's count, so both stay equal across ring resizes.
     - ``ring_resize`` runs fenced jobs after resizes of both rings, of each ring alone and after ``DRING_SIZE`` is rewritten with an unchanged size.
   * - 19
     - The first gate-level run of the synthesized top started from X. One cycle after reset the drain's hand-off ready was unknown, because the drain window's slot bank, row context and return tags had no reset and steered the hand-off and the return match even for empty slots. The first W beat of a job then went unknown.
     - medium
     - Those registers are reset. In silicon the returns were masked by the reset valid bits, but control state must not rely on that.
     - ``make gls`` (jobs)
   * - 20
     - At strides of 5 or more the specification bounded the rate by "eight samples per memory round trip" without defining the round trip, and the DMA took a freed slot only in the cycle after the registered count fell, one cycle later than needed.
     - low
     - A freed slot is reused in the cycle of the last R beat or the B that frees it, and the specification states the bound as 8 samples per (L + 1) cycles for a load and per (L + 2) for an output.
     - ``stride_rate``, ``make test-dma-rate``
   * - 21
     - The butterfly kernel laid out alone missed the slow corner on its port paths. Placed with estimated parasitics, an input arriving at 35 % of the period went through the tie correction of the twiddle products, the radix selection and a 21-bit add into the first-level register at -81.0 ps, and the last level register went through a 24-bit add and the output radix selection to the output at -45.7 ps.
     - medium
     - The kernel registers its terms right after the tie correction and registers its lane sums. The butterfly latency stays at 10 cycles, because the first radix-2 level and the rotation sums share one stage and the store step moved into the butterfly's output stage.
     - ``make test-datapath``, ``perf`` (turnaround 14 cycles, throughput run 13,933 cycles), the kernel placed alone at +236.4 ps
   * - 22
     - Every one of the 32 banks of the buffer pool selected its offset and data from all four ports times eight lanes, so each of the roughly 1,600 request nets of the port registers fanned out to all 32 banks across the 96 macros. The detailed router passed 21 GB in its first iteration both at the full depth of 512 words a bank and at a reduced depth of 64 words a bank, with about 33,000 violations, and the pool could not be laid out.
     - high
     - The pool's port stage permutes the lanes of the two compute ports into bank order with a one-hot select per bank and registers them as before. The load and drain ports already present lane k to bank k, which the pool asserts. Bank k of buffer b chooses among the bank-k streams of the four ports by the buffer that each port selects, so a request net reaches four banks instead of 32. The drain's read return needs no select from bank to lane.
     - ``make test-buffers-pool``, ``make test-top``, the buffer-ownership proof of ``make formal`` and the layout of the pool (``make pnr-ppl_buffer_pool``)
   * - 23
     - The layout table script stopped without a message when the flow's report step failed (a missing ``6_final.sdc``, a corrupt SPEF line), printed a garbled runtime or peak memory as it found it, named a reduced unit after its full module, and judged sign-off on slack rounded to 0.1 ps, so a slack between -0.05 and 0 ps passed.
     - medium
     - ``syn/pnr/table.sh`` reports the failed step and its first error, checks the form of every figure it prints, and judges sign-off on the unrounded worst slack that ``report.tcl`` now prints with the row, which carries the unit's own name.
     - the table over a scratch copy of the pool bank's run with ``6_final.sdc`` removed, the SPEF's line 20 garbled and the runtime and peak memory lines garbled, each of which failed with its message
   * - 24
     - The interface specification gave no latency from a port event to the register state it changes, no reference edge for the ``CRING_CONS`` rule, no timing of the register slave, an eight-descriptor fetch bound where the engine holds nine, and an error code 9 that the register header named but the engine never writes.
     - medium
     - ``doc/interface.rst`` gives the register slave's commit edge, a table of the edges from each event to its effect, the fetch decision rule, the fetch bound of eight queued places and one register, the overlap and aliasing outcomes and the exact address arithmetic of the descriptor check. ``sw/ppl_regs.h`` no longer defines code 9.
     - ``read_update``, ``status_race``, ``ring_indices``, ``fence``, ``regs``, ``in_place`` and ``fetch_limit`` of ``make test-top``, whose printed latencies match the table
   * - 25
     - The whole-top SDC made every path from ``rst_ni`` false, because the reset is asynchronous at the flops. ``rst_ni`` also forms the register port's ``AWREADY``, ``WREADY`` and ``ARREADY`` and gates the push of every ``ppl_fifo``, so those synchronous paths went untimed in ``make synth`` and in the SDC an integrator takes. ``make synth`` also passed on a negative worst slack, because it checked only that a slack line was printed.
     - medium
     - ``rst_ni`` carries the same input delays as every other input and no exception. The report times its paths to the outputs, the register data pins and, as recovery and removal, the asynchronous pins. The target fails on a negative worst slack or ``rst_ni`` setup slack and on a missing or unparsed figure. The reset tree of the glue that no unit layout holds stays untimed after placement (README, Known issues).
     - ``make synth`` on commit 2da546c, and the same netlist with the clock shortened to 1,000 ps in a scratch copy of the SDC, on which the target failed
