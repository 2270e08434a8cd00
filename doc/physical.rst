Physical design
===============

Flow
----

The block is implemented with the stock OpenROAD flow scripts on the ASAP7 kit. Every build, from the full-size synthesis to the unit layouts, reads the same flow settings (``syn/config.mk``) and the same constraints (``syn/mxu.sdc``). The targets are defined in ``syn/flow.mk`` and write everything under the build folder (``build/`` by default).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Result
   * - ``make synth``
     - The full engine (``mxu_top``, ROWS = 8) synthesized unit by unit, linked and timed at both corners, summarized in ``build/syn/summary.txt``. ``make synth-timing`` times the existing netlists again.
   * - ``make synth-unit UNIT=<module>``
     - One module synthesized alone (parameters in ``UNIT_PARAMS``) and timed with the same report, in ``build/syn-unit``.
   * - ``make synth-math``
     - ``mxu_lane`` and ``mxu_combine`` synthesized alone and timed, as a quick check of the math pipeline stages.
   * - ``make pnr``
     - Every layout build listed below, in turn. ``make pnr-<build>`` runs one. Each build leaves ``build/pnr/<build>.summary`` and fails unless the sign-off rules below hold.
   * - ``make gls``
     - The reset check of a synthesized netlist in Icarus.

Timing is checked at two corners: WC (slow process, the SS libraries) and BC (fast process, the FF libraries). Setup and hold are both checked at both corners. Synthesis maps to the RVT cells. The SystemVerilog front end is slang, and adders are left to the flow's own mapping (no ABC adder map).

Constraints
-----------

.. list-table::
   :header-rows: 1
   :widths: 28 18 54

   * - Constraint
     - Value
     - Reason
   * - Clock ``core_clock`` on ``clk_i``
     - 2,500 ps
     - 400 MHz target.
   * - Clock uncertainty
     - 50 ps
     - Jitter and the skew left after clock tree synthesis.
   * - Input delay, every input but ``clk_i``
     - max 750 ps, min 20 ps
     - The surrounding logic registers its side, so it takes 30% of the period at the slow corner and a small hold share.
   * - Output delay, every output
     - max 750 ps, min 20 ps
     - As for inputs.
   * - Port delay reference
     - clock pin of one flip-flop of the build
     - Neighbouring registers sit on the same clock tree, so port delays count from the clock as it arrives at a register, not from the ideal edge. The tree's insertion delay would otherwise appear as a hold violation on every input. Before clock tree synthesis the reference has no latency.
   * - False path from ``rst_ni``
     - ``mxu_top`` only
     - The block reset is asynchronous and released through the reset synchronizer. A unit laid out alone receives the synchronized reset on ``rst_ni``, which is timed as recovery and removal in its layout.

No other timing exception is used.

Synthesis
---------

``make synth`` synthesizes every unit that ``mxu_top`` instantiates once, alone, with the parameters that ``mxu_top`` gives it at ROWS = 8. The lane and the combiner are synthesized once each and are black boxes in the math array, and every unit is a black box in ``mxu_top``. The netlists are then linked into one hierarchical netlist and timed with OpenSTA, setup at WC and hold at BC. One synthesis of the whole engine at once needs more memory than is left next to the layouts that share the build machine.

Inside a unit the flow flattens modules below 1,000 gate equivalents and keeps the others. A build that holds black boxes (``mxu_top`` and ``mxu_math_array``) keeps every module, because the flow has no size figure for a black box and stops.

The timing is taken before placement, with ideal clocks and no wires. The aim is 2.1 ns of logic between registers, which leaves 400 ps for wires and clock skew. Of this, 50 ps is the clock uncertainty already in the slack, so the report counts the endpoints with less than 350 ps of setup slack as under margin. Hold before clock tree synthesis and hold repair is reported for information only.

Recovery and removal are not timed after synthesis. The reset tree is not buffered before placement, so its one net would carry the whole load of the block. A unit layout keeps OpenSTA's recovery and removal checks on the synchronized reset it receives on ``rst_ni``. No layout of ``mxu_top`` is run, so the synchronizer's output is not checked at the registers of the engine.

.. list-table:: Units synthesized alone at the parameters of ROWS = 8, WC setup slack with the SDC's port delays, no wires
   :header-rows: 1
   :widths: 18 12 14 14 14 28

   * - Unit
     - Cells
     - Register to register
     - Input to register
     - Register to output
     - Worst path
   * - ``mxu_csr``
     - 9,561
     - 1,762 ps
     - 816 ps
     - 1,582 ps
     - ``paddr_i`` to the DMA error log write pointer, 19 levels
   * - ``mxu_cmd``
     - 19,730
     - 479 ps
     - 15 ps
     - 678 ps
     - ``sem_req_i`` through the wait grant, the start and the refill arbiter to the free list head, 38 levels
   * - ``mxu_dma``
     - 38,280
     - 1,343 ps
     - 1,347 ps
     - 1,162 ps
     - ``axi_rvalid_i`` to ``beat_o`` (input to output, 927 ps)
   * - ``mxu_spad``
     - 381,761
     - 1,698 ps
     - 850 ps
     - 1,083 ps
     - address of a requester through the bank arbiters to its grant (input to output, 275 ps), 14 levels
   * - ``mxu_seq``
     - 3,568
     - 1,415 ps
     - 1,217 ps
     - 920 ps
     - ``srf_rd_ready_i`` to ``srf_release_o`` (input to output, 722 ps)
   * - ``mxu_acc``
     - 48,886
     - 2,074 ps
     - -568 ps
     - 1,601 ps
     - ``math_rd_i`` to the read enable of 64 macros, 5 levels, one unbuffered net of 2,041 ps
   * - ``mxu_lane``
     - 9,000
     - 983 ps
     - 534 ps
     - 1,601 ps
     - ``opnd_fmt_i`` to the L1 products, 26 levels
   * - ``mxu_combine``
     - 8,799
     - 340 ps
     - -157 ps
     - 1,601 ps
     - ``dst_i`` through the Dst alignment and the stage A adder to the accumulate register, 42 levels. Stage A from its own register back to it arrives at 2,091 ps.
   * - ``mxu_pack_conv``
     - 6,834
     - 1,099 ps
     - 283 ps
     - 772 ps
     - ``slot_i`` to the first conversion register, 32 levels
   * - ``mxu_unpack_conv``
     - 6,639
     - 2,173 ps
     - 976 ps
     - 1,599 ps
     - ``raw_i`` to the event register, 14 levels

The figures come from ``make synth-unit`` (cmd at ROWS = 8, spad, pack and unpack conversions) and from the report run on the netlists of ``make synth`` (the other units). Inside the engine an input of a unit is driven by a register of another unit rather than 750 ps of outside logic, so a unit's input-to-register slack gains up to about 650 ps there. The command unit's path from the host semaphore request, for example, comes from a register of ``mxu_csr`` and has about 1.75 ns of logic. The engine figures of the linked netlists (``make synth``) are not yet available, because the synthesis of ``mxu_srcrf``, ``mxu_unpack`` and ``mxu_pack`` had not finished.

A partial timing of the engine was run with ``make synth-timing MXU_PARTIAL=1``, with ``SYN_NETLISTS`` naming the netlists that existed: every unit but those three, and the math array without its lanes and combiners. The report lists the instances it could not link. It covers 567,892 cells.

.. list-table:: Partial engine timing after synthesis, WC setup
   :header-rows: 1
   :widths: 22 18 18 42

   * - Path group
     - WNS
     - TNS
     - Endpoints failing, under margin, timed
   * - Register to register
     - -2,536 ps
     - -603,290 ps
     - 1,090, 1,730, 57,516
   * - Input to register
     - 816 ps
     - 0
     - 0, 0, 3,218
   * - Register to output
     - 1,508 ps
     - 0
     - 0, 0, 423

The worst paths run from the write register of the math array (``acc_wr_o``) through 5 cell levels to the read enables of the accumulator macros and arrive at 4.94 ns. Two unbuffered nets, one of 137 loads and one of 64 macro pins, take 4.13 ns of it. Synthesis leaves such nets to placement to buffer, so the figure says little about the logic. The worst endpoints at flip-flops are the hazard counters of ``mxu_seq``, 1.14 ns short, reached from the same register through the same 137-load net and 5 to 7 further levels. Hold at BC is -42.5 ps, on a scratchpad macro address pin.

Hold at BC before clock tree synthesis and hold repair is between -13 and -80 ps in every unit, on inputs with the 20 ps hold share and on macro pins.

Memories
--------

The RAM wrappers map to the kit's macros when ``MXU_ASAP7_MACROS`` is defined, which the flow does. Simulation models of both macros, matching their LEF pins, are in ``syn/macros``.

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Memory
     - Macro
     - Macros at full size
   * - Scratchpad bank, 1024 x 128
     - ``fakeram_256x128`` (1RW)
     - 4 per bank, 128 in all
   * - Accumulator half, 32 x (ROWS x 512)
     - ``fakeregfile_64x64`` (1R1W)
     - ROWS x 8 per half, 128 in all
   * - Command pool, 64 x 256
     - ``fakeregfile_64x64`` (1R1W)
     - 4
