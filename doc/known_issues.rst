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
     - ``make elab`` takes about five minutes, because read_slang elaborates the engine flattened, and the ROWS = 8 Verilator builds of mxu_math_array and mxu_top take several minutes each. CI runs lint, elab, formal and the coverage run of the tests side by side, then the mutants, and exceeds the ten and thirty minute aims.
   * - Negative strides
     - DMA strides are unsigned, so a 2-D transfer always walks upwards.
   * - Coverage of the whole RTL not confirmed
     - The 90% line and branch target was measured only on the unit tests (mxu_cmd, mxu_spad, mxu_math_array). The run of every test with coverage, top level included, is in CI (``make ci``), which prints the figures. A figure below the target is reported there without failing CI until it has been confirmed and closed. The lanes and combiners (rtl/math) are left out of the coverage builds, because Verilator instruments each of their 384 instances separately and the model then takes far too long to compile. Their figure, 91.3% line and 96.1% branch, comes from one instrumented run of the math array testbench, and CI reports them as not measured.
   * - Mutants of the units tested only at the top level are not in CI
     - The table holds 30 rows. The rows of mxu_cmd, mxu_spad and the math units run in CI against their unit tests. The rows of mxu_csr, mxu_dma, mxu_unpack, mxu_pack, mxu_srcrf, mxu_seq and mxu_acc map to top-level tests, whose model takes several minutes to build per mutant, and had not all been run when this list was written. Row M018 is waived: it changes only the text of an elaboration-time error message. Row M005 survived the math array tests, forwarding_chains included: it moves by one the threshold at which a forwarded FP16 result is taken as clamped, and no test hits that boundary. It is waived until a directed forwarding test at the FP16 clamp is written.
   * - Full-engine synthesis and unit layouts
     - ``make synth`` (the whole engine at ROWS = 8) and ``make pnr`` (unit layouts at ROWS = 2) have not produced a complete result. The runs that exist are in the Physical design chapter.
   * - Whole-engine timing of the control path
     - A generic gate-level synthesis of mxu_cmd found a path of 54 gate levels from the host semaphore request through the wait grant, the engine start and the refill arbiter to a list's head pointer. It has not been timed on ASAP7.
   * - BF16 slot with a nonzero low half, packed to FP32
     - A slot written in FP32 format and packed with slot_fmt BF16 has a nonzero low half. mxu_pack copies the whole slot to an FP32 output, while the model clears the low half. No test produces the case, and the specification has to settle it.
   * - NaN packed to FP16
     - The model converts with NumPy, which keeps the NaN payload (0x7F800001 gives 0x7C01), and mxu_pack does the same. No test produces the case.
   * - Unit layouts not finished
     - Of the eleven builds of ``make pnr``, ``mxu_csr_r2`` and ``mxu_seq_r2`` have passed sign-off. Both failed their first attempt in clock tree synthesis, where hold repair hit the buffer limit, and passed at the second attempt with a 10 ps hold uncertainty. ``mxu_acc_r2`` and ``mxu_dma`` were in progress, and the other builds were not started, because the shared machine allowed one or two layouts at a time. The figures are in the Physical design chapter.
   * - Operand file laid out at full A size
     - ``mxu_srcrf`` has no parameter for the number of A tiles, so its build (``mxu_srcrf_r2``) keeps all 2,048 A operands and stays well past 40,000 cells. A reduced build needs that parameter in the RTL.
   * - Gate-level GEMM not run
     - ``make gls-top`` has not passed. The flattened synthesis of ``mxu_top`` at ROWS = 2, with the lanes and combiners as black boxes, was stopped by the out-of-memory killer after 57 minutes at 3.8 GB on the shared machine. The Verilator run of ``syn/gls/test_gls_top.py`` on the netlist has not been tried.
   * - Gate-level reset check of five units only
     - ``make gls-<build>`` passed for ``mxu_csr_r2``, ``mxu_seq_r2``, ``mxu_acc_r2``, ``mxu_dma`` and ``mxu_cmd_r2``. The other builds had not been run when this list was written.
