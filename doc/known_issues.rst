Known issues
============

Each entry is a missed target, a feature that is not enabled, a failing test kept in the suite, or a weakness found by review or by a probe. Failing tests stay in the suite and are marked as expected failures with a pointer to this page, so that CI reports them without failing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason and state
   * - Forwarding is built but not used
     - mxu_math_array forwards a block's result to the next instruction into it at distances 1 to 4, with the special values decided in stage A. mxu_seq still holds an instruction that reads the accumulator while its block has a write in flight, so back-to-back accumulation into one block stalls for the pipeline latency (9 cycles from issue to write). The relaxed rule (wait only on a format change in flight) is not built. Forwarding itself is checked at the array's ports by the forwarding_chains test of dv/tests/unit/math, and the sequencer's formal proof (formal/seq_hazard.sby) still states the waiting rule.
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
     - The whole of ``.ci/run`` has not been timed. Its stages were timed apart on the shared machine under heavy load (Verification chapter, CI run time), and the 8-core and 2-core runs are still to be made. The model builds take their job count from os.cpu_count(), which counts every core of the machine even under ``taskset``, so a 2-core run compiles with more jobs than it has cores.
   * - Negative strides
     - DMA strides are unsigned, so a 2-D transfer always walks upwards.
   * - Coverage of the whole RTL not confirmed
     - The 90% line and branch target was measured only on the unit tests (mxu_cmd, mxu_spad, mxu_math_array). The run of every test with coverage, top level included, is in CI (``make ci``), which prints the figures. A figure below the target is reported there without failing CI until it has been confirmed and closed. The lanes and combiners (rtl/math) are left out of the coverage builds, because Verilator instruments each of their 384 instances separately and the model then takes far too long to compile. Their figure, 91.3% line and 96.1% branch, comes from one instrumented run of the math array testbench, and CI reports them as not measured.
   * - Mutant rows open
     - Rows M007, M012 and M017 survive their tests and are equivalent by inspection, but their eqy proofs did not finish, so ``make mutants`` fails on them. Row M005 survives the math array tests and the directed forwarded-clamp test, and keeps its waiver until a test kills it or a proof shows it equivalent. Rows M013 and M018 are waived, with their reasons in the Mutation testing chapter. test_formats builds its streams for 8-row blocks, so M011 and M014 run on a ROWS = 8 build of the top testbench, which costs CI one more full build.
   * - Full-engine synthesis and unit layouts
     - ``make synth`` (the whole engine at ROWS = 8) and ``make pnr`` (unit layouts at ROWS = 2) have not produced a complete result. The runs that exist are in the Physical design chapter.
   * - Whole-engine timing of the control path
     - A generic gate-level synthesis of mxu_cmd found a path of 54 gate levels from the host semaphore request through the wait grant, the engine start and the refill arbiter to a list's head pointer. It has not been timed on ASAP7.
   * - BF16 slot with a nonzero low half, packed to FP32
     - A slot written in FP32 format and packed with slot_fmt BF16 has a nonzero low half. mxu_pack copies the whole slot to an FP32 output, while the model clears the low half. No test produces the case, and the specification has to settle it.
   * - NaN packed to FP16
     - The model converts with NumPy, which keeps the NaN payload (0x7F800001 gives 0x7C01), and mxu_pack does the same. No test produces the case.
