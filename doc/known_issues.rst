Known issues
============

Each entry is a missed target, a feature that is not enabled, a failing test kept in the suite, or a weakness found by review or by a probe. Failing tests stay in the suite and are marked as expected failures with a pointer to this page, so that CI reports them without failing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason and state
   * - Stage A timing is a synthesis figure only
     - Synthesized alone for ASAP7 (``make synth``), the combiner's accumulate loop arrives at 2.09 ns at the slow corner, at the 2.1 ns aim and 340 ps inside the clock, before placement and wires. The Dst input of stage A has 1.84 ns of logic from the combiner's port to the accumulate register, to which the Dst select of the math array adds 247 ps (about 2.09 ns in all, measured on the netlists of the two units). Neither path has been timed inside the engine or after layout. A leading-one predictor beside the adder is not built.
   * - Reset recovery is not timed in the engine
     - syn/mxu.sdc declares a false path from rst_ni only in a build that holds the reset synchronizer (mxu_top). The synthesis report does not time recovery and removal, because the reset tree is not buffered before placement. A unit layout keeps OpenSTA's recovery and removal checks on the synchronized reset it receives on rst_ni. The check at every register of the engine needs a layout of mxu_top, which is not run.
   * - Pack rate
     - Pack takes two cycles per block for every output format. BF16 and FP16 outputs could run at one block per cycle with more conversion lanes.
   * - CI run time
     - ``.ci/run`` took 2040 s on six cores (``taskset -c 2-7``), over the thirty-minute aim, and its tests, elab and lint stages are each over the ten-minute aim. The longest stage is the tests, whose ROWS = 8 top-level build with coverage and its 29 tests take most of it. A 2-core run started at the same time had not finished when this was written, and the processor time of all stages (about 10,400 s) leaves little margin under 120 minutes on two cores.
   * - Negative strides
     - DMA strides are unsigned, so a 2-D transfer always walks upwards.
   * - Mutant runs
     - Every mutant row is settled: 24 are killed, M007, M012, M017 and M021 are proved equivalent, and M013 and M018 are waived, which is the limit of two. ``make mutants`` proves the four equivalent rows again with register cuts, which took 8 minutes on three jobs of the loaded shared machine. test_formats builds its streams for 8-row blocks, so M011 and M014 run on a ROWS = 8 build of the top testbench, which costs CI one more full build.
   * - Full-engine timing after synthesis
     - ``make synth`` synthesizes the units of mxu_top one by one and times the linked netlists. The syntheses of mxu_srcrf, mxu_unpack and mxu_pack had not finished when the figures of the Physical design chapter were taken, so the engine's linked timing, with the paths between units, has no result yet. A timing run of the other units linked with the 384 lane and combiner instances (about 4 million cells) was killed for memory at 6.8 GB, next to the other jobs of the build machine. The units' own figures are in that chapter. ``make pnr`` (unit layouts at ROWS = 2) has not produced a complete result. The partial engine timing in that chapter was taken before the accumulator requests were registered in mxu_acc and mxu_seq. Its worst paths, from the write request register of the math array to the accumulator macros and to the hazard counters of mxu_seq, now end at those registers and have not been timed again in the engine.
   * - Whole-engine timing of the control path
     - In mxu_cmd synthesized alone for ASAP7 at ROWS = 8, the path from the host semaphore request through the wait grant, the engine start and the refill arbiter to the free list head is 38 cell levels and about 1.67 ns, with 15 ps of slack under the 750 ps input share. Inside the engine the request comes from a register of mxu_csr, which leaves about 1.75 ns of logic, within the 2.1 ns aim. The paths through eng_cmd_ready and eng_done_valid, which start in the engines, await the engine's linked timing.
   * - Unit layouts not finished
     - Of the eleven builds of ``make pnr``, ``mxu_csr_r2`` and ``mxu_seq_r2`` have passed sign-off. Both failed their first attempt in clock tree synthesis, where hold repair hit the buffer limit, and passed at the second attempt with a 10 ps hold uncertainty. ``mxu_acc_r2`` and ``mxu_dma`` were in progress, and the other builds were not started, because the shared machine allowed one or two layouts at a time. The figures are in the Physical design chapter.
   * - Operand file laid out at full A size
     - ``mxu_srcrf`` has no parameter for the number of A tiles, so its build (``mxu_srcrf_r2``) keeps all 2,048 A operands and stays well past 40,000 cells. A reduced build needs that parameter in the RTL.
   * - Gate-level GEMM not run
     - ``make gls-top`` has not passed. The flattened synthesis of ``mxu_top`` at ROWS = 2, with the lanes and combiners as black boxes, was stopped by the out-of-memory killer after 57 minutes at 3.8 GB on the shared machine. The Verilator run of ``syn/gls/test_gls_top.py`` on the netlist has not been tried.
   * - Gate-level reset check of five units only
     - ``make gls-<build>`` passed for ``mxu_csr_r2``, ``mxu_seq_r2``, ``mxu_acc_r2``, ``mxu_dma`` and ``mxu_cmd_r2``. The other builds had not been run when this list was written.
