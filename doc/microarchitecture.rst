Poplar-FFT microarchitecture
============================

The engine is an in-order job pipeline around four sample buffers. A job is fetched and checked, planned, loaded into a buffer, transformed by passes between two buffers, drained to memory and completed with a record. Each stage holds its own job contexts and hands them on through valid/ready handshakes, so the load of one job, the passes of another and the drain of a third run at the same time. Everything runs on ``clk_i`` and every control register is reset by ``rst_ni``.

.. code-block:: text

   AXI4-Lite --> ppl_regs --cfg--> ppl_job_queue --job--> ppl_plan --planned--> ppl_load --loaded--> ppl_compute --computed--> ppl_drain
                    ^                   |                                         |   |                 |    |                   |   |
                    |                   +------------- read clients -------------+   |                 |    |                   |   |
                 status                                   ppl_dma <---------------------------------------------------- drain writes |
                    |                                        ^                     tokens            pool ports               results |
                    +---------------------------- ppl_completion <---------------+-------------------------------------------------+
                                                     record writes

Unit contracts
--------------

Every handshake transfers when valid and ready are both high at a rising edge. A valid output holds its payload until it is taken, and never depends combinationally on the matching ready input.

Job queue
~~~~~~~~~

``ppl_job_queue`` fetches descriptors through DMA read client 0 in bursts of up to eight descriptors (16 beats), never past the end of the ring, and only while room for the whole burst is reserved in its eight-entry prefetch FIFO. It decodes each descriptor into ``ppl_job_t``, runs the checks of the interface specification in their order (including ``NOT_SUPPORTED``) and writes the first failing code into ``job.error``. ``seq`` counts jobs in fetch order, modulo 2^8. ``dring_cons_o`` advances as descriptor data arrives. ``cfg_i.dring_clear`` resets the fetch and consumer indices.

Plan
~~~~

``ppl_plan`` is one registered stage between the queue and the load. For a job without error it fills ``ppl_plan_t``: ``n_log2``, ``num_passes``, ``first_log2`` (log2 of r_0), and one ``ppl_pass_t`` per pass with its radix, ``span_log2`` (log2 of G), ``twiddle_shift`` (12 - log2 of L_p, so the twiddle index of leg m is ``(m * j) << twiddle_shift``), ``store_shift`` (g) and ``fixed_shift``. Jobs with an error pass through with a zero plan. The next job's plan is ready while the current one loads.

Storage order and banks
~~~~~~~~~~~~~~~~~~~~~~~

Each buffer holds array A of the interface specification at storage index t. The load writes A_0[t] from sample rev(t), so ``ppl_digit_reverse`` maps sample n to t = rev^-1(n). For powers of two, ``first_log2`` gives the width of the lowest digit and every other digit is three bits.

``ppl_bank_map`` sends storage index t to bank = (w_0 * d_0 + d_1 + ... + d_(P-1)) mod 8 with w_0 = 8 / r_0, and offset = t >> 3. The bank term of the low three bits of t is a bijection, so (bank, offset) is a bijection. A radix-8 butterfly reads eight indices that differ only in one radix-8 digit and so fills all eight banks. Two radix-4 or four radix-2 butterflies of the first pass, issued together with consecutive values of the next digit, also fill all eight banks. Eight consecutive samples differ only in their last, radix-8, digit, so the load writes a beat's four samples to four distinct banks, and four consecutive outputs also sit in distinct banks, so the drain reads in natural order.

Address generator
~~~~~~~~~~~~~~~~~

``ppl_addr_gen`` takes ``start_i`` with the plan and one pass and then presents one group a cycle on ``valid_o`` / ``ready_i`` until the group with ``last_o``. A radix-8 group is one butterfly with leg m on lane m and twiddle index m * j << twiddle_shift on port m - 1. A radix-4 group is two butterflies on lanes 0 to 3 and 4 to 7, and a radix-2 group is four butterflies on lane pairs (0, 1), (2, 3), (4, 5) and (6, 7). A pass has N/8 groups. The storage indices written by each lane equal those it read. ``busy_o`` is high from ``start_i`` until the last group is taken.

Buffer pool
~~~~~~~~~~~

``ppl_buffer_pool`` holds four buffers of eight ``ppl_sram_sp`` banks of 512 x 40 bits. Each of its four lane ports names one buffer and carries up to eight lanes, each with its own bank, offset and data. Lanes of one port that are valid in the same cycle use distinct banks, and two ports never name the same buffer in the same cycle. A read lane valid at cycle c returns its word on the same lane of the read data output with its valid bit at cycle c + ``PoolReadLatency``. A write lane at cycle c is visible to a read lane issued at cycle c + 1 or later.

The pool also keeps the free list. A load claim is granted only while two buffers are free, or one is free and ``head_has_dst_i`` is high. A destination claim from the compute stage is granted whenever one buffer is free and has priority over a load claim. Releases from the load (after a load error) and the drain can arrive in the same cycle.

Load
~~~~

``ppl_load`` keeps at least ``Cfg.load_contexts`` jobs in order. A job with an error takes a context but claims nothing and issues nothing. Another job claims a buffer, then issues one DMA read of N/4 beats from ``SRC`` on read client 1 and writes each beat's four samples, negating Q for inverse jobs after widening to 20 bits, to the storage indices rev^-1(n). It accumulates the load peak as the OR of mag() over every word it writes. A job whose read returns an error beat keeps accepting and dropping beats until the beat flagged ``last``, then releases its buffer and becomes a ``LOAD`` token. Jobs leave at the head only, either to the compute stage or, with any error, to the token output, so tokens are in job order.

Compute
~~~~~~~

``ppl_compute`` has a read-side context that issues passes and a write side that follows it by the datapath latency. For each pass the read side starts ``ppl_addr_gen``, maps every lane through ``ppl_bank_map`` and reads the source buffer. Twiddle indices go to ``ppl_twiddle`` so that the twiddles reach ``ppl_butterfly`` with the data. The butterfly's results are written to the same (bank, offset) of the destination buffer, and ``ppl_bfp`` accumulates the pass's peak from the written words. The write side's buffer id, lanes and pass markers travel down the pipeline with the data, so the tail of one job writes while the head of the next reads.

The read side starts pass p + 1 only after the last write of pass p has been issued. The shift of pass p + 1 is needed only at the butterfly input, ``PoolReadLatency`` cycles after the first read. When a job's last pass has issued its last read, its source buffer becomes the next job's destination without returning to the free pool. A job's first destination is that handed-on buffer or, if there is none, a destination claim. ``head_has_dst_o`` is high while the read side runs a job or a handed-on buffer is waiting. The write side also keeps the range (largest and smallest I and Q) of every pass in ``ppl_bfp_range``. The job leaves to the drain with its result buffer, E, final peak, final range and saturation count once the range of its last pass has settled, ``RangeLatency`` cycles after its last write.

Drain
~~~~~

``ppl_drain`` takes one job and derives s_out from the range of the final pass (``ppl_bfp_out_shift``, two cycles). It reads the result buffer in natural order four words a cycle and converts each word as the interface specification's output rule says. It keeps the true peak magnitude of the output samples and the saturation count, issues one DMA write of N/4 beats to ``DST`` on write client 0 and streams the beats. Reads are issued only when the output FIFO has room for them. The buffer is released after the last read returns, and the job's result goes to the completion stage when its last W beat is taken.

Completion
~~~~~~~~~~

``ppl_completion`` holds an in-order queue of error tokens and a queue of at least ``Cfg.cpl_depth`` drained jobs. Write completions of client 0 arrive in drain order, before or after the matching result, and are paired with results in order. The stage picks the token or drained job whose ``seq`` is the next expected one, waits for that job's drain write completion, and writes its record through write client 1 when the completion ring has room. ``cring_prod_o`` advances as each record's write completion returns, good or bad, and ``cpl_error_o`` with ``cpl_error_index_o`` reports a bad one.

DMA
~~~

``ppl_dma`` turns client transfers into AXI4 INCR bursts of 16-byte beats. A transfer of ``beats`` beats at ``addr`` is split at 256-byte boundaries. Read bursts of the two read clients are issued round-robin, at most ``Cfg.max_reads`` outstanding, and a FIFO of burst records (client, tag, last burst of transfer) routes each R beat to its client with its tag. ``last`` marks the final beat delivered for a transfer. After an R error on a transfer no further bursts of that transfer are issued, the beats of bursts already issued are delivered with their own error flags, and ``last`` then marks the final delivered beat.

Write transfers are served one at a time, picked round-robin between the two write clients. The client supplies exactly ``beats`` data beats with ``last`` on the final one. The DMA issues AW for each burst no later than its first W beat, keeps at most ``Cfg.max_writes`` bursts outstanding and reports one ``wr_done`` per transfer, with the OR of its B errors, after the transfer's last B. ``idle_o`` is high while no burst is outstanding and no transfer is in progress.

Twiddle unit and butterfly
~~~~~~~~~~~~~~~~~~~~~~~~~~

``ppl_twiddle`` returns T(k) of the interface specification for each of its seven ports ``TwiddleLatency`` cycles after the index. The table holds the first octant, 513 entries, and each port folds its index into the octant and restores the quadrant.

``ppl_butterfly`` takes the raw stored words of one group with the pass shift, store shift and the group's twiddles, all in the same cycle, and returns the words to store ``ButterflyLatency`` cycles later with the number of saturation events of that group. It runs the operand, twiddle, kernel and store steps of the interface specification exactly. ``ppl_bfp`` ORs mag() over the valid lanes of every written group and, one cycle after the group marked last, presents the pass peak and the shift that the next pass takes from it.

Pipeline latency
----------------

.. list-table::
   :header-rows: 1

   * - step
     - cycles
   * - pool read request to read data
     - ``PoolReadLatency`` (3)
   * - twiddle index to twiddle
     - ``TwiddleLatency`` (2)
   * - butterfly input to stored word
     - ``ButterflyLatency`` (10)
   * - last write of a pass to its range
     - ``RangeLatency`` (5)
   * - pass turnaround, last read of a pass to first read of the next
     - 14

The butterfly's stages are these.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 1
     - operand shift, convergent rounding and clamp to 18 bits
   * - 2
     - twiddle products as 18 x 9 partial products
   * - 3
     - partial products summed with the rounding half, rnd(., 16)
   * - 4
     - first radix-2 level (u and v)
   * - 5
     - rotation sums x + y and y - x
   * - 6, 7
     - products with K = 46341 and their rounding
   * - 8
     - first radix-4 level
   * - 9
     - second radix-4 level with the store rounding and clamp to 20 bits
   * - 10
     - saturation count and output register

Each convergent rounding adds the half in the add that precedes it and clears the lowest result bit on an exact tie, so rounding costs no stage of its own.

The turnaround is ``PoolReadLatency`` + ``ButterflyLatency`` + 1, because a read may follow the last write of the previous pass by one cycle. The shift of the next pass is needed only at the butterfly input, three cycles after that first read, and ``ppl_bfp`` presents it one cycle after the last write, so the peak logic adds nothing to the turnaround. Consecutive jobs have no gap in compute, because the next job's first pass reads its own loaded buffer.
