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
     - The last complete ``.ci/run`` took 2040 s on six cores (``taskset -c 2-7``), over the thirty-minute aim, and its tests, elab and lint stages were each over the ten-minute aim. Its processor time (about 10,400 s) left little margin under 120 minutes on two cores. Of the changes described under CI run time in the Verification chapter, only the formal stage (375 s) and the processor time of the tests stage (2614 s, against 3308 s) have been measured since, so whether ``.ci/run`` now meets the aims on six and on two cores is not known.
   * - Negative strides
     - DMA strides are unsigned, so a 2-D transfer always walks upwards.
   * - Mutant runs
     - Every mutant row is settled: 24 are killed, M007, M012, M017 and M021 are proved equivalent, and M013 and M018 are waived, which is the limit of two. ``make mutants`` proves the four equivalent rows again with register cuts, which took 8 minutes on three jobs of the loaded shared machine. test_formats builds its streams for 8-row blocks, so M011 and M014 run on a ROWS = 8 build of the top testbench, which costs CI one more full build.
   * - Full-engine timing after synthesis
     - ``make synth-timing`` links the lanes and combiners as timing models extracted from their netlists, which keeps the engine's timing within 2.9 GB (the netlists of all 384 instances, about 4 million cells, were killed for memory at 6.8 GB). The syntheses of mxu_pack and mxu_srcrf had not finished on the shared machine when the figures were taken, so the engine was timed with those two as black boxes (``MXU_PARTIAL=1``), and the paths into, out of and inside them are not covered. That run fails setup by 2,528 ps at the slow corner, and every endpoint under the 350 ps margin is reached from the math array: its accumulator write register into the macro enables of mxu_acc (-2,528 ps) and the hazard counters of mxu_seq (-747 ps) over one 133-load net, and its phase register into all 256 lanes over one 257-load net (-500 ps). A complete ``make synth`` has not been run to its end. The accumulator requests have since been registered in mxu_acc, one copy per RAM row, and in mxu_seq, so the first two paths now end at those registers. They have not been timed again in the engine.
   * - Whole-engine timing of the control path
     - In the linked engine timing, every path through mxu_cmd, mxu_csr, mxu_dma and mxu_spad meets the 350 ps margin. The worst control paths are inside the command pool (475 ps) and the engine handshake from the DMA through eng_cmd_ready, the start rule and the refill arbiter to the free list head (487 ps, 41 levels). The paths of mxu_unpack through the scratchpad grants meet the margin too (859 ps or more). The handshake and grant paths of mxu_pack are not timed, because its netlist was missing from the run.
   * - Unit layouts not finished
     - Of the eleven builds of ``make pnr``, ``mxu_csr_r2`` and ``mxu_seq_r2`` have passed sign-off. ``mxu_cmd_r2`` and ``mxu_dma`` were in detailed routing, ``mxu_lane`` and ``mxu_combine`` were queued, and ``mxu_pack_r2``, ``mxu_acc_r2``, ``mxu_srcrf_r2_a1`` and ``mxu_spad_d256`` were not started. ``mxu_unpack_r2`` synthesizes to 196,830 cells at ROWS = 2 and has no parameter that reduces it, so it was not laid out. The shared machine ran at a load of 30 to 80 on eight cores with little or no free memory, so each layout stage took several times its usual run time. The figures are in the Physical design chapter.
   * - Operand file layout past 40,000 cells
     - The layout build ``mxu_srcrf_r2_a1`` keeps one A tile per bank (``A_TILE_COUNT`` = 1), but the unit stays far past 40,000 cells and its layout has not been run. Synthesized with ``make synth-unit UNIT=mxu_srcrf UNIT_PARAMS='ROWS 2 A_TILE_COUNT 1'`` it has 150,897 cells, of which 60,063 are outside the banks, mostly the read register of a full 16 x 16 tile with its multiplexers. Every stored bit costs a flop and its hold multiplexer, since the kit has no enable flop and no clock gate is used.
   * - Gate-level GEMM not run
     - ``make gls-top`` has not passed. The flattened synthesis of ``mxu_top`` at ROWS = 2 was killed for memory three times on the shared machine, at 2.3 to 3.8 GB. The target now synthesizes ``mxu_top`` in parts (the top and the math array with black boxes, the scratchpad and the operand file at full size, the other units from their layout builds) and links the netlists in Verilator. The largest part synthesized so far, the unpacker at 196,830 cells, peaked at 1.46 GB, and the scratchpad at 874 MB. The netlists of ``mxu_pack_r2``, ``mxu_acc_r2`` and the operand file part were still missing, and the test has not run on a netlist.
   * - Gate-level reset check not run for every build
     - ``make gls-<build>`` passed for ``mxu_csr_r2``, ``mxu_seq_r2``, ``mxu_cmd_r2``, ``mxu_dma``, ``mxu_lane``, ``mxu_combine`` and ``mxu_unpack_r2``. ``mxu_acc_r2`` passed on an earlier revision of the RTL and was not run again. ``mxu_pack_r2``, ``mxu_srcrf_r2_a1`` and ``mxu_spad_d256`` had not been synthesized.
