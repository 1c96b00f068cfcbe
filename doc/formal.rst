Formal verification
===================

Every sample of a job passes through three index generators on its way from the load to the drain: the load map (sample n to storage index t), the address generator (one pass of the plan, lane by lane) and the drain index (output k to storage index t). Each of them must visit the N storage indices of the job exactly once, and every index reaches the buffer pool through ``ppl_bank_map``. The checks in ``dv/formal`` prove, with SymbiYosys, that each generator is a bijection onto the N storage indices and that the address generator never puts two valid lanes of one cycle into the same bank. They cover every legal size up to 128 points: 12, 24, 36, 48, 60, 72, 96, 108, 120 and 128.

Each harness takes the size as the parameters ``P2``, ``P3`` and ``P5`` and builds its plan with ``ppl_plan_pkg::plan_of``. Expected values come from ``ppl_formal_ref_pkg``, which is written from the specification (sections "Groups and storage", "Load" and "Output") with divide and modulo and never reads the plan's generated constants. The harness turns them into constant tables over the N indices, so the solver only looks values up.

Technique
---------

A harness captures a watched storage index (``watch_i``) while the reset is asserted, and the proof leaves it free below N. A counter adds up how often the watched index is issued. It must never pass one, and it must be exactly one once the pass or the job is over. Because the watched index is free, the proof covers every index at once. The reset is asserted in the first cycle only, and the harness then starts exactly one pass or one job.

The load map and the drain index put out (bank, offset) rather than t. For them the watched index is compared through the reference bank rule, and ``ppl_formal_bank`` proves separately that (bank, offset) is injective over the N indices of every size, so a place hit exactly once is an index hit exactly once.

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
     - (bank, offset) of sample n equals the reference, ``ctx_o`` matches the beat, watched index at most once and exactly once per context after its last beat, a context fed on every cycle done within N/4 + 13 cycles of reset
   * - ``ppl_formal_drain``
     - ``ppl_drain_index``
     - (bank, offset) of output k equals the reference, context and last tags, watched index at most once and exactly once after the last beat, no beat after it, last beat taken within N/4 + 10 cycles of reset when every beat is taken at once

Every property is written twice in its harness: as immediate assertions under ``FORMAL`` for the proof, and as concurrent assertions for simulation, where ``|=>`` and ``|->`` replace the registered forms.

Proof depth
-----------

All proofs are bounded model checks with ``smtbmc bitwuzla``. A bound that reaches past the end of the pass or job, with the start-up allowance included, covers the whole run from reset, so the depth of each task is set from its size in the ``.sby`` file.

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

The address generator's ``ready_i`` is free in the pass proofs, so stalls are covered. The load and drain proofs feed a beat on every cycle to context 0 and take a beat on every cycle, because free beat timing turns the counters symbolic and the proofs then take several minutes per size. Random gaps, random backpressure and two interleaved load contexts are covered by the simulation instead.

Simulation
----------

``ppl_formal_tb`` instantiates every harness for every size under Verilator with the concurrent assertions enabled. It first sweeps every pair of indices below 128 through the bank harness, then runs every watched index from 0 to 127 (reduced modulo N) twice, once at full rate and once with random gaps, backpressure and context interleaving from a fixed seed. Each harness instance counts its assertion failures, and the testbench reports one result per instance plus one for runs that did not finish.

Running
-------

.. list-table::
   :header-rows: 1

   * - command
     - what it does
   * - ``make formal``
     - every proof with four jobs, then the simulation, and fails if any proof fails, is undecided or times out
   * - ``make -f dv/formal/unit.mk formal-pass-n60_p1``
     - one pass proof (size 60, pass 1), likewise ``formal-bank-n60``, ``formal-map-load_n60`` and ``formal-map-drain_n60``
   * - ``make -f dv/formal/unit.mk formal-sim``
     - the simulation alone

Results go to ``build/formal``. The log of a proof is ``build/formal/<kind>_<task>.log``, and a failing proof leaves its counterexample in ``build/formal/<kind>_<task>/engine_0/trace.vcd``.

Limits
------

The twiddle indices are not checked here, because ``make test-addr`` covers them. Sizes above 128 points are left to the unit testbenches, because the proof depth grows with N.
