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
     - The full engine (``mxu_top``, ROWS = 8) synthesized and timed at the slow corner, summarized in ``build/syn/summary.txt``.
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
     - The block reset is asynchronous and released through the reset synchronizer. A unit laid out alone receives the synchronized reset on ``rst_ni``, which is timed as recovery and removal.

No other timing exception is used.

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
