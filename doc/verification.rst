Verification
============

Poplar-FFT is verified by unit testbenches for the hardest units, one top-level testbench that runs the whole engine against a reference model, bounded proofs of the index generators, an accuracy run, and planted faults that the tests must catch. Every simulation runs under Verilator with assertions enabled and a fixed seed, so a failure can be reproduced with the same command. The top-level runs and every unit testbench but the datapath's start the design from random register contents.

Testbench
---------

The top-level testbench ``ppl_tb_top`` instantiates ``ppl_fft_top`` with the default configuration. The testbench drives the register port through an AXI4-Lite agent and answers the AXI4 master port from a memory model with random latency, backpressure and injected ``SLVERR`` and ``DECERR`` responses. A software model sets up the rings, posts descriptors, rings the doorbell and collects records by phase, by ``CRING_PROD`` or by interrupt. The scoreboard predicts every job with the reference model in ``ppl_ref_pkg``, which is written from the specification and matches output samples, ``EXPONENT``, ``PEAK`` and ``SAT_COUNT`` bit for bit. It also checks every bus transfer against the bus rules of the specification, including the strobes and the words between strided samples. Each output burst is given to the job whose next burst it is, and a job whose output shares a word with an earlier job's output can take a burst only after the earlier job's last one, as the specification orders overlapping outputs. Jobs whose outputs share no word are not ordered, so an AW that several of them could take keeps one reading per choice (at most 32) until the strobes of its data or a later AW rule the others out. A burst that no reading explains, or that comes ahead of an overlapping earlier job's output, fails the test. Load bursts are given to jobs the same way, by each job's next expected burst, because the specification leaves the order of different jobs' loads on the read channel free except for ``FENCE``. Where several jobs could take a load burst, the scoreboard keeps one reading per choice (at most 32) until later bursts, output AWs or records rule the others out, and jobs whose remaining loads are identical take the burst in readings of their own. A job's first output AW rules out every reading in which that job's load met an R error. A load burst that no reading explains, or that comes before its descriptor, ahead of a fence or more than two cycles after the job's R error, fails the test. Each R beat follows its AR, so an R error is charged to the job whose burst it ends. The first output AW of every job must follow the last R beat of its own load and of every earlier job's load. A test is a class in ``dv/tests`` that builds jobs and runs them through this environment, and it is selected with ``+TEST=<name>`` and ``+SEED=<n>``.

Stimulus is constrained-random. A job is a ``ppl_tb_job_item`` with ``rand`` size exponents, direction, mode, pass and output shifts, reserved bits, fence, tag, strides and buffer placement, and one ``randomize()`` builds one descriptor. Its constraints hold the legal set of 59 sizes, each descriptor check in the specification's order, the three stride classes, address alignment and 4 KB crossings. The payload is sized and filled in ``post_randomize``. A test selects jobs by ``constraint_mode()``, an inline ``with`` or a helper of ``ppl_tb_gen`` that applies one. The memory model draws its latency range, per-channel backpressure and fault injection (target, response, burst and beat) from a randomized policy object per test. Everything is seeded from ``+SEED``, so a case reruns identically. Note that ``randomize()`` needs the z3 solver at run time.

``ppl_cov`` is bound into ``ppl_fft_top`` and holds the covergroups of the test plan. ``ppl_tb_perf_monitor`` is bound in the same way and measures the pass turnaround and the gap between jobs.

Tests
-----

``make test`` runs every unit testbench, the reference model's self-check, every top-level case of ``TOP_CASES`` in ``dv/top.mk`` and the accuracy run. A test passes when its log ends in ``<n> passed, 0 failed`` with n above zero or ``<name>: PASS``, and a run that stops without that line fails. Every unit testbench also prints a count line such as ``dma: 3195 transfers closed (3195 planned), ...``, and ``dv/unit/result.awk`` fails the test when the line is missing, a count falls short of its plan or the summary does not follow it. A count is held to its plan as a floor, or exactly where the stimulus fixes it (``exact`` in ``result.awk``). Plans are fixed before the run except those given under Limitations. The DMA's burst, beat and response plans are summed over the shapes of the transfers that finished, so a transfer cut by an error plans only up to its error beat, and the number of transfers itself is fixed. The ``perf`` case also needs the line ``perf budget: 0 violations``.

.. list-table::
   :header-rows: 1

   * - test
     - level
     - checks
   * - ``test-model``
     - model
     - the reference model's operators, kernels, pass lists and descriptor checks, and its output against a double-precision DFT and exact spectra on corner, Gaussian, tone and impulse inputs in every mode
   * - ``test-addr``
     - unit
     - ``ppl_plan``, ``ppl_addr_gen`` and ``ppl_bank_map`` against one pass as the specification describes it, for every pass of every size, including twiddle indices and conflict-free banks
   * - ``test-buffers-sram``
     - unit
     - ``ppl_sram_sp`` with random single-port traffic, read data one cycle after the address
   * - ``test-buffers-sram-macros``
     - unit
     - the same traffic on the macro mapping that synthesis uses (``SYNTHESIS`` defined)
   * - ``test-buffers-pool``
     - unit
     - ``ppl_buffer_pool`` claims, releases and lane ports on owned buffers with random traffic, the compute lanes in random bank order and the load and drain lanes in bank order
   * - ``test-buffers-load``
     - unit
     - ``ppl_load`` with its map and window on jobs of every size, with read errors, and the load rate
   * - ``test-buffers-drain``
     - unit
     - ``ppl_drain`` with its index, window and conversion on jobs of every size, and its idle cycles inside and between jobs while W is always ready
   * - ``test-compute``
     - unit
     - ``ppl_compute`` with the buffer pool against reference arithmetic, job after job with the pass turnaround
   * - ``test-datapath``
     - unit
     - the butterfly, twiddle unit and block-floating-point logic against reference arithmetic for every radix and mode
   * - ``test-dma``
     - unit
     - ``ppl_dma`` gather and scatter at every stride class with random client and bus timing, bus errors, burst rules and the client-beat rate of each stride class
   * - ``test-front``
     - unit
     - ``ppl_fifo``, ``ppl_regs``, ``ppl_job_queue`` and ``ppl_completion``, each against its own model, with two seeds, and directed register and ring races: writes without strobes, one-byte index writes, reads at a status update, ``ENABLE`` cleared at a fetch decision, the first fetch after a doorbell, ``DRING_PROD`` past the ring size or behind the fetch index, and ``CRING_CONS`` out of range
   * - ``test-parts``
     - unit
     - ``ppl_bfp_range``, ``ppl_bfp_out_shift`` and ``ppl_drain_peak`` against the rules of the specification
   * - ``fft_sizes``
     - top
     - every power-of-two size in both directions, four rounds of Gaussian input
   * - ``precoding_sizes``
     - top
     - every precoding size in both directions in seeded order
   * - ``precoding_corners``
     - top
     - precoding sizes on corner inputs, compared with their closed-form DFT as well as the model
   * - ``corners``
     - top
     - DC, negative DC, alternating signs and a last-sample impulse at every power-of-two size
   * - ``conjugate``
     - top
     - inverse and forward jobs on conjugate inputs whose output negation of Q must not clamp
   * - ``dynamic_stress``
     - top
     - worst-case inputs per size and direction, with Q at -32768 on every inverse job
   * - ``modes``
     - top
     - every size in fixed mode, unscaled and dynamic jobs mixed in, and saturation counted
   * - ``size_switch``
     - top
     - the largest and smallest size of each class next to each other, then every job different from the one before
   * - ``cover_scaling``
     - top
     - every dynamic pass shift that a first pass of radix 2, 4 and 8 can take, later passes of radix 8, 3 and 5 on zero, impulse, full-scale, tone and random inputs, and fixed-mode jobs without shifts that saturate in the passes and at the output
   * - ``strides``
     - top
     - every pair of stride-class edges, random strides at every size class, spans that end just below 2^40
   * - ``fence``
     - top
     - fenced jobs that read the output of the job before, fences behind failed jobs, random fences, and a fenced job on an idle engine
   * - ``backpressure``
     - top
     - random bus timing, ring sizes and software habits per phase, with one error response per phase
   * - ``rejected``
     - top
     - every descriptor check between legal jobs, and spans at the top of the address space
   * - ``read_error``
     - top
     - R errors in mid-load, on one descriptor of a fetch burst, and on the first, last and random beats of loads
   * - ``drain_error``
     - top
     - B errors on output bursts, strided outputs, and records that stay valid
   * - ``record_error``
     - top
     - failed record writes, ``ERR_STATUS``, ``ERR_COUNT``, ``FIRST_INDEX`` and ``irq_o``
   * - ``ring_full``
     - top
     - a completion ring of two slots that software frees slowly
   * - ``reset``
     - top
     - reset at four moments under traffic, the memory left by jobs without a record (every sample old or the model's value, the words between samples and the record slots intact), an access in the first cycle after reset, and reset after ``STATUS.IDLE``
   * - ``in_place``
     - top
     - outputs over their own input at both size classes, both directions and unit and larger strides, outputs over the input of a job queued ahead, and outputs over an earlier output, each checked by the scoreboard and again by the test's own bus monitor, with every job's first output AW after the last R beat of its own and every earlier load, and memory left holding the later job's samples
   * - ``overlap_inputs``
     - top
     - twelve rounds of five jobs posted together on one source buffer (an identical pair, another size, another stride class and a later start), six of them on a busy bus and two with an R error in the shared buffer, with at least half the rounds reaching a load burst that two jobs could take
   * - ``twin_error``
     - top
     - eighteen rounds of two or three jobs with identical inputs at unit, short and long strides, each round with one R error on the first, second or third read of one input beat, with exactly one of the twins ending with ``LOAD`` and every other record and output checked, after a replayed bus in which the later twin loads first and fails
   * - ``interleaved_outputs``
     - top
     - 24 pairs of jobs whose outputs interleave without a shared word (stride 3 offset by 256 or 512 bytes, equal strides of 5 or more, and strides S and 2S), posted lower-first and higher-first in both directions, every output checked bit for bit
   * - ``regs``
     - top
     - reset values, unmapped offsets, read-only registers, field widths, strobes and the ring setup lock
   * - ``ring_resize``
     - top
     - fenced jobs across resizes of one or both rings, the indices each resize clears, ring writes ignored while enabled or busy, and no fence delay after a resize
   * - ``status_race``
     - top
     - W1C clears of ``IRQ_STATUS`` and ``ERR_STATUS`` from three cycles before to three cycles after a completion sets them, repeated until each same-cycle meet has been hit four times, with the set never lost, the same-cycle outcome of the register meet table, and every failure counted in ``ERR_COUNT``
   * - ``ring_indices``
     - top
     - no fetch before the ``DRING_PROD`` write's B plus two cycles, a doorbell followed by ``ENABLE`` cleared two to four cycles after its B (each of two and three cycles seen, the closest the one-write-at-a-time slave allows), and ``CRING_CONS`` values ahead, behind and a ring size behind on a full four-slot ring, each letting through the records the specification allows
   * - ``ring_wrap``
     - top
     - 65,579 descriptors, mostly rejected, with legal jobs on both sides of index 65,536, the index registers read as wrapped 16-bit counts, ``DESC_INDEX`` and ``PHASE`` across the wrap, a completion ring held full across it, and ``FIRST_INDEX`` of a record error after it
   * - ``fetch_limit``
     - top
     - a full completion ring holding a fenced job, with ``DRING_CONS`` eight descriptors past the last job whose load has started, or nine when the fenced job has entered the load stage with its AR held, the queue of eight seen full, and ``DRING_CONS`` equal to the descriptors returned on the bus
   * - ``reset_cut``
     - top
     - reset cutting a register write with AW, W or both taken or its B presented (one ``SLVERR``), every register back at its reset value and the next write stored, and reset from three cycles before to three after a failed record write, repeated until the last offset with the response pending and the first with it taken have each been hit four times, with ``ERR_STATUS``, ``ERR_COUNT`` and ``IRQ_STATUS`` at zero after it
   * - ``cring_ahead``
     - top
     - ``CRING_CONS`` written ahead of ``CRING_PROD`` while record responses are held back, with a ring's worth of records written at once and the next one held
   * - ``read_update``
     - top
     - reads of ``IRQ_STATUS`` accepted at the edge that sets it (old value, then the new one on the next read), and of ``CRING_PROD`` and ``ERR_COUNT`` around a record, each register read four times in its update cycle and four times one cycle later
   * - ``reg_lanes``
     - top
     - ``DRING_SIZE`` and ``CRING_SIZE`` writes without byte 0, W1C writes without byte 0, and one-byte writes of ``DRING_PROD`` and ``CRING_CONS`` that leave the other bytes and act on the doorbell and the ring
   * - ``driver_indices``
     - top
     - descriptors posted after a collection with no jobs, which must leave ``DRING_PROD`` alone until the test's doorbell, and 65,600 descriptors through the software model with every record checked under its own number past 65,535, and a post into a ring full of unannounced descriptors that rings the doorbell exactly once
   * - ``sat_count``
     - top
     - ``SAT_COUNT`` of unscaled jobs of 3,000 to 4,096 points against the model, back to back and with an output B error
   * - ``stride_rate``
     - top
     - one beat a cycle at strides 1 to 4 from the first data beat to the last, and the specification's rate at strides of 5 or more with a 100-cycle and a 20-cycle memory
   * - ``perf``
     - top
     - the throughput and small-job targets, pass turnaround and the gap between jobs in compute
   * - ``file``
     - top
     - the jobs of ``dv/tests/cases/file_jobs.txt``, with the output written back to a file
   * - ``test-dma-rate``
     - unit
     - the DMA alone at strides 5, 64 and 65,535 against a memory of 3, 20 and 100 cycles, to the specification's rate bound
   * - ``make accuracy``
     - top
     - SQNR of Gaussian and tone jobs against a double-precision DFT, from the top-level binary
   * - ``make formal``
     - formal
     - the proofs of the formal verification document and their simulation
   * - ``make mutants``
     - all
     - each planted fault of ``dv/mutants/mutants.tsv`` is caught by its test or proved equivalent, except the waived rows and the rows marked survives, which are listed under Limitations

Cases in ``TOP_KNOWN_ISSUES`` fail for a reason that the README lists, and ``TOP_KNOWN_FAILURE_<test>`` in ``dv/top.mk`` holds the error line that the test prints for it. Such a case counts as a known issue only when that line is its one error and the failure it ends on. A listed case that fails in any other way, or passes, fails the suite, which keeps the list true. ``make regress SEEDS=n`` runs every top-level test, or those of ``REGRESS_TESTS``, on n fresh seeds outside CI and prints each failing test:seed. Because the seeds are new, it applies the same rule to every run of a listed test, whatever its seed. A seed it finds failing is added to ``TOP_CASES``.

Cover points
------------

Every cover point is a plain coverpoint or cross in ``dv/coverage/ppl_cov.sv``. Verilator's ``get_coverage()`` returns 0 and it ignores ``binsof``, so every bin is a legal case, and ``make coverage`` reads the hit counts from the merged data file. Only the top-level cases sample them. The report counts the bins of every coverpoint as well as those of every cross, 336 in all, while the table gives only the bins of the cross where a cover point is a cross.

.. list-table::
   :header-rows: 1

   * - cover point
     - bins
     - sampled at
   * - size and direction
     - each of the 59 legal sizes, forward and inverse (118)
     - a job accepted by compute
   * - mode and size class
     - dynamic, fixed and unscaled, power of two and precoding (6)
     - a job accepted by compute
   * - size class switch
     - power of two to precoding, precoding to power of two
     - a job accepted by compute, against the one before it since reset
   * - stride class and side
     - stride 1, 2 to 4, and 5 or more, on the load read and the output write (6)
     - a request of the load or the drain taken by the DMA
   * - rejected descriptor
     - ``FETCH``, ``SIZE``, ``MODE``, ``SCHEDULE``, ``STRIDE`` and ``ADDRESS``
     - a job leaving the descriptor queue
   * - R error in a load burst
     - single-beat burst, first, middle and last beat
     - the R handshake of a load burst with ``SLVERR`` or ``DECERR``
   * - descriptor fetch error
     - any R error on a descriptor burst
     - the R handshake
   * - B error
     - output data, completion record
     - the write response that the DMA returns to each writer
   * - fence
     - a fenced job that waited, one that did not
     - a legal fenced job entering the load, compared with the sequence number the completion owes
   * - completion ring full
     - a record ready while the ring is full
     - the completion stage
   * - descriptor queue occupancy
     - 0 to 8 decoded descriptors
     - every cycle out of reset
   * - first-pass shift
     - radix 2, 4 and 8, each shift from -17 to -1 (51)
     - the first group of the first pass of a dynamic job at the butterfly input
   * - later-pass shift
     - radix 8, 3 and 5, each with a shift of -17, -4 to -1, 0, 2 and 3 (15)
     - the first group of every later pass of a dynamic job
   * - saturation
     - fixed and unscaled mode, events in the passes and at the output conversion (4)
     - the result of compute, and the record result of the drain
   * - reset while busy
     - descriptor queue, plan, load, compute, drain and completion stage
     - the first clock edge with ``rst_ni`` low, from the busy flags of the cycle before

The shift bins follow from the dynamic scaling rule. A load peak has at most 16 bits (Q of -32768 negated by an inverse job), so a first pass shifts by b - 17 with b = bits(P) from 0 to 16. A later pass reads words whose operands the shift before brought to at least 2^15 in one component. Its kernel output then has a component of at least 2^15 / (sqrt(2) * 2^g), which gives b of 13 or more, and the stored words stay below 2^19. A later pass therefore shifts by -4 to 3, never by 1 (b of 17 gives 0, b of 18 gives 2), or by -17 when every word of the job is zero.

Coverage
--------

``make coverage`` runs ``make -k test`` and then reports, so a failing test still leaves the figures of the others, and the target fails if either part fails. The test builds are compiled with ``--coverage-line --coverage-user``, and every simulation run writes its own data file to ``build/cov/data``, so one run of the suite serves both. The target merges the data files with ``verilator_coverage`` and runs ``dv/coverage/ppl_cov_report.py``. The script counts a coverage point once however many builds, instances and parameter sets contain it, and the point is hit when any run hit it. It then writes ``build/cov/merged.info``, prints the line and branch figures of every module with the total and the cover point count, and lists each line and branch not hit in ``build/cov/missed.txt``.

A branch is a coverage point on a source line that holds more than one point, as ``verilator_coverage --write-info`` reports it: the two arms of an ``if``, an ``else if`` and its alternatives, and the two results of a conditional operator.

The targets are these:

.. list-table::
   :header-rows: 1

   * - figure
     - target
   * - lines of every RTL module and of the whole RTL, merged over the unit and top-level runs
     - 90 %
   * - branches of every RTL module and of the whole RTL
     - 90 %
   * - cover point bins
     - every bin hit

The target fails on a figure below its target, an unhit bin, a data file that is missing or older than the run, a line of the coverage data that the script does not parse, an RTL module without data, and an exclusion that matches no line. Setting ``COVERAGE=`` on the make command line builds the tests without instrumentation, which the planted-fault runs use, and ``make coverage`` then fails at once.

Exclusions
~~~~~~~~~~

Every exclusion is a row of ``dv/coverage/exclusions.tsv`` with the files it applies to, a pattern for the first and the last source line it covers, and its reason. Code may be excluded only if it is assertion-only or simulation-only, runs only at elaboration (a function that only sets a localparam), or is a default that cannot be reached, and the reason must say which. Code that no test reaches yet is never excluded. It is listed in ``missed.txt`` and needs a test.

Limitations
-----------

Scoreboard
~~~~~~~~~~

The alternative readings that the scoreboard keeps for load and output bursts are limited to 32, and an overflow can only fail a test. The most readings seen were 9 for loads (``overlap_inputs``) and 2 for outputs (``interleaved_outputs``). The engine drains in descriptor order, so the pairs of ``interleaved_outputs`` that are posted higher-first never compete for an AW and check only the placement. No case places outputs at strides of 8 or more that interleave at odd-beat offsets. An interleaved AW is settled by the strobes of its data, so a strobe fault there may be reported against the other job of the pair. On the seeds run the engine never loaded the later of two twins first, which is why ``twin_error`` also presents that order to the scoreboard through a replayed bus.

Register races
~~~~~~~~~~~~~~

``status_race``, ``read_update`` and ``reset_cut`` are held to four hits of each exact meet cycle of the register port. In ``ring_indices`` the B of the ``ENABLE`` write follows the doorbell's B by two or three cycles, which is the closest that the one-write-at-a-time register slave allows. The no-fetch check of that test has been seen to fail only on faults planted in the testbench, because verification does not open the body of an RTL module.

Count plans
~~~~~~~~~~~

Some count plans of the unit testbenches remain floors. The FIFO's words and the register block's responses depend on handshakes, and the compute testbench's gap and reset-phase checks depend on the design's accept timing. The random jobs of the descriptor-queue testbench and the ranges and peaks of ``test-parts`` are planned as the stimulus runs, so a loop cut short inside the posting or closing code would lower the plan along with the count. ``make mutants`` treats a missing count line as no verdict, not as a kill.

Coverage
~~~~~~~~

Verilator places no coverage points in package functions, so the functions of ``ppl_pkg`` and ``ppl_plan_pkg`` are outside the figures. Every job runs them, and ``make test-addr`` checks the plans they build. A case item or an ``if`` arm of a function that ends in ``return`` gets its counter after the return and so always reads zero. Such lines show as not hit in ``ppl_addr_gen`` and ``ppl_load_map``, which every job of a precoding size runs, and in ``ppl_bfp_out_shift``, which every job runs. They are left in the figures rather than excluded.

``ppl_dma_split`` handles a zero stride that the descriptor check already rejects, and no test drives it. No job can bring ``SAT_COUNT`` to its hold at 65,535 through the ports, so the hold is tested in the drain unit test from an intake count near 65,535 (``make test-buffers-drain``). The compute stage's own hold is the one line of ``ppl_compute`` that coverage does not reach.

Stimulus
~~~~~~~~

Constrained-random draws do not reach the sizes uniformly, and 128 points comes up in about 20 % of free draws. The directed sweeps ``fft_sizes`` and ``precoding_sizes`` therefore carry every size.

Reference model
~~~~~~~~~~~~~~~

The self-check of the reference model (``make test-model``) allows 2 lsb instead of 1 lsb on full-scale DC and alternating-sign inputs at precoding sizes, and 1.25 lsb rms instead of 1.0 on impulses. The tighter bounds were missed by 1.05 lsb at 972 and 1,944 points and by 1.045 lsb at 1,024 points, and these figures were traced by hand through the arithmetic of the specification.

Proofs
~~~~~~

The proofs of the formal verification document are bounded, except the buffer-pool ownership proof, which is a k-induction. Stalls are proved at 12 points in the load map and at 12 and 36 points in the drain index. The ``bursts`` and ``samples`` tasks of the DMA proof use reduced configurations. The progress bounds of the control proofs hold only for an environment that answers within one or two cycles, and compute and drain are abstracted as an in-order queue in the order proofs. The formal verification document gives the limits of every proof in its own sections.

Planted faults
~~~~~~~~~~~~~~

Two rows of ``dv/mutants/mutants.tsv`` are waived (m10 and m29), each with its reason in the table, and 8 are proved equivalent instead of being caught by a test (m15, m23, m26, m32, m34, m54, m58, m61). m47 and m59 add only out-of-range reads, which Verilator folds to zero, and m41 and m42 add only out-of-range writes, which Verilator drops while Yosys turns them into writes of an unknown value to element 0. These four are caught by the bounded proofs of ``formal-data``, which leave every unknown value free, and not by a simulation. m41 and m42 were proved equivalent until the Winograd kernels took registered terms, after which eqy could no longer prove them. m44 left the table when the credit update of the descriptor queue was rewritten and its line was removed. No row is marked survives. Such a row is a fault that no test catches and no proof settles, and it is listed in this section.
