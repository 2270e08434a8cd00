Design review
=============

The architecture was reviewed before design work began. The reviewers had no part in the plan and worked from the requirements and the plan alone. They worked concrete cases through it, recomputed its budgets and reported only faults they could show with a failing case. Each fault below has a fix in the architecture, or the reason why none is needed, and the test or run that covers it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR1
     - One unpack queue holds A with four K steps, another A, then two B commands. The first A fills both operand banks and waits for math, the second A waits for unpacker A, both B commands sit behind it, and math waits for B operands. A legal stream hangs.
     - hang
     - The unpack queue is two lists, one per unpacker, chosen at push by the unpacker field.
     - dv/tests/top/test_top.py, unpack_a_before_b (every A unpack pushed before every B unpack, K of 3 or more)
   * - DR2
     - Forwarding at distance 1 returns stage A's result before the special cases are applied. An FP32 result that overflowed, a result flushed to +0, an FP16 result clamped to 65504 or an INT32 result saturated at 2^31 - 1 reaches the next instruction into the block with its raw value.
     - data corruption
     - Stage A decides overflow, flush, the FP16 clamp and INT32 saturation itself, so the value fed back is the slot value that stage F writes.
     - dv/tests/unit/math/test_math_array.py, directed_corners, checks each special value in the written slot. Its forwarding_chains test feeds each special value forward to a later instruction into the block while the write is in flight. Through mxu_top, dv/tests/top/test_corners.py, special_forward reads an infinity, a flush and an INT32 saturation at distance 1, and fp16_clamp reads clamped FP16 results at distances 1 to 4.
   * - DR3
     - A 256x256x64 layer pushed in advance is 64 commands, 32 of them unpacks. The planned fixed region of 16 unpack entries refuses the 17th unpack push, although the requirements ask for a 64-entry push FIFO.
     - missed requirement
     - One pool of 64 entries shared by every list, with the lists and a free list linked through the command RAM. A push is refused only when the pool has no entry for it or the command is illegal. DR13 refines this.
     - dv/tests/unit/cmd/test_cmd.py, push_pop_all_lists and reservation_and_full
   * - DR4
     - A dense FP32 output 64 columns wide has 256-byte rows, and rows r and r + 2 fall in the same banks. Pack then writes 8 granules per cycle and needs 128 cycles per GEMM instead of 64, so the next GEMM on that half waits and utilization falls to about 86%.
     - target missed
     - Pack takes two column-adjacent blocks and writes two rows of both per cycle, 16 granules without a conflict at a 256-byte stride. Each accumulator half has its own read port, so math and pack do not meet in the benchmark.
     - dv/tests/top/test_top.py, utilization, on the dense layout
   * - DR5
     - Pack produces FP32 output by copying the slot. An FP16 slot holding 1.0 becomes 2^-7, and an INT32 slot holding 3 becomes a denormal pattern.
     - data corruption
     - A conversion table per slot format. Copies only where the formats match, exact widening of BF16 and FP16 slots, INT32 to FP32 rounded to nearest even, and an INT32 output added.
     - dv/tests/top/test_top.py, formats, every slot and output pair against the model, whose conversions are checked against ml-dtypes in dv/tests/unit/model
   * - DR6
     - A semaphore at 14 with maximum 15 takes two engine posts in one cycle and wraps to 0. At value 1 two waits in one cycle both start and the value wraps to 15. A host write in the cycle of an engine post loses the post.
     - hang, data corruption
     - Grants in each cycle are bounded by the value and by the room below the maximum, counting the grants of that cycle. An ungranted post is held and retried. The host write rule is defined, and DR16 refines it.
     - dv/tests/unit/cmd/test_cmd.py, sem_posts_at_limits, sem_waits_at_limits and sem_waits_and_posts_together (values 0, 1, max - 1 and max). formal/sem.sby, no post lost and the value within range
   * - DR7
     - A reset arrives while a store has sent half of a W burst and eight read bursts are outstanding. After the reset the old R beats are taken as data of a new load, and the beats of a new store complete the old burst.
     - data corruption, protocol violation
     - The specification requires the AXI interconnect to be reset with rst_ni whenever transactions may be outstanding, as AXI4's shared reset demands. The run bit and a status bit allow a drain before a reset that spares the interconnect. DR12 corrects the status bit.
     - dv/tests/top/test_top.py, reset_mid_traffic with the memory model reset as well, and reset_after_drain, each followed by an access in the first cycle after reset
   * - DR8
     - Two DMA commands fail one after the other and only the first error is kept, but the requirements ask for errors reported per command.
     - missed requirement
     - An eight-entry DMA error log of tag, response and address, with an overflow flag and a count of dropped records.
     - dv/tests/top/test_top.py, dma_errors, with several failing commands and an overflow of the log
   * - DR9
     - Stage A as first planned (exponent compare, alignment, three-term add, leading-zero count, normalization and special values) takes about 3.2 ns against the 2.5 ns period, and forwarding at distance 1 needs it in one cycle.
     - target missed
     - The loop is restructured. The lane part is prepared exactly in the earlier stages, the fed-back result stays unnormalized with its leading one predicted, and its normalization is merged with the next alignment. mxu_combine is timed alone first, and a miss after two attempts is recorded with its figure.
     - make synth-math on mxu_combine and mxu_lane alone, then make synth on the whole engine
   * - DR10
     - No value of ROWS brings a layout of the whole block within the flow's capacity, because the operand file's A region (about 110,000 cells) and the scratchpad crossbar do not scale with ROWS.
     - cannot build
     - make pnr lays out unit by unit, at ROWS = 2 where ROWS applies and at reduced parameters for a unit that is still too large. The README lists each build.
     - make pnr
   * - DR11
     - The 10,000-block error-bound test at the top level with a scalar Python model takes 3.5 to 6 minutes of the 10-minute CI budget.
     - CI budget
     - The error-bound test runs on the lane and combiner testbench with a NumPy-vectorized model, and the top level runs a few hundred random blocks.
     - dv/tests/unit/math/test_math_array.py, test_math_array_error_bound (four shards), with its run time in the test log

Second review
-------------

The fixes above changed the architecture, and the changed plan was reviewed in the same way.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - DR12
     - The drain before a reset waits for the idle status bit, which needs empty lists. With run clear a command that is still queued never starts, for example a math command waiting on a semaphore, so idle may never be set.
     - hang
     - Fixed. STATUS.quiet is set when run is clear, the DMA engine is idle and no AXI transaction is outstanding, and the drain waits for quiet instead of idle.
     - dv/tests/top/test_top.py, reset_after_drain, with commands left in the lists
   * - DR13
     - One list takes all 64 pool entries, for example math commands that each wait on a semaphore posted by unpack. The unpack push that would free them is refused, and the stream hangs.
     - hang
     - Fixed. Each list has four reserved entries and takes a shared entry only while the other lists' unused reservations remain free. QUEUE[L] shows the room of each list, and a push beyond it is refused with REFUSE_LIST_FULL.
     - dv/tests/unit/cmd/test_cmd.py, reservation_and_full
   * - DR14
     - BF16 accumulation rounds the result to 7 fractional bits, where the requirements say the result is rounded to 10 or 23.
     - data corruption
     - None, the finding is wrong. The reference page "Matrix Unit (FPU) floating-point arithmetic, exactly" (section Functional model) aligns the terms to 10 fractional bits and rounds a BF16 Dst result once to 7 (its Dropped is 21). The requirements adopt that page as the contract, and the plan follows it.
     - dv/tests/unit/math/test_math_array.py, bf16_single_rounding, a directed numerics test
   * - DR15
     - Overflow and the FP16 clamp are decided from the exponent before the rounding carry, so a result that rounds up into overflow or into the clamped range is written and fed back unclamped.
     - data corruption
     - Fixed. Stage A decides overflow and the FP16 clamp with the rounding carry included.
     - dv/tests/unit/math/test_math_array.py, directed_corners (an all-ones significand rounding into infinity and into the FP16 clamp)
   * - DR16
     - A host write of a semaphore in the cycle of an engine post adds the post to the written value and can carry the count past the maximum. A host write whose value exceeds its own maximum does the same directly.
     - data corruption
     - Fixed. In the cycle of a host write, engine posts are granted only up to the room left below the written maximum above the written value. A host write with a value above its maximum is refused with PSLVERR.
     - dv/tests/unit/cmd/test_cmd.py, sem_host_write_races
   * - DR17
     - A pack read meets a math write on the same accumulator row in one cycle. A read and a write of one row in one cycle is undefined on the RAM macros.
     - data corruption
     - Fixed. The pack read is held for that cycle. The behavioral RAM returns unknown data on a same-row read and write, so a missing hold fails in simulation.
     - The mxu_acc assertion against a same-row read and write in one cycle, active in every top-level test, and dv/tests/top/test_corners.py, pack_hold, in which pack reads the block that math rewrites and the hold is seen on probe_pack_hold with the packed data equal to the model.

Review of stochastic rounding
-----------------------------

Stochastic rounding of MATH and PACK was added to the plan after the first release, and the changed plan was reviewed in the same way by a reviewer who had no part in it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - SR1
     - Stochastic rounding of the final step alone, after terms are aligned to the slot's own precision, sees only the bits that a carry pushes out. An FP32 slot of 1.0 plus 2^-25 over 65,535 K steps and an FP16 slot of 1.0 plus 2^-12 never move, and a BF16 slot drifts at twice the exact rate for 2^-11 and not at all for 2^-12.
     - missed requirement
     - Fixed. MATH rounds stochastically only into BF16 and FP16 slots. Every term is aligned to 23 fractional bits (the reference page's Fp32 alignment), and the sum is rounded once to 7 or 10 fractional bits. A stochastic MATH with acc_fmt FP32 or INT32 is refused at push.
     - dv/tests/top/test_stochastic_stats.py (BF16 slot of 1.0 plus 2^-9 and FP16 slot of 1.0 plus 2^-12 against exact sums), dv/tests/top/test_stochastic.py, sr_refused
   * - SR2
     - An FP32 result with an all-ones significand at exponent 254 and F = 0x8000 gives an infinity or the largest finite value by R, so the next instruction at distance 1 has another common exponent and alignment. A 16-bit carry of F + R ahead of the next exponent compare lengthens stage A's loop.
     - missed target
     - Fixed. Stage A forms both candidates of the forwarded Dst, truncated and incremented with their exponents and special values, and the stochastic carry selects late. The 16-bit carries of every possible round position are formed beside the leading-one smear, so the round position only selects one of them.
     - ``make synth`` and ``make synth-unit UNIT=mxu_combine`` (stage A figure), ``make pnr-mxu_combine``, dv/tests/top/test_stochastic.py, sr_math_corners (round-up of an all-ones significand forwarded at distance 1 into overflow, the FP16 clamp and the underflow edge)
   * - SR3
     - C1 stochastic with reseed A, C2 nearest with reseed B, C3 stochastic without reseed. One reading continues A's sequence, the other B's, so a model and a design written from the plan can differ.
     - irreproducible result
     - Fixed. A reseed loads the generators whatever the stochastic flag, and a command without reseed continues from the previous command of its unit, stochastic or not.
     - dv/tests/top/test_stochastic.py, sr_reseed_order, for MATH and for PACK
   * - SR4
     - The pack rule named overflow and saturation but not the rules for NaN and zero signs. An FP32 NaN slot to FP16 became +inf instead of the quiet NaN, to E4M3 it became 448 with pack_sat, and -2^-30 to FP16 became +0 instead of -0.
     - data corruption
     - Fixed. Stochastic rounding changes only the rounding of finite magnitudes. NaN and infinity inputs, zero signs and the FP8 saturation follow the nearest-mode rules, and +0 for a zero result applies to MATH only.
     - dv/tests/top/test_stochastic.py, sr_pack_corners (NaN, infinity and signed-zero slots for every stochastic conversion pair)
   * - SR5
     - Reserved bits are ignored and a push leaves the staging words unchanged. A driver written for the nearest-only command set that writes MATH words 0 to 4 after an UNPACK (word 6) or a DMA (word 5) would leave stale bits where new flags or a seed might go, turning a MATH stochastic, reseeding it, or getting an INT8 MATH refused so that a waiting PACK never starts.
     - contradiction
     - Fixed. The flags are in reserved bits of words the command already defines (MATH word 1, PACK words 0 and 1), and the seed is in word 7, which no command of the nearest-only set stages.
     - dv/tests/top/test_stochastic.py, sr_release_words (nearest-only streams pushed after nonzero words 5 to 7 were staged give the nearest-mode results)

The results of these tests and runs are given in the Verification chapter and in Known issues.
