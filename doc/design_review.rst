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

The results of these tests and runs are given in the Verification chapter and in Known issues.
