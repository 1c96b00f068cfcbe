Poplar-FFT interface specification
==================================

Poplar-FFT computes complex DFTs of run-time size on 16-bit I/Q samples held in system memory. Software places 32-byte descriptors on a descriptor ring, advances the ring's producer index through the register port, and receives one 16-byte completion record per descriptor, in descriptor order, on a completion ring. Each job reads its input samples from memory, transforms them in block floating point and writes 16-bit output samples with one block exponent for the whole job.

Everything in this document is visible at the ports. The storage order of samples inside the engine, its bank mapping and its pipeline depths are not, and a testbench must not depend on them.

Ports
-----

The block has one clock and one reset. Both bus interfaces are synchronous to ``clk_i``.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - description
   * - ``clk_i``
     - in
     - logic
     - clock, 614.4 MHz
   * - ``rst_ni``
     - in
     - logic
     - asynchronous active-low reset, also ARESETn of both bus interfaces
   * - ``lite_req_i``
     - in
     - ``lite_req_t``
     - AXI4-Lite slave, request channels (AW, W, B ready, AR, R ready)
   * - ``lite_rsp_o``
     - out
     - ``lite_rsp_t``
     - AXI4-Lite slave, response channels
   * - ``axi_req_o``
     - out
     - ``axi_req_t``
     - AXI4 master, request channels
   * - ``axi_rsp_i``
     - in
     - ``axi_rsp_t``
     - AXI4 master, response channels
   * - ``irq_o``
     - out
     - logic
     - level interrupt, high while an enabled interrupt status bit is set

The channel structs are type parameters of ``ppl_fft_top``. The defaults in ``ppl_pkg`` use a 12-bit register address, 32-bit register data, a 40-bit AXI4 address, 128-bit AXI4 data and 4-bit AXI4 IDs. The block also has a parameter ``Cfg`` of type ``ppl_cfg_t``, and every number in this document, the outstanding-burst limits included, is that of its default ``DefaultCfg``.

Register map
------------

Registers are 32 bits wide at 4-byte aligned offsets. Bytes whose ``WSTRB`` bit is clear are not written, so a write with every ``WSTRB`` bit clear changes no register and clears no status bit, and it is answered like any other write to its offset. Reserved bits read as zero and ignore writes. A read or write of an offset not listed returns ``SLVERR``, a write there has no effect and a read there returns zero. Writes to read-only registers return ``OKAY`` and have no effect.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5050_4C46
     - block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x0001_0000
     - major version in [31:16], minor in [15:0]
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE``, [1] ``IRQ_CPL_EN``, [2] ``IRQ_ERR_EN``
   * - 0x00C
     - ``STATUS``
     - RO
     - 0x2
     - [0] ``BUSY``, [1] ``IDLE``
   * - 0x010
     - ``DRING_BASE_LO``
     - RW
     - 0
     - descriptor ring base [31:5], bits [4:0] read as zero
   * - 0x014
     - ``DRING_BASE_HI``
     - RW
     - 0
     - descriptor ring base [39:32] in bits [7:0]
   * - 0x018
     - ``DRING_SIZE``
     - RW
     - 4
     - [3:0] ``LOG2``, the ring holds 2^LOG2 descriptors, 1 to 12
   * - 0x01C
     - ``DRING_PROD``
     - RW
     - 0
     - [15:0] producer index, written by software
   * - 0x020
     - ``DRING_CONS``
     - RO
     - 0
     - [15:0] consumer index, the number of descriptors fetched
   * - 0x030
     - ``CRING_BASE_LO``
     - RW
     - 0
     - completion ring base [31:4], bits [3:0] read as zero
   * - 0x034
     - ``CRING_BASE_HI``
     - RW
     - 0
     - completion ring base [39:32] in bits [7:0]
   * - 0x038
     - ``CRING_SIZE``
     - RW
     - 4
     - [3:0] ``LOG2``, the ring holds 2^LOG2 records, 1 to 12
   * - 0x03C
     - ``CRING_PROD``
     - RO
     - 0
     - [15:0] the number of records whose write response has returned, good or bad
   * - 0x040
     - ``CRING_CONS``
     - RW
     - 0
     - [15:0] consumer index, written by software
   * - 0x050
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``CPL``, [1] ``ERR``
   * - 0x054
     - ``ERR_STATUS``
     - W1C / RO
     - 0
     - [0] ``CPL_WRITE_ERR`` (W1C), [31:16] ``FIRST_INDEX`` (RO)
   * - 0x058
     - ``ERR_COUNT``
     - RO
     - 0
     - [15:0] failed record writes since reset, wrapping

Ring indices are free-running 16-bit counters. The slot of index ``i`` on a ring of 2^LOG2 entries is ``i mod 2^LOG2``. Index arithmetic is modulo 2^16. Slot addresses of both rings are formed modulo 2^40, so a ring that runs past 2^40 - 1 continues at address 0. Each byte of ``DRING_PROD`` and ``CRING_CONS`` takes effect on its own, so software must write both bytes of an index in one access.

``STATUS.BUSY`` is set while any fetched descriptor has not yet had its completion record's write response, or a descriptor fetch is outstanding. ``STATUS.IDLE`` is set while ``BUSY`` is clear and no AXI4 transaction of the block is outstanding.

``IRQ_STATUS.CPL`` is set when the write response of any completion record returns. ``IRQ_STATUS.ERR`` is set when that response is an error. ``irq_o`` is high while (``CPL`` and ``IRQ_CPL_EN``) or (``ERR`` and ``IRQ_ERR_EN``).

``ERR_STATUS.CPL_WRITE_ERR`` is set by a completion record write whose response is ``SLVERR`` or ``DECERR``. When it goes from 0 to 1, ``FIRST_INDEX`` latches the completion ring index of that record, which is the value of ``CRING_PROD`` before the record's response. Further failures while the bit is set do not change ``FIRST_INDEX`` but do count in ``ERR_COUNT``. Clearing ``CPL_WRITE_ERR`` leaves ``FIRST_INDEX`` unchanged, so it holds the index of the last failure that found the bit clear until the next such failure. Only reset clears ``FIRST_INDEX`` and ``ERR_COUNT``, and a ``CRING_SIZE`` write changes neither.

Writes to ``DRING_BASE_LO``, ``DRING_BASE_HI``, ``DRING_SIZE``, ``CRING_BASE_LO``, ``CRING_BASE_HI`` and ``CRING_SIZE`` take effect only while ``CTRL.ENABLE`` is 0 and ``STATUS.IDLE`` is 1, and are ignored otherwise. The engine takes both as they stand just before the write's commit edge, which Register access rules defines. A write of a ``LOG2`` value outside 1 to 12 is ignored, and so is a write to ``DRING_SIZE`` or ``CRING_SIZE`` with ``WSTRB[0]`` clear. An ignored write returns ``OKAY``. A write to ``DRING_SIZE`` that takes effect also clears ``DRING_PROD`` and ``DRING_CONS``. A write to ``CRING_SIZE`` that takes effect also clears ``CRING_PROD``, ``CRING_CONS`` and the engine's completion write index.

Register access rules
~~~~~~~~~~~~~~~~~~~~~

Timing is counted in rising edges of ``clk_i``. A handshake takes place at the edge at which its VALID and READY are both high. A signal or register that changes at edge E holds its new value from just after E. A read whose AR handshake is at edge E therefore returns the value before E, and a read at a later edge returns the new value.

The slave holds one write and one read at a time. Its read and write channels are independent, so AR, AW and W can all have their handshakes at the same edge. AW and W are taken in either order or together. ``AWREADY`` is high while no AW is held and ``WREADY`` while no W is held. A write takes effect at its commit edge C, which is one edge after the later of its AW and W handshakes, or one edge after the B handshake of the previous write if that is later. At C the register is written, W1C bits are cleared, the held AW and W are released and ``BVALID`` rises, so the next AW and W can be taken from C + 1. ``ARREADY`` is high while no R is pending. ``RVALID`` rises at the AR handshake, and the next AR can be taken from one edge after the R handshake. ``ARREADY``, ``AWREADY`` and ``WREADY`` are high in the first cycle after reset. Reads have no side effects. Address bits [1:0], ``AWPROT`` and ``ARPROT`` are ignored.

The engine changes register state and starts bus transfers at these edges after the events that cause them. A fetch decision is the edge at which the engine commits to a descriptor fetch, under the rules of Descriptor ring, and a record start is the edge at which it commits to a record write.

.. list-table::
   :header-rows: 1

   * - event at edge E
     - what changes
     - edge
   * - commit of a register write
     - the written register, the W1C bits it clears, and ``irq_o`` after a write of ``CTRL`` or ``IRQ_STATUS``
     - E
   * - commit of a ``DRING_PROD`` write, or of a ``CTRL`` write that sets ``ENABLE``
     - first fetch decision that uses the new value
     - E + 3
   * - commit of a ``CTRL`` write that clears ``ENABLE``
     - last fetch decision
     - E
   * - commit of a ``CRING_CONS`` write
     - first record start that uses the new value
     - E + 1
   * - fetch decision
     - ``ARVALID`` of the fetch's first burst rises, read side free
     - E + 2
   * - record start
     - ``AWVALID`` of the record rises, write side free
     - E + 2
   * - R handshake of the second beat of a descriptor that is not read and dropped
     - ``DRING_CONS``
     - E + 1
   * - B handshake of a completion record
     - ``CRING_PROD``, and ``STATUS`` when the record was the last outstanding work
     - E + 1
   * - B handshake of a completion record
     - ``IRQ_STATUS``, ``ERR_STATUS``, ``ERR_COUNT`` and ``irq_o``
     - E + 2

``irq_o`` is formed from ``IRQ_STATUS`` and ``CTRL`` without a register, so it changes at the same edge as they do. The read side is free when no AR waits for ``ARREADY``, fewer than eight read bursts are outstanding and the previous fetch has presented all its bursts. The write side is free when no AW waits for ``AWREADY``, fewer than eight write bursts are outstanding and no output has AW bursts or W beats left to present. A fetch or record whose side is busy just after E or just after E + 1 rises at most two edges after the side becomes free for it. A fetch and a load burst that are ready together, or a record and an output, are served in turn. On an engine that is enabled and idle, the first AR of a fetch therefore rises 5 edges after the commit of the ``DRING_PROD`` write that posts its descriptors.

Where a software write and a hardware update meet on one register at the same edge:

.. list-table::
   :header-rows: 1

   * - register
     - outcome
   * - ``IRQ_STATUS``, ``ERR_STATUS.CPL_WRITE_ERR``
     - the hardware set wins, the bit stays 1
   * - ``ERR_STATUS.FIRST_INDEX``
     - a failure that sets ``CPL_WRITE_ERR`` at the commit edge of the write that clears it leaves the bit set and latches the new index

Descriptor ring
---------------

While ``CTRL.ENABLE`` is 1 and the fetch index differs from ``DRING_PROD``, the engine fetches descriptors from ``DRING_BASE + 32 * (index mod 2^LOG2)``. Fetched descriptors wait for the load stage in a queue of eight places and then in a single register, so up to nine descriptors can have arrived that the load stage has not yet taken. ``DRING_CONS`` advances when a descriptor's data has arrived, after which software can reuse its slot. The engine treats every index from its fetch index up to ``DRING_PROD`` as posted, where the fetch index is ``DRING_CONS`` plus the descriptors of fetches still under way, and it does not compare ``DRING_PROD`` with the ring size. Software must therefore only advance ``DRING_PROD`` and must keep ``DRING_PROD - DRING_CONS`` at or below the ring size. A ``DRING_PROD`` further ahead makes the engine fetch a slot once on every lap, with whatever the slot holds at that time. A ``DRING_PROD`` behind the fetch index counts as (``DRING_PROD`` - fetch index) mod 2^16 posted descriptors, which the engine fetches lap after lap until its fetch index reaches ``DRING_PROD``.

A fetch takes n descriptors, the smallest of 8, the number of posted descriptors, the number of slots from the fetch index to the end of the ring, and the number F of free places in the queue. A fetch decision takes one place for each of its descriptors. A descriptor frees its place at the edge at which it moves on to the register, which is an edge at which the register is empty or the load stage takes the job the register holds. A fetch cut short by an R error, and a fetch read and dropped behind it, free the places of the descriptors they did not return when they end. The load stage holds two jobs and starts their loads in job order, so at most eleven fetched descriptors that pass the checks are waiting for the first AR of their load. A rejected descriptor takes a place, the register and one of the two jobs of the load stage in the same way, but starts no load. The n descriptors are read as one AR burst of 2n beats, or as two bursts where they cross a 256-byte boundary. The engine decides a fetch at the first edge at which all of these hold:

* ``CTRL.ENABLE`` is 1 and n is nonzero, with the register values that the timing table under Register access rules makes visible to fetch decisions.
* No fetch was decided at either of the two edges before, and no fetch cut short by an R error ended at either of them.
* Fewer than two fetches are outstanding and none ends at this edge, where a fetch is outstanding from its decision until it ends one edge after the R handshake of its last beat.
* The request of the previous fetch has been taken by the read side.
* F does not limit n, or n is at least 4 and no returned descriptor is still being checked.

When ``ENABLE`` is cleared, a fetch decided at or before the commit edge is still issued, a fetch already issued completes, and every fetched descriptor runs to its completion record.

Descriptor layout
~~~~~~~~~~~~~~~~~

Words are little-endian 32-bit values, word 0 at the lowest address.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
     - meaning
   * - 0
     - 3:0
     - ``P2``
     - exponent of 2 in N
   * - 0
     - 6:4
     - ``P3``
     - exponent of 3 in N
   * - 0
     - 9:8
     - ``P5``
     - exponent of 5 in N
   * - 0
     - 12
     - ``INVERSE``
     - 1 for an inverse transform
   * - 0
     - 14:13
     - ``MODE``
     - scaling mode, 0 dynamic, 1 fixed, 2 unscaled, 3 illegal
   * - 0
     - 15
     - ``FENCE``
     - hold this job's load until every earlier job has completed
   * - 0
     - 31:16
     - ``TAG``
     - returned unchanged in the completion record
   * - 1, 2
     - 63:0
     - ``SRC``
     - byte address of input sample 0
   * - 3, 4
     - 63:0
     - ``DST``
     - byte address of output sample 0
   * - 5
     - 15:0
     - ``SRC_STRIDE``
     - distance between input samples, in samples
   * - 5
     - 31:16
     - ``DST_STRIDE``
     - distance between output samples, in samples
   * - 6
     - 23:0
     - ``PASS_SHIFT``
     - fixed mode, right shift of pass p in bits [3p+2:3p]
   * - 6
     - 27:24
     - ``OUT_SHIFT``
     - fixed mode, right shift at the output
   * - 6
     - 31:28
     - reserved
     - zero in fixed mode, ignored in the other modes
   * - 7
     - 31:0
     - reserved
     - ignored

Reserved bits of word 0 are ignored. Input sample n is the 32-bit word at ``SRC + 4 * n * SRC_STRIDE`` and output sample k goes to ``DST + 4 * k * DST_STRIDE``. I is in bits [15:0] and Q in bits [31:16], both two's complement.

Descriptor checks
~~~~~~~~~~~~~~~~~

N = 2^P2 * 3^P3 * 5^P5 is legal in two classes.

.. list-table::
   :header-rows: 1

   * - class
     - exponents
     - sizes
   * - OFDM
     - 7 <= P2 <= 12, P3 = P5 = 0
     - 128 to 4,096, six sizes
   * - transform precoding
     - P2 >= 2, P3 >= 1, N <= 3,240
     - 12 to 3,240, 53 sizes

The number of passes of a job is ceil(P2 / 3) + P3 + P5. Each fetched descriptor is checked in this order, and the first failing check sets its error code. A job that fails a check claims no buffer and causes no bus transfer. It completes in its turn with that code.

.. list-table::
   :header-rows: 1

   * - code
     - name
     - condition
   * - 6
     - ``FETCH``
     - either beat of the descriptor returned ``SLVERR`` or ``DECERR``
   * - 1
     - ``SIZE``
     - the exponents are not in a legal class
   * - 2
     - ``MODE``
     - ``MODE`` is 3
   * - 3
     - ``SCHEDULE``
     - fixed mode with a nonzero reserved bit of word 6, or a nonzero ``PASS_SHIFT`` field at or beyond the job's pass count
   * - 4
     - ``STRIDE``
     - ``SRC_STRIDE`` or ``DST_STRIDE`` is zero
   * - 5
     - ``ADDRESS``
     - ``SRC`` or ``DST`` is not a multiple of 16, or the last byte of the input or output span lies at or beyond 2^40

The last byte of the input span is ``SRC + 4 * (N - 1) * SRC_STRIDE + 3``, and that of the output span is formed in the same way from ``DST``. The check takes the 64-bit addresses and these sums as exact integers, so a span that would pass 2^64 fails with ``ADDRESS`` and never wraps into range.

Errors found later carry codes 7 (``LOAD``, an R error during the load) and 8 (``DRAIN``, a B error during the drain). Code 0 is success, and codes 9 to 15 are reserved and never written.

Completion ring
---------------

The engine writes one record per descriptor, in descriptor order. Record ``c`` (the ``c``-th record since the completion ring was last cleared) goes to ``CRING_BASE + 16 * (c mod 2^LOG2)``. The engine does not start a record write while ``c - CRING_CONS`` is at or above the ring size, so a full ring stalls completion and, behind it, the whole engine. ``CRING_CONS`` is compared with ``c`` alone and not with ``CRING_PROD``. A ``CRING_CONS`` ahead of ``c``, or more than the ring size behind it, therefore makes the ring count as full until software writes a value in range, and a ``CRING_CONS`` ahead of ``CRING_PROD`` lets the engine write records into slots whose earlier records have not yet had their write response. Software must keep ``CRING_PROD - CRING_CONS`` between 0 and the ring size. A record is written only after every write response of its job's output has returned.

Record layout
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
     - meaning
   * - 0
     - 0
     - ``PHASE``
     - 1 on the ring's first lap, inverted on every lap, so it equals NOT bit LOG2 of ``c``
   * - 0
     - 7:4
     - ``ERROR``
     - error code, 0 on success
   * - 0
     - 31:16
     - ``TAG``
     - the descriptor's tag
   * - 1
     - 7:0
     - ``EXPONENT``
     - block exponent e, two's complement
   * - 1
     - 31:16
     - ``DESC_INDEX``
     - descriptor ring index of the job
   * - 2
     - 15:0
     - ``PEAK``
     - largest magnitude of any output I or Q value, 0 to 32,768
   * - 2
     - 31:16
     - ``SAT_COUNT``
     - saturation events of the job, held at 65,535
   * - 3
     - 31:0
     - reserved
     - zero

Other bits are zero. ``EXPONENT``, ``PEAK`` and ``SAT_COUNT`` are valid for codes 0 and 8 and are zero otherwise.

Software finds new records in either of two ways. It can compare ``PHASE`` with the value expected for the current lap, or it can read ``CRING_PROD``, behind which every record has had its write response. A slot behind ``CRING_PROD`` whose phase is still the previous lap's has failed. Software that skips a failed slot must write the failed lap's phase value into that slot's ``PHASE`` bit before it advances ``CRING_CONS`` past it, because otherwise the slot would show the expected phase again two laps later, before the engine has written it. Software must initialise a new ring to zero.

Bus master behaviour
--------------------

Every AXI4 transfer of the block has these attributes.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``ARID``, ``AWID``
     - 0
   * - ``ARSIZE``, ``AWSIZE``
     - 16 bytes
   * - ``ARBURST``, ``AWBURST``
     - INCR
   * - ``ARLEN``, ``AWLEN``
     - 0 to 15
   * - ``ARLOCK``, ``AWLOCK``, ``ARQOS``, ``AWQOS``, ``ARPROT``, ``AWPROT``
     - 0
   * - ``ARCACHE``, ``AWCACHE``
     - 0b0011
   * - addresses
     - 16-byte aligned, and no burst crosses a 256-byte boundary

At most eight read bursts are outstanding from AR acceptance to the last R beat, and at most eight write bursts from AW acceptance to B. W beats of a burst are not presented before that burst's AW has been presented, and bursts' W beats follow AW order. ``RREADY`` and ``BREADY`` can be low at any time. A response is an error when bit 1 of ``RRESP`` or ``BRESP`` is set (``SLVERR`` or ``DECERR``), and ``EXOKAY`` counts as ``OKAY``. ``RID`` and ``BID`` are not checked. ``WSTRB`` is set only on the bytes of the job's own samples or record.

Reads carry descriptor fetches and loads, and writes carry outputs and completion records. A record is one beat with every strobe set. A load reads its samples in increasing address order, and an output writes them the same way. Apart from the ordering rules of this section and of the completion ring, descriptor fetches and loads share the read channel, and outputs and records the write channel, in no fixed order.

.. list-table::
   :header-rows: 1

   * - stride S
     - beats of a load or an output
     - bursts
     - samples per beat
   * - 1
     - N/4 beats from the base address
     - each burst runs from its first beat to the next 256-byte boundary or to the last beat of the span
     - 4
   * - 2 to 4
     - every beat from the one holding sample 0 to the one holding sample N-1, ceil(((N-1) * S + 1) / 4) beats
     - each burst runs from its first beat to the next 256-byte boundary or to the last beat of the span
     - 4 / S on average
   * - 5 to 65,535
     - one beat per sample
     - one single-beat burst (``ARLEN`` or ``AWLEN`` 0) per sample
     - 1

An output sets ``WSTRB`` only on the bytes of its own samples, so the words between samples are never written, and no write beat has all its strobes clear. At strides of 1 to 4 the bursts of a load or an output carry one beat a cycle. Take a memory that holds every READY high, presents the R beats of a burst on consecutive cycles from 20 to 100 cycles after its AR handshake, and returns each B up to 99 cycles after the last W beat of its burst. The R beats of a load, and the W beats of an output, of a job that has its channel to itself then follow one a cycle from the first data beat of the job to its last, so the job moves 4 / S samples a cycle. The one exception is the output of a precoding size, which loses up to 3 cycles (2^a * 3^b) or 11 cycles (with a factor of 5) where neighbouring outputs share a bank. At strides of 5 or more each sample costs a single-beat burst, so a load or an output moves at most one sample a cycle, and the eight outstanding bursts of each direction bound it further. Take a memory whose R handshake comes L edges after the AR handshake and whose B handshake comes L edges after the W handshake, and that holds ``ARREADY``, ``AWREADY`` and ``WREADY`` high. While no other burst of the same direction is outstanding, the AR of load burst k + 8 is then presented at most max(8, L + 1) cycles after the AR of burst k, and the W beat of output burst k + 8 at most max(8, L + 2) cycles after the W beat of burst k. A load therefore moves at least 8 samples per (L + 1) cycles and an output at least 8 samples per (L + 2) cycles, or one sample a cycle where L is below 7. The extra cycle of a load is the AR output register, which presents a burst in the cycle after the R beat that freed its slot. An output adds the W output register, which presents each W beat one cycle after its AW at the earliest. The output rate is counted on W beats because up to eight AWs of an output can be presented before its first sample is ready.

A job with ``FENCE`` set presents no read of its input on AR until the write response of every earlier job's completion record has been accepted. A fenced job that fails a descriptor check, or that follows only completed jobs, is not delayed. Jobs keep their fetch order across ring resizes, and a resize needs ``STATUS.IDLE``, so a fenced job fetched after a resize follows only completed jobs.

Jobs are independent. A job's load can run before an earlier job's output has been written, and the engine gives no ordering between one job's output and a later job's input unless the later job sets ``FENCE``. Where an earlier job's output covers words of an unfenced later job's input, each of those input samples is read with whatever the memory returns for a read that races the write, which for a memory that keeps each word whole is the old or the new sample, chosen independently for every sample.

A job presents its first output AW only after every R beat of its own load and of every earlier job's load has been accepted, so a job can write its output over its own input or over an earlier job's input. Every output AW of a job is presented after every output AW of every earlier job, with the same ID. Two outputs overlap on the sample words that both jobs write, and a memory that keeps the AXI4 order of writes with one ID is left holding the later job's sample in each of them. A word of a shared beat that only one job writes has its strobes clear in the other job's beat and is not changed by it.

Transform
---------

For input x[n], n = 0 to N-1, a forward job computes the unnormalised DFT X[k] = sum over n of x[n] * W^(nk) with W = exp(-2*pi*i/N). An inverse job uses W = exp(+2*pi*i/N), without the 1/N factor, which software applies. The output approximates X[k] / 2^e, where e is the block exponent of the record.

The engine follows the arithmetic below exactly. A reference model that implements it matches the output samples, ``EXPONENT``, ``PEAK`` and ``SAT_COUNT`` bit for bit.

Operators
~~~~~~~~~

All values are integers and every operation below is exact unless it is one of these.

.. list-table::
   :header-rows: 1

   * - operator
     - definition
   * - rnd(v, k)
     - v / 2^k rounded to the nearest integer, ties to the even integer, for k >= 1. rnd(v, 0) = v
   * - sh(v, s)
     - rnd(v, s) for s > 0, and v * 2^(-s) for s <= 0
   * - sat_w(v)
     - v clamped to [-2^(w-1), 2^(w-1) - 1]. Each clamp of a value that did not fit is one saturation event
   * - bits(P)
     - 0 for P = 0, otherwise the position of the leading one of P plus one
   * - mag(v)
     - for a 20-bit word component v, v XOR (v >> 19) with an arithmetic shift, taken as a 19-bit unsigned value

Operators act on each of I and Q separately. A word is a pair of 20-bit signed components.

Groups and storage
~~~~~~~~~~~~~~~~~~

A size N = 2^P2 * 3^P3 * 5^P5 is split into the coprime groups N2 = 2^P2, N3 = 3^P3 and N5 = 5^P5 by the Good-Thomas mapping, so the transform becomes a three-dimensional DFT of N2 x N3 x N5 points with no twiddle factors between the groups. A group of one point has no passes. Power-of-two sizes are the case N3 = N5 = 1.

Each group g has its own radix list r_0 ... r_(P_g - 1).

.. list-table::
   :header-rows: 1

   * - group
     - radices
   * - 2
     - ceil(P2 / 3) entries. r_0 is 2 when P2 mod 3 = 1, 4 when P2 mod 3 = 2 and 8 when P2 mod 3 = 0, and every later entry is 8
   * - 3
     - P3 entries of 3
   * - 5
     - P5 entries of 5

.. list-table::
   :header-rows: 1

   * - N
     - radices
   * - 128
     - 2, 8, 8
   * - 256
     - 4, 8, 8
   * - 512
     - 8, 8, 8
   * - 1,024
     - 2, 8, 8, 8
   * - 2,048
     - 4, 8, 8, 8
   * - 4,096
     - 8, 8, 8, 8
   * - 12
     - 4, 3
   * - 60
     - 4, 3, 5
   * - 1,536
     - 2, 8, 8, 3
   * - 2,916
     - 4, 3, 3, 3, 3, 3, 3
   * - 3,240
     - 8, 3, 3, 3, 3, 5

Inside group g, let L_(-1) = 1 and L_p = L_(p-1) * r_p, so L_(P_g - 1) = N_g. A local index t_g = sum of d_p * L_(p-1), with digits d_p in [0, r_p), has the digit reversal rev_g(t_g) = sum of d_p * N_g / L_p.

Array A holds N words at storage indices t = t2 + N2 * t3 + N2 * N3 * t5, with t2 < N2, t3 < N3 and t5 < N5. The job runs the passes of the 2-group, then those of the 3-group, then those of the 5-group, so its pass list is the three radix lists in that order, and pass p of the job uses field p of ``PASS_SHIFT`` in fixed mode.

Load
~~~~

With c_g the inverse of N / N_g modulo N_g (c_g = 0 for a group of one point), input sample n has the group indices n_g = (n * c_g) mod N_g. The load forms A_0[t] from sample n where t_g = rev_g^-1(n_g) for each group, that is rev_2(t2) = n2, rev_3(t3) = n3 and rev_5(t5) = n5. With x[n] = (xi, xq), the word is (xi, xq) for a forward job and (xi, -xq) for an inverse job, sign-extended to 20 bits, exactly. E starts at 0.

For a power-of-two size c_2 = 1, so A_0[t] is sample rev_2(t).

Pass p
~~~~~~

Pass p belongs to group g with radix r = r_q, where q is its position in the group's list. It reads array A_p, writes A_(p+1) and uses the pass shift s_p. Write a storage index as t = t_low + S * (t_g + N_g * t_high), with the group stride S = 1 for the 2-group, N2 for the 3-group and N2 * N3 for the 5-group, t_low < S and t_g < N_g. Let G = L_(q-1) and L = L_q of the group. For every t_low, every t_high, every block start b = 0, L, 2 * L, ... below N_g and every j from 0 to G-1 the pass forms one butterfly over the words at t_g = b + m * G + j for m = 0 to r-1.

1. Operands. a_m is the word at leg m and o_m = sat_18(sh(a_m, s_p)).
2. Twiddles. t_m = cmul(o_m, T_g(m * j * M_g / L mod M_g)), where for o = (x, y) and T = (c, d), cmul(o, T) = (rnd(x * c - y * d, 16), rnd(x * d + y * c, 16)). The table sizes are M_2 = 4,096, M_3 = 729 and M_5 = 125, and T_g(k) = (round(cos(2 * pi * k / M_g) * 2^16), round(-sin(2 * pi * k / M_g) * 2^16)), rounded to nearest. A multiplication by T_g(0), and by T_2(1024), T_2(2048) or T_2(3072), is exact.
3. Kernel. z_0 ... z_(r-1) is computed from t with the rules of the next section. For radices 2, 4 and 8 z_k is the radix-r DFT y_k. The radix-3 kernel returns z_k close to 2 * y_k and the radix-5 kernel z_k close to 4 * y_k.
4. Store. The word at leg k is A_(p+1)[b + k * G + j] = sat_20(rnd(z_k, h)), with the store rounding h and the exponent gain g of the table below.

.. list-table::
   :header-rows: 1

   * - radix
     - g, dynamic and fixed
     - h, dynamic and fixed
     - g, unscaled
     - h, unscaled
   * - 2
     - 0
     - 0
     - 0
     - 0
   * - 4
     - 1
     - 1
     - 0
     - 0
   * - 8
     - 2
     - 2
     - 0
     - 0
   * - 3
     - 1
     - 2
     - 0
     - 1
   * - 5
     - 1
     - 3
     - 0
     - 2

After pass p, E grows by s_p + g. A_P is the final array.

Kernels
~~~~~~~

Every addition and subtraction of a kernel is exact, so the order of additions never changes the result. The only roundings are those written as rnd, and the kernels never saturate. For a complex value v = (x, y), -i * v = (y, -x).

* r = 2: z_0 = t_0 + t_1, z_1 = t_0 - t_1.
* r = 4: z_k = sum over m of t_m * (-i)^(m * k), exactly.
* r = 8: u_m = t_m + t_(m+4) and v_m = t_m - t_(m+4) for m = 0 to 3. The rotated values are v'_0 = v_0, v'_1 = (rnd(K * (x + y), 16), rnd(K * (y - x), 16)) for v_1 = (x, y), v'_2 = (y, -x) for v_2 = (x, y), and v'_3 = (rnd(K * (y - x), 16), rnd(-K * (x + y), 16)) for v_3 = (x, y), with K = 46341. Then z_(2q) = sum over m of u_m * (-i)^(m * q) and z_(2q+1) = sum over m of v'_m * (-i)^(m * q) for q = 0 to 3, exactly.
* r = 3 (Winograd):

  1. u = t_1 + t_2 and v = t_1 - t_2.
  2. c = 2 * t_0 - u, and w = (rnd(S3 * v.x, 15), rnd(S3 * v.y, 15)) for v = (v.x, v.y).
  3. z_0 = 2 * t_0 + 2 * u, z_1 = c + (-i * w) and z_2 = c - (-i * w).

* r = 5 (Winograd):

  1. a_1 = t_1 + t_4, b_1 = t_1 - t_4, a_2 = t_2 + t_3 and b_2 = t_2 - t_3.
  2. A = a_1 + a_2, D = a_1 - a_2 and B = b_1 + b_2.
  3. With R(C, v) = (rnd(C * v.x, 14), rnd(C * v.y, 14)): M_2 = R(K2, D), M_3 = R(S1, B), M_4 = R(S12, b_1) and M_5 = R(S1M2, b_2).
  4. c = 4 * t_0 - A, P_1 = c + M_2, P_2 = c - M_2, Q_1 = M_3 - M_5 and Q_2 = M_4 - M_3.
  5. z_0 = 4 * t_0 + 4 * A, z_1 = P_1 + (-i * Q_1), z_4 = P_1 - (-i * Q_1), z_2 = P_2 + (-i * Q_2) and z_3 = P_2 - (-i * Q_2).

The kernel constants are 18-bit two's complement values, rounded to nearest from the exact value times 2^16.

.. list-table::
   :header-rows: 1

   * - constant
     - exact value
     - integer
   * - K
     - cos(pi / 4)
     - 46,341
   * - S3
     - sin(pi / 3)
     - 56,756
   * - K2
     - (cos(2 * pi / 5) - cos(4 * pi / 5)) / 2
     - 36,636
   * - S1
     - sin(2 * pi / 5)
     - 62,328
   * - S12
     - sin(2 * pi / 5) + sin(4 * pi / 5)
     - 100,850
   * - S1M2
     - sin(2 * pi / 5) - sin(4 * pi / 5)
     - 23,807

With exact constants the radix-3 rule gives z_k = 2 * y_k and the radix-5 rule z_k = 4 * y_k, where y is the DFT of t with W = exp(-2 * pi * i / r). The 15- and 14-bit roundings keep the products at the scale of z.

Twiddle tables
~~~~~~~~~~~~~~

T_2 is kept as its first octant, 513 entries, and the other octants follow from the symmetries of sine and cosine. T_3 and T_5 are kept for k = 0 to 364 and k = 0 to 62, and the rest of each period follows from T_g(M_g - k) = conj(T_g(k)), which holds exactly because rounding to nearest is symmetric about zero and no entry is a tie. Leg m of a butterfly with offset j in a pass of span L uses entry m * j * M_g / L mod M_g, which is an integer because L divides M_g.

Dynamic scaling
~~~~~~~~~~~~~~~

The peak of a pass, P_p, is the bitwise OR of mag(v) over both components of every word that pass p wrote. The load's peak P_(-1) covers every word the load wrote. With b = bits(P_(p-1)), the shift of pass p is

* s_p = b - 17 for b <= 17, a left shift that is exact, and
* s_p = b - 16 for b >= 18.

The rule applies unchanged to passes of every radix. It gives every operand component a magnitude of at most 2^17, because the value before the shift is below 2^b, so o_m never clamps. A twiddle product then has a magnitude of at most 2^17 * sqrt(2) + 1, and the radix-r kernel output y of at most r times that. Divided by 2^g, with g as in the table above, that is at most 370,730 for radix 8, 278,048 for radix 3 and 463,412 for radix 5, plus the few units that the constant roundings add, which is below 2^19 = 524,288. The store therefore never clamps in dynamic mode.

The output shift is the smallest s_out from -15 to 5 with which no output conversion clamps. With hi and lo the largest and smallest value of I and of Q' over every final word, where Q' is Q for a forward job and -Q for an inverse job, s_out is the smallest s with sh(hi, s) <= 32,767 and sh(lo, s) >= -32,768. Because sh is monotonic, no conversion of a dynamic job can saturate, and ``SAT_COUNT`` is always 0.

Output
~~~~~~

Output sample k, for k = 0 to N-1, is taken from the final word at storage index t = (k mod N2) + N2 * (k mod N3) + N2 * N3 * (k mod N5), the Chinese remainder map. Each group's passes leave its transform in natural order, so output samples leave the engine in natural order of k. For the final word (w_i, w_q) at that index the sample is (sat_16(sh(w_i, s_out)), sat_16(sh(w_q', s_out))), where w_q' = w_q for a forward job and -w_q for an inverse job, negated exactly before the shift. The block exponent is e = E + s_out, so output * 2^e approximates the transform of the integer input.

``PEAK`` is the largest magnitude of either component of every output sample. ``SAT_COUNT`` counts the saturation events of the operand, store and output conversions of the job, and holds at 65,535.

Fixed and unscaled modes
~~~~~~~~~~~~~~~~~~~~~~~~

In fixed mode s_p is ``PASS_SHIFT`` field p, a right shift of 0 to 7, and s_out is ``OUT_SHIFT``. The store roundings and gains are those of dynamic mode. In unscaled mode s_p = 0, g = 0 and s_out = 0, so e = 0, and the store rounds by the unscaled h of the table above. Both modes can saturate, and every saturation event counts.

Accuracy
~~~~~~~~

Accuracy is measured against a double-precision DFT of the same integer input, with the output scaled by 2^e. For complex Gaussian input 12 dB below full scale (I and Q each with a standard deviation of 32,767 * 10^(-12/20) / sqrt(2)) in dynamic mode the specification's limits are an SQNR of 76 dB at every power-of-two size and 72 dB at every precoding size, and for a full-scale bin-centred tone 70 dB. By the triangle inequality an SQNR of S dB bounds the output energy, so the ratio of the output energy times 4^e to N times the input energy lies within (1 +/- 10^(-S/20))^2. At 76 dB that is 1 +/- 3.2 * 10^(-4), which is the Parseval limit.

A full-scale tone between bins spreads over every output bin, and 16-bit output rounding alone then limits SQNR to about 62 to 65 dB at 4,096 points. Such tones are measured for information only.

Errors
------

.. list-table::
   :header-rows: 1

   * - event
     - outcome
   * - a failed descriptor check
     - no buffer and no transfer, record with the check's code in the job's turn
   * - R error on a descriptor fetch
     - the descriptors with an error beat complete with ``FETCH`` and ``TAG`` 0, because their contents are unknown, and the others of that burst run normally. If the fetch is read in two bursts and the error beat's R handshake comes before ``ARVALID`` of the second burst has risen, the fetch is cut short. The second burst is never presented, its descriptors are fetched again, and a fetch decided after it is read and dropped and its descriptors are fetched again as well
   * - R error during a load
     - no read burst of the job is presented on AR for the first time later than two cycles after the error beat is accepted, read bursts already issued are received and dropped, nothing is written to ``DST``, record with ``LOAD``
   * - B error on an output burst
     - the remaining bursts are still written, record with ``DRAIN`` and valid ``EXPONENT``, ``PEAK`` and ``SAT_COUNT``
   * - B error on a completion record
     - ``CPL_WRITE_ERR``, ``FIRST_INDEX``, ``ERR_COUNT`` and ``IRQ_STATUS.ERR`` as above, ``CRING_PROD`` still advances, the slot keeps its old contents
   * - completion ring full
     - completion stalls until software advances ``CRING_CONS``

No error response stops the engine. Errors of one job never change another job's output or record.

Reset
-----

Reset is asynchronous in assertion and is released synchronously to ``clk_i`` by the system. It clears every register to the reset value in the map, forgets every fetched descriptor and every job in flight, and frees every buffer. Buffer contents are undefined after reset. After a reset in mid-traffic, each output sample of a job whose completion record was not written holds either its old contents or its output value, the words between strided samples are unchanged, and a record slot holds either its old contents or the whole record. While ``rst_ni`` is low every VALID and READY output of both interfaces is low and ``irq_o`` is low, so no port accepts a transfer. The register port accepts an access in the first cycle after ``rst_ni`` rises.

``rst_ni`` is ARESETn of both interfaces, so the interconnect ports attached to the block must be reset with it, as the AMBA AXI Protocol Specification requires in its section on reset. To reset the block alone, software first clears ``CTRL.ENABLE`` and waits for ``STATUS.IDLE``. After that no transaction is outstanding and reset loses no completed work.
