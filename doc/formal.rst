Formal verification
===================

Every sample of a job passes through three index generators on its way from the load to the drain: the load map (sample n to storage index t), the address generator (one pass of the plan, lane by lane) and the drain index (output k to storage index t). Each of them must visit the N storage indices of the job exactly once, and every index reaches the buffer pool through ``ppl_bank_map``. The checks in ``dv/formal`` prove, with SymbiYosys, that each generator is a bijection onto the N storage indices and that the address generator never puts two valid lanes of one cycle into the same bank. They cover every legal size up to 128 points: 12, 24, 36, 48, 60, 72, 96, 108, 120 and 128.

Two more harnesses check the control around the samples. ``ppl_formal_pool`` proves that every buffer is held by exactly one of the free list, the load, the compute source, the compute destination and the drain, so a buffer is never held twice or lost. ``ppl_formal_dma`` checks ``ppl_dma`` against the AXI4 master rules of the interface specification (section "Bus master behaviour").

Each harness takes the size as the parameters ``P2``, ``P3`` and ``P5`` and builds its plan with ``ppl_plan_pkg::plan_of``. Expected values come from ``ppl_formal_ref_pkg``, which is written from the specification (sections "Groups and storage", "Load" and "Output") with divide and modulo and never reads the plan's generated constants. The harness turns them into constant tables over the N indices, so the solver only looks values up.

Technique
---------

A harness captures a watched storage index (``watch_i``) while the reset is asserted, and the proof leaves it free below N. A counter adds up how often the watched index is issued. It must never pass one, and it must be exactly one once the pass or the job is over. Because the watched index is free, the proof covers every index at once. The reset is asserted in the first cycle only, and the harness then starts exactly one pass or one job.

The load map and the drain index put out (bank, offset) rather than t. For them the watched index is compared through the reference bank rule, and ``ppl_formal_bank`` proves separately that (bank, offset) is injective over the N indices of every size, so a place hit exactly once is an index hit exactly once.

A few load and drain proofs also stall. A stall is a cycle in which a beat is due and the harness holds back the beat valid (load) or the W ready (drain). The proof allows a fixed budget of stall cycles, and the run must still end within its stall-free limit plus one cycle per stall. Stalls make the beat count symbolic, so these harnesses compare the place of a beat only for the beat that holds the watched index, whose reference does not change over time. Because the watched index is free, every beat is still compared.

Buffer ownership
----------------

``ppl_formal_pool`` drives the claim and release ports of ``ppl_buffer_pool`` from free inputs and keeps the set of buffers that each user holds. A granted claim adds the buffer to the claimant's set and a release removes it. Further free inputs hand buffers from the load to the compute source, between source and destination, and from the destination to the drain, as the compute stage does between passes and jobs. The lane ports stay idle, because ownership does not depend on them. The proof assumes the rules that the users keep:

- a claim stays asserted until it is granted,
- the load and the drain release only buffers they hold,
- a hand-over moves only a buffer that the giving role holds, and a buffer goes to one place at a time,
- ``head_has_dst_i`` is high only while the compute stage holds a destination.

Every buffer must then be in exactly one user's set or in the free list (``free_o``). A load claim granted while ``head_has_dst_i`` is low must leave a buffer free for the destination claim, and a destination claim must be ready whenever a buffer is free.

Bus master rules
----------------

``ppl_formal_dma`` connects ``ppl_dma`` with two read and two write clients to free client and memory inputs. The proof assumes these rules of the clients and the memory:

- a request stays valid with a stable payload until it is taken, and has a 16-byte aligned address and nonzero beats and stride,
- write data stays valid and stable until it is taken, with every strobe set, as both write clients send it,
- R and B stay valid and stable until they are taken and carry ID 0,
- R comes only for an accepted AR, with RLAST on beat ARLEN + 1 of the oldest outstanding read,
- B comes only for a burst whose AW and last W beat have been accepted.

The ready signals of the memory and of the read clients are free.

.. list-table::
   :header-rows: 1

   * - check
     - rule
   * - ``ar_held``, ``aw_held``, ``w_held``
     - VALID stays high and the payload stable until READY
   * - ``reads_bounded``, ``writes_bounded``
     - at most ``Cfg.max_reads`` reads (AR to last R) and ``Cfg.max_writes`` writes (AW to B) outstanding, eight each by default
   * - ``ar_legal``, ``aw_legal``
     - the attributes of the specification's table, ``xLEN`` 0 to 15, and no burst across a 256-byte boundary, so none across 4 KB
   * - ``w_after_aw``, ``w_last_matches``
     - a W beat only after its burst's AW was presented, exactly AWLEN + 1 beats per burst with WLAST on the last
   * - ``aw_address_matches``, ``transfers_covered``
     - at strides 1 to 4 the bursts cover every beat from the one holding the first sample to the one holding the last, in order, and at larger strides each sample gets one single-beat burst at its own beat
   * - ``w_strobes_match``
     - a W beat strobes exactly the bytes of the transfer's samples that it holds, and at least one
   * - ``transfers_in_turn``, ``w_in_transfer``
     - write transfers are served one at a time, and no W beat falls outside a transfer

Harnesses
---------

.. list-table::
   :header-rows: 1

   * - harness
     - design under test
     - properties
   * - ``ppl_formal_bank``
     - ``ppl_bank_map``
     - bank equals the reference bank rule, two different indices below N never share (bank, offset)
   * - ``ppl_formal_pass``
     - ``ppl_addr_gen`` and eight ``ppl_bank_map``
     - valid lanes below N, lane k on leg k of its butterfly with the lane-valid pattern of the radix, ``odd_sum_o`` equals the reference, distinct banks among valid lanes, watched index at most once and exactly once after ``last_o``, group count equal to ceil(N/8), N/6 or N/5, no ``valid_o`` or ``busy_o`` after the last group, pass finished within the group count plus 10 cycles when ``ready_i`` stays high
   * - ``ppl_formal_load``
     - ``ppl_load_map``
     - (bank, offset) of sample n equals the reference, ``ctx_o`` matches the beat, watched index at most once and exactly once per context after its last beat, context 0 done within N/4 + 13 cycles of reset plus one cycle for every cycle it was not fed
   * - ``ppl_formal_drain``
     - ``ppl_drain_index``
     - (bank, offset) of output k equals the reference, context and last tags, watched index at most once and exactly once after the last beat, no beat after it, last beat taken within N/4 + 10 cycles of reset plus one cycle for every cycle a beat waited
   * - ``ppl_formal_pool``
     - ``ppl_buffer_pool``
     - one holder per buffer, the load claim leaves a buffer for the destination claim, the destination claim served while a buffer is free
   * - ``ppl_formal_dma``
     - ``ppl_dma``
     - the checks of the table above

Every property is written twice in its harness: as immediate assertions under ``FORMAL`` for the proof, and as concurrent assertions for simulation, where ``|=>`` and ``|->`` replace the registered forms.

Proof depth
-----------

The address proofs are bounded model checks with ``smtbmc bitwuzla``. A bound that reaches past the end of the pass or job, with the start-up allowance and the stall budget included, covers the whole run from reset, so the depth of each task is set from its size in the ``.sby`` file. The buffer pool proof is a k-induction with ``smtbmc bitwuzla`` and holds at every depth. The DMA proofs are bounded model checks with ``abc bmc3``.

.. list-table::
   :header-rows: 1

   * - proof
     - depth in cycles
   * - bank map
     - 1
   * - pass with G lane groups
     - G + 14
   * - load of N/4 beats
     - N/4 + 16
   * - drain of N/4 beats
     - N/4 + 13
   * - load of 12 points, up to 4 stall cycles
     - 23
   * - drain of 12 points, up to 4 stall cycles
     - 20
   * - drain of 36 points, one run of up to 8 stall cycles
     - 30
   * - buffer pool
     - k-induction, base case 8
   * - DMA read side (``read``)
     - 16
   * - DMA write handshakes and outstanding bound (``write``)
     - 16
   * - DMA W beats per burst, two bursts outstanding (``bursts``)
     - 14
   * - DMA write addresses and strobes at stride S = 1 to 4 (``samples_sS``)
     - 13
   * - DMA write addresses and strobes at strides 5 to 8 (``samples_wide``)
     - 13

The address generator's ``ready_i`` is free in the pass proofs, so stalls are covered. The other load and drain proofs feed a beat on every cycle to context 0 and take a beat on every cycle, because free beat timing turns the counters symbolic and a proof with stalls at every size would take several minutes per size. The stalling proofs use the smallest size with up to 4 stall cycles anywhere in the run. The drain is also proved at 36 points with one run of up to 8 consecutive stall cycles, which is enough to fill its 8-beat output queue and use up its credits. Stalls placed freely at 36 points took several minutes. Random gaps, random backpressure and two interleaved load contexts are covered by the simulation at every size.

Each DMA task drives one side and checks one group of rules, because the unrolling of the whole DMA grows too fast. The ``read`` and ``write`` tasks run the default configuration with eight bursts outstanding, and depth 16 reaches the ninth burst on each side. The ``bursts`` task limits the DMA to two outstanding bursts. The ``samples`` tasks use one write client, two outstanding bursts, request addresses below 1 KB and transfers of up to 8 client beats. Strides 1 to 4 get a task each, and ``samples_wide`` leaves the stride free from 5 to 8. The lane of a wide sample depends on the stride modulo 4, so these four strides give every lane pattern, and a larger stride only adds a larger value to the word address. At depth 13 a transfer has its first W beat by cycle 5, so each ``samples`` run sees up to eight W beats, enough for one page split or a second transfer.

Simulation
----------

``ppl_formal_tb`` instantiates every harness for every size under Verilator with the concurrent assertions enabled. It first sweeps every pair of indices below 128 through the bank harness, then runs every watched index from 0 to 127 (reduced modulo N) twice, once at full rate and once with random gaps, backpressure and context interleaving from a fixed seed. Beside these runs, the buffer pool and DMA harnesses get 20,000 cycles of random traffic from their own reset, in which every user, client and the memory keep the rules that the proofs assume. Strides of 1, 2, 3, 4, 5, 7 and 65,535 and R and B errors are mixed in. Each harness instance counts its assertion failures, and the testbench reports one result per instance plus one for runs that did not finish. The buffer pool and DMA results also fail when no buffer was claimed or released, or no read or write burst completed.

Running
-------

.. list-table::
   :header-rows: 1

   * - command
     - what it does
   * - ``make formal``
     - every proof with four jobs, then the simulation, and fails if any proof fails, is undecided or times out
   * - ``make -f dv/formal/unit.mk formal-pass-n60_p1``
     - one pass proof (size 60, pass 1), likewise ``formal-bank-n60``, ``formal-map-load_n60``, ``formal-map-drain_n60`` and ``formal-map-drain_stall_n36``
   * - ``make -f dv/formal/unit.mk formal-dma-samples_s3``
     - one DMA proof, likewise ``formal-dma-read``, ``formal-dma-write``, ``formal-dma-bursts`` and ``formal-pool-ownership``
   * - ``make -f dv/formal/unit.mk formal-sim``
     - the simulation alone

Results go to ``build/formal``. The log of a proof is ``build/formal/<kind>_<task>.log``, and a failing proof leaves its counterexample in ``build/formal/<kind>_<task>/engine_0/trace.vcd``.

Limits
------

The twiddle indices are not checked here, because ``make test-addr`` covers them. Sizes above 128 points are left to the unit testbenches, because the proof depth grows with N. Stalls are proved only at 12 and 36 points.

The pool proof checks the pool against abstract users that may do anything the rules allow. It does not prove that ``ppl_load``, ``ppl_compute`` and ``ppl_drain`` keep those rules. The pool's own assertions check the claim and release rules in the top-level tests. The DMA proofs are bounded, and the ``samples`` tasks cover only the reduced configuration above. The read data that the DMA packs for its clients is not checked here, because ``make test-dma`` checks it against its memory model.

Job order, progress and the fence
---------------------------------

``ppl_job_queue`` numbers each descriptor when its second beat arrives, with ``seq`` (modulo 2^8) beside ``desc_index``, and the number then travels with the job. The load stage sends a job with an error to ``ppl_completion`` as a token on the side queue, and every other job goes on to compute and drain. ``ppl_completion`` merges the token queue and the result queue by taking whichever head holds the next expected ``seq``, and it returns ``owed_seq_o``, the ``seq`` of the oldest record still waiting for its write response, to the load. A number can therefore be lost or duplicated in three places: where it is given, at the merge, and at the fence. Each has its own harness.

.. list-table::
   :header-rows: 1

   * - harness
     - design under test
     - properties
   * - ``ppl_formal_order_queue``
     - ``ppl_job_queue`` with ``desc_prefetch`` 2 on a ring of four descriptors
     - jobs leave with ``desc_index`` and ``seq`` counting up from 0 without a gap, each job's tag is the ring index of the descriptor posted in its slot (0 for ``FETCH``), every read request is 32-byte aligned, holds whole descriptors and ends inside the ring, at most two fetches are outstanding, and in the bounded runs ``DRING_CONS`` never waits more than 12 cycles to advance while a posted descriptor has not arrived
   * - ``ppl_formal_order_completion``
     - ``ppl_completion`` with ``token_depth`` 2, ``cpl_depth`` 1, ``drain_contexts`` 1 and ``max_writes`` 2
     - record c goes to ``CRING_BASE`` + 16 * (c mod 2^LOG2) with ``PHASE`` equal to NOT bit LOG2 of c, reserved bits 0 and every strobe set, and no record request is presented while c - ``CRING_CONS`` is at or above the ring size. ``CRING_PROD`` counts write responses, good or bad, and ``owed_seq_o`` counts them modulo 2^8. Of any two jobs, the earlier one's record is written exactly once and before the later one's, with its own tag, error code, exponent, peak and saturation count (0 for a token, ``DRAIN`` after a drain write error). In the bounded runs a record's write response follows within the bound given below
   * - ``ppl_formal_order_fence``
     - ``ppl_load`` (two contexts) and ``ppl_completion`` connected as in ``ppl_fft_top``
     - a fenced job presents its read request only when every earlier record has its write response, requests leave in job order, and in the bounded runs the request follows the last earlier write response within 4 cycles. A cover task shows a fenced job released after the completion ring was full while it waited

The two jobs of the order check are picked by a free input that marks them with ``desc_index`` 1 and 2, while every other job carries 0. Because any pair can be picked, the check holds for every pair without counting jobs, and a job that is lost or duplicated breaks it for some pair. In the queue and fence harnesses the job is known at the ports by its tag or its source address, which the harness sets from the ring index or from ``seq`` and the fence bit.

Assumptions
~~~~~~~~~~~

The environment of ``ppl_formal_order_queue`` is this:

- Software posts one descriptor or fills the ring, and keeps ``DRING_PROD`` - ``DRING_CONS`` at or below the ring size. The ring base is 0 and the ring is never resized. ``CTRL.ENABLE`` is free.
- The DMA returns two beats per descriptor for accepted requests only, in request order. A beat without error carries the newest descriptor posted to its slot, a legal 12-point job whose tag is that descriptor's ring index. Any beat may carry an error and then a free tag, and after an error beat the transfer may end at any descriptor boundary, which includes the DMA's end at the newest issued burst.
- The load stage takes jobs when it likes.

The environment of ``ppl_formal_order_completion`` is this:

- Jobs come in ``seq`` order from one head, as the load stage presents them. A job with an error goes to the token input with a code from 1 to 7. Every other job passes an in-order queue of two entries, which stands for compute and drain, and reaches the result input with error 0 and free exponent, peak and saturation count.
- A drain write completion, with a free error bit, arrives only for a job that has entered that queue, so it can come before or after the result.
- The write client takes AW and W when it likes. A write response, with a free error bit, comes only for a record whose AW and W have both been taken, in order.
- Software moves ``CRING_CONS`` by one or up to ``CRING_PROD`` and never past it. In the ring task it resizes the ring (LOG2 from 1 to 12, new base) only while the completion stage, the write client and the jobs around it are idle. The order and progress tasks keep a ring of two records.

The environment of ``ppl_formal_order_fence`` is this:

- Jobs are 12-point jobs (three beats) with free ``FENCE`` and a free ``SIZE`` rejection, in ``seq`` order.
- The DMA returns the beats of each accepted read in order with the load's context tag. Any beat may carry an error, after which the read may end at any beat.
- Buffer claims are granted when the harness likes, with a free buffer number.
- Compute, drain and the drain write completions behave as in the completion harness, the write client always takes AW and W, and the ring holds two records.

Progress
~~~~~~~~

A progress property holds only while the environment answers within a bound. In the bounded runs every request, beat, claim, result, drain completion and write response that is due arrives within the stated number of cycles, and software frees written records within the same number.

.. list-table::
   :header-rows: 1

   * - property
     - environment bound
     - result
   * - a descriptor arrives while R errors cut fetches short
     - 2 cycles
     - ``DRING_CONS`` advances after at most 12 cycles without change
   * - a job's record is written once the completion stage holds it and every earlier job with their drain completions
     - 1 cycle
     - its write response returns within 8 cycles
   * - a fenced job is released once the last earlier record has its write response
     - 2 cycles
     - its read request is presented within 4 cycles of that response

Errors stay free in these runs (R errors on descriptor fetches and loads, B errors on outputs and records), so no error stops the queue or the completion stage within the bound.

Results
~~~~~~~

Every task is a bounded model check with ``smtbmc yices``, except the cover task. The FIFO memories are mapped to registers before the check. The CPU times were measured on a shared eight-core machine under load and add up to about six minutes.

.. list-table::
   :header-rows: 1

   * - task
     - properties
     - depth in cycles
     - CPU time
   * - ``completion_ring``
     - ring layout, ring room, ``CRING_PROD``, ``owed_seq_o``
     - 16
     - 27 s
   * - ``completion_order``
     - order and content of every pair of records
     - 11
     - 43 s
   * - ``completion_progress``
     - record written within 8 cycles
     - 20
     - 32 s
   * - ``queue_order``
     - job order, tags, read requests
     - 23
     - 76 s
   * - ``queue_progress``
     - ``DRING_CONS`` advances within 12 cycles
     - 24
     - 70 s
   * - ``queue_credit``
     - fetch credits, queued and checked descriptors and owed fetch counts add up to the prefetch of three
     - 22
     - 123 s
   * - ``queue_credit_cover``
     - a dropped fetch ends in the cycle a job leaves, at a prefetch of three
     - reached at step 14 of 16
     - 2 s
   * - ``fence``
     - fence held, request order, release within 4 cycles
     - 12
     - 54 s
   * - ``fence_cover``
     - fenced job released after a full completion ring
     - reached at step 10 of 12
     - 55 s

``ppl_formal_control_tb`` runs the same harnesses under Verilator with the concurrent assertions of the harnesses and of the design enabled: two completion harnesses (free bus, and bus and software within one cycle), two queue harnesses (free, and within two cycles) and the fence harness, bounded in every other run. It makes 300 runs of 400 cycles from reset with a fixed seed. Each harness counts its assertion failures, and a harness also fails when it checked no marked pair, no job, no fetch cut short by an error or no fenced request, or when no fenced job was released after a full ring.

``make -f dv/formal/control.mk formal-control`` runs these tasks with four jobs and then the simulation, and ``make formal`` includes it. One task runs as ``make -f dv/formal/control.mk formal-control-fence``, and the simulation alone as ``formal-control-sim``. Logs and counterexamples go to ``build/formal-control``.

These checks were shown to fail on planted faults in copies of the RTL: a token picked without an exact ``seq`` match (``completion_order``), an owed count that skips on a record write error (``completion_ring`` and ``fence``), a fence flag set for the wrong jobs or cleared late (``fence``), a refetch that restarts one descriptor early (``queue_order`` and the simulation), a queue that loses the room of the descriptors missing from a cut fetch (``queue_progress`` and the simulation), and a queue that returns the wrong credit for a dropped fetch ending as a job leaves (``queue_credit``, and the directed scenario of the queue's unit test). The two credit tasks run the queue harness with a prefetch of three, because at the default of two that leg of the credit update cannot be reached.

Limits
~~~~~~

The depths cover a few jobs each, so ``seq`` never wraps past 2^8 in a proof, and the progress bounds are proved only within the stated depth and at the stated environment bounds. Compute and drain are an in-order queue here, and their own order is left to the top-level tests. The queue harness never clears the descriptor ring, and its descriptors differ only in the tag.

Bank routing, the load peak and the Winograd kernels
----------------------------------------------------

Three harnesses check data paths whose faults can hide behind an X. A select past the end of a packed array reads X by the language rules, but Verilator reads it as zero, so a fault that only adds such a read passes every simulation. A write past the end of an unpacked array is dropped by the language rules and by Verilator, while yosys turns it into a write of X to element 0. The proofs treat each X as a value the solver may choose freely in every cycle, which is how the synthesized logic can behave.

``ppl_formal_pool_bank`` drives the bank-k requests of the four ports of one ``ppl_buffer_pool_bank`` and the four ports' buffers from free inputs, with the writes on ports 0 and 2 as in ``ppl_buffer_pool``. The bank's buffer and a watched offset are captured while the reset is asserted and are free. The proof assumes that at most one valid request names the bank's buffer in a cycle, which is the rule of the pool. The harness keeps the last word that a port wrote to the watched offset. When a later request of a read port reads that offset, the bank's read data in the next cycle must equal the kept word. Because the SRAM contents start free, this fails when a write lands on another offset, carries other data or is dropped, when a read writes, or when any other access disturbs the watched word. The SRAM is ``ppl_sram_sp`` as synthesized, 512 words of 40 bits built from the ``fakeram7_256x32`` and ``fakeram_512x8`` models in ``syn/macros``.

``ppl_formal_load_peak`` runs the whole ``ppl_load`` with the default configuration of two contexts. Nothing is abstracted. Jobs of 12 points are offered at free times with a free direction. The harness answers the read requests in order with three beats each, at free times and with free sample data, and the claim, request and loaded handshakes are free. Read errors and rejected jobs do not occur. For every job the harness forms the load peak P_(-1) of the specification (section "Dynamic scaling") from the beats it sent, with the words formed as in section "Load", so Q is negated exactly for an inverse job. At every loaded handshake all beats of the job must have been sent and ``loaded_o.peak`` must equal that value.

``ppl_formal_winograd`` holds two copies of ``ppl_butterfly_radix3`` and two of ``ppl_butterfly_radix5`` at the widths used in ``ppl_butterfly_kernel`` (20-bit terms, 24-bit sums). All four take the same free terms and rounding half, with the radix-3 copies on the first three terms and bit 0 of the half. The kernels have no reset, so every register of each copy starts from its own free value. Both kernels have four register stages from the terms to the sums. From step 4 on, every register on the path has been loaded from the inputs, and the two copies of each kernel must then give equal sums. This holds only when the sums are a function of the inputs alone, so it fails when an X or a value older than four cycles reaches a sum. Because the start state is free, the check at step 4 already covers every state that a later step can reach. The depth of 8 checks steps 4 to 7.

The ``.sby`` script runs ``setundef -anyseq`` right after ``proc``. ``read_slang`` turns a constant select out of range into an x constant, and without this step the ``opt_expr`` pass inside ``prep`` picks a value for it (``a | x`` becomes all ones, and a multiplexer with an x select takes its first input). SymbiYosys replaces only the x bits that are left after the script with free values.

.. list-table::
   :header-rows: 1

   * - task
     - property
     - depth in cycles
     - CPU time
   * - ``pool_bank``
     - a read of the watched offset returns the last word written to it
     - 8
     - 16 s
   * - ``load_peak``
     - the peak of every loaded job equals the reference peak of its beats
     - 20
     - 78 s
   * - ``load_peak_cover``
     - the second job is loaded with a nonzero peak
     - reached at step 19 of 20
     - 61 s
   * - ``winograd``
     - the two copies of each kernel give equal sums from step 4
     - 8
     - 50 s

All four tasks run with ``smtbmc bitwuzla``. The first job can be loaded at step 16 at the earliest and the second at step 19, so the peak proof covers two jobs in the two contexts. The CPU times were measured on the shared machine under load. The bank and load tasks write their counterexample through ``yosys sim`` (``vcd_sim``), because smtbmc takes minutes to dump a trace of the whole load. The kernel task leaves the trace to smtbmc, because ``yosys sim`` does not finish replaying its witness.

These proofs were shown to fail on the planted faults m59 and m47 of ``dv/mutants/mutants.tsv``, whose port and beat loops run one step past the end of their packed arrays. ``pool_bank`` fails at step 3 and ``load_peak`` at step 16, and both pass on the unchanged RTL. ``winograd`` fails at step 4 on m41 and m42, whose part loops in ``ppl_butterfly_radix3`` and ``ppl_butterfly_radix5`` write one element past their two-element registers (``u_q``, ``v_q`` and ``double_q``, and ``all_q``, ``factor_q`` and ``quad_q``). It also fails, as does its simulation, when ``zero_q[2]`` of ``ppl_butterfly_radix3`` keeps its own value instead of taking ``zero_q[1]``, a fault tried in a copy of the RTL.

``ppl_formal_data_tb`` runs the three harnesses under Verilator with the concurrent assertions of the harnesses and of ``ppl_load`` enabled. It is built with ``--x-assign unique --x-initial unique`` and run with ``+verilator+rand+reset+2`` and seed 1 (``DATA_SIM_SEED``), so every register without a reset starts from a random value and the two copies of each kernel start apart. The bank harness gets 20,000 cycles of random lane traffic with offsets below 4, so that reads of the watched offset follow writes to it. The load harness gets 20 runs of 1,000 cycles from reset at three paces, with full-scale, small and random samples. The kernel harness gets new terms in every one of the about 40,000 cycles of the run, a quarter of them at the most negative and a quarter at the most positive term. A harness fails when it counts an assertion failure, or when it checked no read of the watched offset, loaded no forward or no inverse job, checked no kernel sums, or saw the copies agree in all of the first four cycles, which would mean that the start state was not random. The planted faults above pass this simulation, because Verilator reads the extra word as zero and drops the extra write.

``make -f dv/formal/data.mk formal-data`` runs the four tasks with two jobs and then the simulation, and ``make formal`` includes it. One task runs as ``make -f dv/formal/data.mk formal-data-load_peak``, and the simulation alone as ``formal-data-sim``. Logs and counterexamples go to ``build/formal-data``.

The peak proof uses one size and no read errors, so the peak of a failed job and the load maps of larger sizes are left to ``make test-buffers-load``. The bank proof checks one bank alone, and the lane permutation, port registers and read return of ``ppl_buffer_pool`` are left to ``make test-buffers-pool``. The kernel proof shows only that the sums depend on the inputs alone, and their values are left to ``make test-datapath``.
