Synthesis
=========

The block is synthesized with the stock OpenROAD flow in ``$FLOW_HOME`` for ASAP7 at 614.4 MHz (1,627.6 ps). Yosys reads the RTL through ``read_slang`` with ``SYNTHESIS`` defined, and the sample buffers map to ``fakeram7_256x32`` and ``fakeram_512x8`` macros inside ``ppl_sram_sp``. ``syn/config.mk`` holds the flow settings and ``syn/ppl_fft_top.sdc`` the constraints. Timing is checked with ideal clocks and no wire load at the slow corner (WC), so the figures are not sign-off figures.

.. code-block:: text

   TMPDIR=/tmp make synth JOBS=4

The flow runs in ``build/syn``, and ``syn/report.tcl`` then times the netlist ``1_synth.odb`` and writes ``build/syn/timing.txt``. The target fails when the worst setup slack, or the worst setup slack of the paths from ``rst_ni``, is negative, and when either figure is missing or cannot be parsed. Hold and removal slack are reported but not checked, because before clock tree synthesis they have neither the clock's insertion delay nor the flow's hold repair. In the last run (commit 2da546c) the flow's synthesis of the full design took 17 minutes of processor time and 1.5 GB, 77 % of it in ABC, and the report took 2 minutes and 2.1 GB.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - clock ``clk_i``
     - 1,627.6 ps, ideal, 30 ps uncertainty
   * - input and output delay, max
     - 30 % of the period (488.3 ps)
   * - input and output delay, min
     - 20 ps
   * - ``rst_ni``
     - the input delays above, no exception

``rst_ni`` is released synchronously to ``clk_i`` by the system. Besides clearing every control flop asynchronously, it gates the register port's ``AWREADY``, ``WREADY`` and ``ARREADY`` and the push of every ``ppl_fifo``, so it is timed like any other input: into the output ports, into register data pins, and as recovery and removal checks into the asynchronous set and reset pins. Before placement the reset net has no driver, wire or buffer tree, so the recovery and removal figures cover only the logic between the port and the pins. The reset tree of the glue that no unit layout holds is not timed after placement (README, Known issues).

Report
------

``timing.txt`` contains these sections, each line of results starting with ``synth:``.

.. list-table::
   :header-rows: 1

   * - section
     - contents
   * - cells and area per unit
     - cells, flip-flops and area of each unit and of its main children
   * - twiddle ports
     - cells in the fanin cone of each ``ppl_twiddle`` output register
   * - worst setup endpoints
     - the 25 worst endpoints with slack, logic levels, start and end unit
   * - endpoints within 500 ps
     - per end unit, the count of endpoints with less than 500 ps of slack, the failing count and the worst one
   * - paths from ``rst_ni``
     - the number of endpoints, the worst setup and hold slack and the worst endpoint for the output ports, the register data pins and the asynchronous pins, then the data pin endpoints by end unit, the worst setup and hold path in full and the worst ``rst_ni`` setup and hold slack
   * - full paths
     - the five worst paths in full, worst slack, total negative slack, cell count and area

Logic levels count the cells between the launch and capture registers, buffers included.

Per-unit statistics
~~~~~~~~~~~~~~~~~~~

The flow runs with ``SYNTH_HIERARCHICAL = 1``. Yosys keeps every module whose estimated size exceeds ``SYNTH_MINIMUM_KEEP_SIZE`` (1,000 NAND2 equivalents, the ASAP7 default) as its own module, and flattens smaller ones into their parent. ``read_slang`` gives every instance its own module, so each kept instance keeps its instance path in the final netlist. ``report.tcl`` sums the cells and area of every instance under a path prefix of the linked netlist, so a row includes all its children.

This method has these limits:

- A flattened module has no row of its own. Its registers keep their hierarchical names, but the gates that ABC creates are named after the parent, so its logic is counted in the parent. This applies to ``ppl_bank_map``, ``ppl_digit_reverse``, ``ppl_dma_split``, ``ppl_dma_arbiter`` and the small FIFOs. The logic of ``ppl_dma`` itself is flattened into the top level, so only its registers and the kept read and write sides count as DMA.
- Constants are not propagated across a kept boundary, so the hierarchical netlist is a little larger than a flat one.
- The twiddle port cones start at each port's address register, so they contain the port's tables and sign restore. The folding in stage 1 is the rest of the unit.

Results
-------

The figures below belong to commit 2da546c, whose RTL is that of commit 36a49f6, the current one. Worst setup slack at the slow corner is +249.3 ps with no failing endpoint. The paths from ``rst_ni`` have +454.4 ps of setup slack at worst, into the word address of the DMA write side's burst split, and the READY outputs have +594.3 ps. Their hold slack is +30.7 ps to the outputs and +27.3 ps to register data pins. Their removal slack is -52.8 ps, which is the 20 ps minimum input delay against the 30 ps clock uncertainty and the flop's removal time, with an ideal clock and no reset tree. The netlist has 460,320 cells (45,739 flip-flops and 96 SRAM macros) and 87,180 um^2 of cell area, of which the macros take 28,090 um^2.

.. list-table::
   :header-rows: 1

   * - unit
     - instance
     - cells
     - flip-flops
     - area (um^2)
   * - descriptor queue
     - ``u_job_queue``
     - 16,508
     - 2,912
     - 2,390
   * - DMA
     - ``u_dma``
     - 8,922
     - 1,069
     - 1,187
   * - load
     - ``u_load``
     - 81,509
     - 9,090
     - 10,749
   * - load window
     - ``u_load/u_window``
     - 57,260
     - 4,775
     - 7,209
   * - load map
     - ``u_load/u_map``
     - 17,324
     - 3,109
     - 2,602
   * - compute
     - ``u_compute``
     - 212,255
     - 18,297
     - 27,431
   * - twiddle unit
     - ``u_compute/u_twiddle``
     - 22,672
     - 345
     - 2,356
   * - butterfly
     - ``u_compute/u_butterfly``
     - 153,063
     - 10,498
     - 19,639
   * - complex multipliers (8)
     - ``u_compute/u_butterfly/gen_cmul``
     - 90,432
     - 2,976
     - 10,931
   * - kernel
     - ``u_compute/u_butterfly/u_kernel``
     - 45,706
     - 5,265
     - 6,452
   * - drain
     - ``u_drain``
     - 108,892
     - 10,879
     - 13,299
   * - drain window
     - ``u_drain/u_window``
     - 63,550
     - 3,847
     - 7,077
   * - buffer pool
     - ``u_buffer_pool``
     - 22,560
     - 1,736
     - 30,772
   * - rest (registers, plan, completion, top level)
     - 
     - 9,674
     - 1,756
     - 1,351

Compute is the largest unit by cells (46 %) and by logic area. The buffer pool has the largest area because it contains the macros.

Cell count
~~~~~~~~~~

The eight complex multipliers are the largest single item, at 90,432 cells (about 11,300 each, 20 % of the design). The load and drain windows follow with 57,260 and 63,550 cells, mostly multiplexers around their row storage. The buffer pool takes 22,560 cells besides its macros, down from 56,363 cells and 34,659 um^2 at commit ecb6bd9, before its crossbar was built by bank (30,772 um^2 now). Its 32 banks hold 2,656 cells of four-way selects, where the broadcast crossbar had 32,672 cells of address and write-data multiplexers. The Winograd and radix-8 kernel takes 45,706 cells.

The twiddle tables are small by comparison. The fanin cones of the seven ports hold 22,387 cells.

.. list-table::
   :header-rows: 1

   * - ports
     - tables
     - cells per port
   * - 0, 1
     - 4,096, 729 and 125 points
     - 4,616 to 4,661
   * - 2, 3
     - 4,096 and 125 points
     - 2,864 to 2,916
   * - 4, 5, 6
     - 4,096 points
     - 2,415 to 2,469

The seven copies of the 4,096-point octant table therefore take about 17,000 cells (3.5 % of the design), the two 729-point tables about 1,800 cells each and the four 125-point tables about 400 cells each.

Critical paths
~~~~~~~~~~~~~~

The only endpoints with less than 400 ps of slack are in the complex multipliers. The worst paths run from the twiddle registers of ``ppl_butterfly`` through a 27-level partial-product tree into the low partial sum registers (``x_d_low_q``), and the next ones into the high partial sums (``x_c_high_q``, 278.1 ps). The next groups end in the completion unit (420.5 ps from an input port), the DMA read and write sides (421.3 ps and 455.9 ps from input ports), the drain's conversion and peak stage (464.8 ps from the drain window), the radix-5 kernel (473.6 ps) and the kernel (484.5 ps). No endpoint of the buffer pool is within 500 ps of failing.

Layout
------

The synthesized top is far beyond what the machines here can place and route in one run, so the layout runs unit by unit. ``make pnr-<module>`` takes one module of the design through the stock flow, from synthesis to the final report, as the top of its own die. ``syn/pnr/config.mk`` and ``syn/pnr/unit.sdc`` are shared by every unit, and ``PNR_UNITS`` in ``syn/syn.mk`` lists the modules. ``make pnr`` runs them all and ``make pnr-table`` reads their reports into one table, which fails on a missing report, an unparsed line, an unrouted net, a router violation or a negative slack.

.. code-block:: text

   TMPDIR=/tmp make pnr-ppl_regs JOBS=8

A unit's die is sized from its cell area at 45 % utilization. Modules with wide struct ports and little logic (``ppl_plan``, ``ppl_regs``, ``ppl_completion``, ``ppl_butterfly_cmul``) use 20 % so that the die edge holds their pins, and the buffer pool uses 25 % and a placement density of 0.45 to leave channels between its 96 macros. Its global placement runs without routability inflation, which kept reverting between the macro rows. The buffer pool does not fit the detailed router of a 24 GB machine, at full or at reduced depth. With the broadcast crossbar, in which every bank selected from all four ports times eight lanes, track assignment alone took the full pool to 21 GB, and the reduced pool reached 21 to 22 GB at 70 % of the first iteration with 32,858 violations. With the bank-order crossbar the full pool synthesizes to 24,289 cells and closes global routing with no overflow and +43.2 ps at WC, and its track assignment peaks at 3.2 GB. Its detailed router then grew to 14.3 GB at 10 % of the first iteration with 0 violations (six threads), and it was stopped at 20.2 GB. The reduced pool of 64 words a bank (21,739 cells, ``VERILOG_TOP_PARAMS`` sets ``Depth``, each bank on two ``fakeram_64x20`` macros) closes global routing with +212.4 ps. Run alone with four router threads, its detailed router climbed by about 0.4 GB per percent over the first 30 % of the first iteration and then levelled off, and it peaked at 14.8 GB. The router holds every tile of a batch until the batch ends, so its memory follows the die area rather than the cell count, and the pool's die is large because of the 4 um halos around its 64 macros. Memory is therefore not what stops the reduced pool. Its router ended the first iteration with 16,038 violations after 49 minutes and had 13,256 at 30 % of the second, and it was stopped there to leave the machine to the reduced load and drain windows and the kernel. It keeps the free list, the port stage, the crossbar and the read return of all 32 banks, and differs from the full pool only in the offset width at each bank and in the macros. ``ppl_buffer_pool_bank`` is one bank with its three macros and its four-way select, at 20 % utilization. Its inputs reach the macro pins through that one select, against a library hold time of 50 ps at the macro, so its hold repair runs with a margin of 15 ps (``HOLD_SLACK_MARGIN``). Without it the routed bank missed BC hold by 4.7 ps. The load and drain windows are laid out at 10 rows (28,968 cells) and 32 slots (34,033 cells), which keep their bank pick, crossbar and retire logic. At 45 % utilization both closed global routing with no overflow (+240.6 ps and +246.0 ps at WC) but with M2 and M3 about half used, and their detailed routers had 18,095 violations at 80 % of the first iteration (load window) and 14,628 after it (drain window). The drain window therefore runs at 30 % and a density of 0.45, as the twiddle unit does, where it closes global routing with +211.3 ps and M2 and M3 at 40 % and 38 %, but its detailed router still had 13,298 violations after the first iteration (11.0 GB), when it was stopped. The full pool and the full windows stay available as ``make pnr-ppl_buffer_pool``, ``make pnr-ppl_load_window`` (20 rows, as in ``ppl_load``) and ``make pnr-ppl_drain_window`` but are not part of ``PNR_UNITS``. ``syn/pnr/pdn.tcl`` is the platform's power grid with its M5 straps at half the pitch, because the 4.18 um wide ``fakeram_512x8`` otherwise falls between two straps wherever the macro placer puts it.

Unit constraints
~~~~~~~~~~~~~~~~

Every unit runs at 614.4 MHz (1,627.6 ps) at the WC and BC corners, with 30 ps of setup and 10 ps of hold uncertainty. Every input and output has a maximum delay of 35 % of the period (569.7 ps) and a minimum delay of 15 ps, the clock-to-q of a neighbour's register at the fast corner. A path that crosses a unit boundary therefore keeps 65 % of the period inside the unit. The exception is ``ppl_butterfly_cmul``, whose inputs are driven by registers of ``ppl_butterfly`` through at most two gates, so they carry 15 % of the period (``PNR_INPUT_SHARE`` in ``syn/syn.mk``). With 35 % its first partial products missed the slow corner by 207 ps after routing (``make pnr-ppl_butterfly_cmul``). This is one flat share for every port of every unit, not a budget derived port by port. For a registered boundary it is the stricter choice, because the outside of such a path is a clock-to-q and a wire, far less than 35 %. For a combinational boundary the share that the top leaves is checked by ``make synth``, whose whole-top timing covers every path across the units and meets the clock with +249.3 ps at WC, with ideal clocks and no wires. Units whose ports are registered meet this with room to spare, and a combinational port path must fit its share. The delays are given against the clock pin of one register of the unit (``-reference_pin``), because a neighbour's registers sit on the same clock tree. After clock tree synthesis the port delays then carry the unit's own insertion delay. Against the ideal edge every registered input became a hold violation of about the insertion delay, which the hold repair could not buffer away.

The butterfly kernel's worst paths ran through its ports. Placed alone with estimated parasitics at the WC corner (the flow's ``place`` target with the unit config of ``make pnr-ppl_butterfly_kernel``), the kernel before its port registers read -81.0 ps from the input ``exact_i[2]`` through the tie correction of the twiddle products, the radix selection and the 21-bit first-level add into ``v_q``, and -45.7 ps from the last level register through a 24-bit add and the output radix selection to ``sum_re_o``. Its first global routing had read -35.4 ps. The kernel now registers its terms right after the tie correction and registers its lane sums, at unchanged butterfly latency, because the first radix-2 level and the eighth-turn rotation sums now share stage 5 and the store step moved into the output stage of ``ppl_butterfly``. The same placement then reads +236.4 ps at WC, from ``radix_term_q`` into ``u_q``, and every port path has more than 800 ps. The second layout of the kernel, with its port registers, routed every net with no router violation and closed setup at both corners (+147.1 ps WC, +894.7 ps BC) and hold at BC (+0.7 ps), but missed hold at WC by 1.6 ps. The failing path runs from the input ``term_im_i[61]`` through its input buffer into ``gen_radix3[1].leg_im[21]``. The port's minimum delay is referred to a register on another clock leaf, whose insertion delay is 10 ps shorter than that of the capturing register, and the hold repair of the flow, which runs before detailed routing with no margin, left the path 1.6 ps short once it was routed. The kernel's unit config now gives the repair a margin of 15 ps (``HOLD_SLACK_MARGIN``), so that it pads past zero. In the third layout the repair inserted 777 hold buffers, and global routing closed with +138.0 ps of setup and +15.8 ps of hold slack at WC and no overflow. Its detailed router (eight threads, 16.0 GB peak) had 12,593, 1,663 and 1,122 violations after its first three iterations and was stopped after 71 minutes, so the routed slack with the margin is not known.

The twiddle unit (22,580 cells at 43 % utilization) closed global routing with +273.6 ps at WC in both of its attempts, but its detailed router did not converge in either. The second attempt, with four router threads, still had 15,947 violations after its first iteration and 14,702 part way through its second when it was stopped. Its seven ports hold small tables behind wide multiplexers, so the unit now runs at 30 % utilization and a placement density of 0.45. At those settings it closed global routing with +257.3 ps at WC, and its detailed router had 2,857 violations at 30 % of the first iteration when it was stopped, so convergence is still open.

``rst_ni`` is timed like any other input here, from the unit's synthesis onwards, so its recovery and removal checks are part of every unit's slack (the path group ``asynchronous``). Timing it before placement is stricter than leaving it untimed, and the unit SDC therefore carries no exception for it. The whole-top SDC carries no exception for it either.

Logic that is not laid out is the glue of the parents: ``ppl_fft_top``, ``ppl_compute``, ``ppl_butterfly``, ``ppl_load``, ``ppl_drain`` and the small modules they flatten (``ppl_bank_map``, ``ppl_bfp``, ``ppl_bfp_range``, ``ppl_bfp_out_shift``, ``ppl_drain_convert``, ``ppl_drain_peak``, ``ppl_butterfly_operand``, ``ppl_butterfly_store`` and the FIFOs). Its timing is the one from ``make synth`` above. Its worst endpoint is in the drain's conversion and peak stage, at +464.8 ps, and the paths that start in the glue of ``ppl_butterfly`` end in the complex multipliers, at +249.3 ps from the twiddle registers and +285.0 ps from the operand registers.

Whole top
~~~~~~~~~

A global placement of the whole top with estimated parasitics was not run, so no figure for it exists. It is not needed for the unit-by-unit layout, and its memory would crowd out the unit runs on a 24 GB machine. The top has about 460,000 cells, more than eight times the largest unit placed here (the load window, 56,051 cells).
