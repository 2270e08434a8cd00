Known issues
============

Each entry is a missed target, a feature that is not enabled, a failing test kept in the suite, or a weakness found by review or by a probe. Failing tests stay in the suite and are marked as expected failures with a pointer to this page, so that CI reports them without failing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason and state
   * - Forwarding is built but not used
     - mxu_math_array forwards a block's result to the next instruction into it at distances 1 to 4, with the special values decided in stage A. mxu_seq still holds an instruction that reads the accumulator while its block has a write in flight, so back-to-back accumulation into one block stalls for the pipeline latency (9 cycles from issue to write). The relaxed rule (wait only on a format change in flight) is not built, and forwarding is exercised only by the math designer's own smoke tests, not by a test in this repository.
   * - Stage A timing is a synthesis figure only
     - ``make synth-math`` gives 2.18 ns for the accumulate stage at the ASAP7 slow corner against 2.5 ns, before placement and wires. The same flow times a 30-bit add at 0.555 ns, so stage A is about four adds deep, and after layout it may miss. A leading-one predictor beside the adder is not built.
   * - Reset recovery is not timed
     - syn/mxu.sdc declares a false path from rst_ni, which covers the synchronizer input in mxu_top. Recovery and removal of the synchronized reset at the unit flops are not checked.
   * - Pack rate
     - Pack takes two cycles per block for every output format. BF16 and FP16 outputs could run at one block per cycle with more conversion lanes.
   * - DMA direction changes drain
     - A load that follows a store (or a store that follows a load) starts its bursts only after the earlier command's last transfer. Commands of one direction overlap up to 16 bursts.
   * - Unpack step gap
     - Each unpacker spends one idle cycle per K step, because the free flag of its next region is one cycle stale after a step_done pulse.
   * - CI run time
     - ``make elab`` takes about five minutes, because read_slang elaborates the engine flattened, and the ROWS = 8 Verilator builds of mxu_math_array and mxu_top take several minutes each. CI runs lint, elab, formal and the coverage run of the tests side by side, then the mutants, and exceeds the ten and thirty minute aims.
   * - Negative strides
     - DMA strides are unsigned, so a 2-D transfer always walks upwards.
