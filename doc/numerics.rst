Numerics
========

Arithmetic contract
-------------------

Every floating-point result that math writes into the accumulator is defined bit for bit by the reference page "Matrix Unit (FPU) floating-point arithmetic, exactly" of the Tenstorrent Tensix ISA documentation, section Functional model. A MATMUL instruction computes each output datum as the page's SumOfProductsDatum, and ELWMUL, ELWADD and ELWSUB compute it as its ElementwiseDatum. The behaviour adopted is the page's Blackhole behaviour:

* Operands are used as they are read, without TruncateSrc.
* The Wormhole normalization erratum for an accumulator value of -1 is not reproduced.
* DstLow is always 0, also with a 16-bit accumulator.
* The page's stochastic rounding is replaced by the rounding of section Stochastic rounding below, which only a command with its stochastic flag uses.
* An FP16 result whose exponent would be 64 or more also becomes the largest magnitude of its sign. Only an operand read as FP16 with an exponent field above 31 gives such a result, for example an EXP8 operand in an FP16 command, and the page leaves such an operand unsupported.

In short, each output position is served by a pair of lanes of eight multipliers. A multiplier takes 5 bits of the A operand and 7 bits of the B operand, chosen by the fidelity phase. Each lane aligns its products to its largest exponent and rounds them to 10 fractional bits with ties away from zero. Lane r0 then aligns both lane sums (ties towards positive infinity) and the accumulator datum (ties away from zero) to their common exponent and rounds the sum once into the accumulator format. The reference page is authoritative for every detail. This chapter gives the choices that the page leaves to an implementation, the encodings and the status counts, and the error bound that the rounding steps imply.

Operands
--------

An operand is 19 bits in the layout of the reference page's Operand. It is zero exactly when its exp field is 0. Every mantissa and exponent bit of an EXP8 or FP16 operand is read, whatever the source format, except bit 0 of an A operand's mantissa in MATMUL and ELWMUL, which no multiplier sees, and exponent 255 (31 for FP16 operands) is an ordinary exponent, not an infinity or NaN.

.. list-table:: Operand fields
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - [18]
     - sign
   * - [17:8]
     - man, 10 mantissa bits without the implicit one. A BF16 value holds its 7 bits in man[9:3].
   * - [7:0]
     - exp

The operand format of a math command (opnd_fmt) tells the lanes how to read the exp field.

.. list-table:: Operand formats
   :header-rows: 1
   :widths: 12 30 58

   * - opnd_fmt
     - Sources
     - Reading
   * - EXP8
     - BF16, TF32 (FP32 input), FP8
     - exp is a biased exponent with bias 127. This is the reference page's Exp8 case.
   * - FP16
     - FP16
     - exp is the 5-bit FP16 exponent field (0 to 31), not rebiased.
   * - INT8
     - INT8
     - The lanes read bits [7:0] as a two's complement value and ignore bits [18:8], which INT8 unpacking leaves 0. See INT8 arithmetic.

Instructions
------------

A MATMUL instruction computes, for every slot (i, j) of a ROWS x 16 block, Dst(i, j) plus the sum over k = 0 to 15 of B[i][k] times A[k][j]. Lane r0 takes k = 0 to 7 and lane r1 takes k = 8 to 15. An element-wise instruction uses lane r0 only. Its first multiplier forms A times B (ELWMUL), or the A and B data bypass the multipliers at full precision (ELWADD), and the result is added to Dst. ELWSUB is ELWADD with the sign of the B datum inverted as it is read.

A command with P passes runs fidelity phases 0 to P - 1, so pass p uses phase p. ELWADD and ELWSUB run one pass. Contributions to one block are applied in the order of K step, then pass, and each of them rounds into the accumulator once. A command's result therefore depends on this order, and the Python model follows it.

The command's clear flag applies to every instruction of K step 0 and pass 0. Each of them uses a Dst datum of +0 and does not read the accumulator, so when the strides send two of them into one block, the later one replaces the earlier. For ELWADD and ELWSUB this is the reference page's AddDst cleared. For MATMUL and ELWMUL the +0 datum is an ordinary zero Dst, which gives the same result.

An instruction issued while the previous contribution to its block is still in the pipeline takes its Dst datum from that contribution's result instead of the accumulator RAM. The forwarded datum has exactly the bits that the slot receives, overflow to infinity, underflow to +0, the FP16 clamp and INT32 saturation included, so the result does not depend on the distance between the two instructions. Forwarding never crosses a change of accumulator format, because the sequencer holds such an instruction until the older write is in the RAM (see the MATH command in the Interface chapter).

Accumulator formats
-------------------

A slot is 32 bits. The accumulator format of a math command (acc_fmt) selects the reference page's Fp32 control, how the slot is widened into the page's DstOperand, and how the page's result (in FP32 layout) is narrowed back into the slot.

.. list-table:: Slot formats
   :header-rows: 1
   :widths: 10 14 26 26 24

   * - acc_fmt
     - Operands
     - Slot contents
     - Read as DstOperand
     - Result written
   * - FP32
     - EXP8 or FP16
     - FP32 layout
     - Sign s[31], Exp s[30:23], Man s[22:0]
     - r
   * - BF16
     - EXP8
     - BF16 in [31:16], [15:0] zero
     - Sign s[31], Exp s[30:23], Man {s[22:16], 16 zeros}
     - {r[31:16], 16 zeros}
   * - FP16
     - FP16
     - FP16 in [31:16], [15:0] zero
     - Sign s[31], Exp {3 zeros, s[30:26]}, Man {s[25:16], 13 zeros}
     - {r[31], r[27:23], r[22:13], 16 zeros}
   * - INT32
     - INT8
     - Two's complement
     - Signed 32-bit value
     - Saturated 32-bit value

A slot is read in the format of the instruction that reads it, whatever format wrote it. Bits [15:0] of a slot read as BF16 or FP16 are ignored. Only the pairs listed are legal, and a math command with another pair is refused when it is pushed.

With FP16 operands into an FP32 slot, the lanes rebias the exponent from twice the FP16 bias to the FP32 bias, as the reference page describes. A lane that has no nonzero product then keeps the exponent 97 minus the phase adjustment rather than underflowing, and an FP32 Dst datum with a smaller exponent is rounded as it is aligned to it.

Rounding of a 16-bit accumulator
--------------------------------

Without Fp32, every term is rounded to 10 fractional bits of the common exponent before the addition, and the sum is then rounded once, to 7 fractional bits for BF16 and to 10 for FP16, to nearest with ties away from zero. A BF16 result is not first rounded to 10 bits and then narrowed. For example, a BF16 Dst datum of 1.0 plus a product of 1.5 x 2^-8 gives the sum 1 + 3 x 2^-9 (0x80C000 at 23 fractional bits). Rounding it once to 7 fractional bits drops three quarters of a unit in the last place and gives 1 + 2^-7 (0x3F81), where truncating a 10-bit result would give 1.0 (0x3F80).

Stochastic rounding
-------------------

A MATH command into a BF16 or FP16 accumulator and a PACK command that rounds can round stochastically, selected per command by its stochastic flag. Every result depends only on the operands, the slot values and a 16-bit random number R, whose generator and order are given in the section Stochastic rounding of the Interface chapter. With the flag clear every result is as described in the rest of this chapter.

The rule is the same for both units. Let f be the bits of the result's magnitude below its last place, read as a fraction of one unit in the last place, and F the 16 bits below the last place (f truncated to 16 fractional bits, so F = floor(2^16 f)). The magnitude is increased by one unit in its last place when F + R is 2^16 or more and truncated otherwise. An exact result (f = 0) is therefore never changed, and with R uniform the expected result equals the magnitude truncated to 16 bits below its last place. In MATH the rounded magnitude then passes the overflow, underflow and clamp rules in their usual order, with the exponent after the increment. In PACK an infinity follows from the rounded magnitude, while the E4M3 and E5M2 saturation is decided on the input magnitude as in nearest mode, because no magnitude at or below the largest finite value rounds above it.

In MATH, every term of the combiner is aligned to 23 fractional bits of the common exponent instead of 10, exactly as the reference page aligns them with Fp32 set (lane sums with ties towards positive infinity, the Dst datum with ties away from zero). The lanes, the widening of the slot into DstOperand and the narrowing of the result are those of the accumulator format, as in the table of Accumulator formats. The exact sum of the aligned terms is then rounded once, to 7 fractional bits for BF16 and 10 for FP16, by the rule above. Overflow to infinity, the FP16 clamp, the flush to +0 and the status counts then follow the rules of sections Special values and Status counts. A zero result is +0. For example, a BF16 Dst datum of 1.0 plus a product of 2^-9 gives the sum 1 + 2^-9, so f is 1/4 and F is 0x4000. The result is 1 + 2^-7 (0x3F81) when R is 0xC000 or more, and 1.0 (0x3F80) otherwise. Round to nearest would always give 1.0.

A forwarded Dst datum is the slot value that its instruction writes, rounded with that instruction's own R, so the result of a stochastic command does not depend on the distance between two instructions into one block either. Nearest and stochastic instructions may follow each other into one block with nothing drained between them.

In PACK, the rule replaces round to nearest, ties to even, in every conversion that rounds a finite nonzero value: an FP32, BF16 or FP16 slot to BF16, FP16, E4M3 or E5M2 where that is no copy or exact widening, and an INT32 slot to FP32. The last place is that of the output format at the value's exponent, which for a result below the smallest normal magnitude is the format's subnormal unit. A BF16 or FP16 result of magnitude 2^128 or 2^16 or more after the increment is an infinity of the input's sign. Everything else follows the conversion rules of the PACK command in the Interface chapter in both modes: copies and exact widenings, the relu, NaN and infinity inputs, the E4M3 and E5M2 saturation of a magnitude above the largest finite value with pack_sat, and zero results, which keep the input's sign. For example, -2^-30 to FP16 gives -2^-24 when R is 0xFC00 or more and -0 otherwise.

Special values
--------------

The reference page defines these outcomes, listed here because the status counts depend on them:

* There are no subnormals. A result whose exponent would be 0 or less is +0 (a flush), and a zero result is always +0.
* A lane whose rebiased exponent is 0 or, computed modulo 1024, 512 or more has underflowed and contributes nothing. This is not a flush.
* An FP32 or BF16 result whose exponent would be 255 or more becomes an infinity of its sign.
* An FP16 result whose exponent would be 32 to 63 becomes the largest magnitude of its sign (exponent 31, mantissa all ones, 0x7FFF or 0xFFFF).

INT8 arithmetic
---------------

INT8 instructions multiply exactly with signed 8 x 8 multipliers. A MATMUL lane sums its eight products exactly, and the slot becomes the sum of both lane sums and the INT32 slot value, saturated to the INT32 range. An element-wise lane r0 forms A times B (ELWMUL), A + B (ELWADD) or A - B (ELWSUB), and the slot becomes its sum with the slot value, saturated. A clear uses a slot value of 0. The fidelity phase does not change INT8 arithmetic, so every pass of an INT8 command adds its products again.

Status counts
-------------

Each result datum written into the accumulator is counted at most once, in one of two counts.

.. list-table:: Status counts per result datum
   :header-rows: 1
   :widths: 15 85

   * - Count
     - Datum counted
   * - overflow
     - An FP32 or BF16 result that became an infinity, an FP16 result that became the largest magnitude because its exponent would have been 32 or more, or an INT32 result that saturated.
   * - flush
     - A floating-point result that became +0 because its exponent would have been 0 or less while its unrounded sum was nonzero.

The exponent tested is the one after the rounding increment. An FP16 result that rounds up from exponent 31 into the clamp is therefore counted as overflow, while an exact result with exponent 31 and an all-ones mantissa, which has the same bits, is not. A result that is +0 because its sum cancelled exactly, or because every term underflowed, is not a flush.

Error bound
-----------

The bound below covers matrix products with EXP8 or FP16 operands into an FP32 accumulator, with no zero operand, no underflowing lane and no overflow. It is derived from the rounding steps of the reference page and holds for every result datum. For one datum, let :math:`x_k = B[i][k] \, A[k][j]` be the exact products, :math:`S = \sum_k |x_k|`, :math:`d` the Dst value before the command and :math:`T = d + \sum_k x_k` the exact result. Let :math:`Q_l` be 2 to the largest unbiased exponent sum among the products of lane :math:`l` (so :math:`Q_l` is at most the largest product magnitude in the lane), and :math:`s_p = 2^{-a_p}`, where the phase adjustment :math:`a_p` is 0, 5, 7 and 12 for phases 0 to 3.

The multipliers of P passes see only part of each significand. Every bit they miss has the sign of the product, so each product is underestimated in magnitude by at most :math:`\delta_P |x_k|`. Write the A significand as :math:`A_{hi} + A_{lo} + A_{rest}` (the implicit one and man[9:6], then man[5:1], then man[0]) and the B significand as :math:`B_{hi} + B_{lo}` (the implicit one and man[9:4], then man[3:0]). Passes 1 to 4 add :math:`A_{hi} B_{hi}`, :math:`A_{lo} B_{hi}`, :math:`A_{hi} B_{lo}` and :math:`A_{lo} B_{lo}` in turn, and bounding the relative size of the parts still missing gives:

.. list-table:: Truncation bound delta_P
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Operands
     - 1 pass
     - 2 passes
     - 3 passes
     - 4 passes
   * - BF16 (man[2:0] zero)
     - 2^-4
     - 2^-7
     - 2^-11
     - 0
   * - FP16, TF32
     - 2^-4 + 2^-6
     - 2^-6
     - 2^-9
     - 2^-10

Pass p then makes three rounding errors. Let :math:`E_{p-1}` be the sum of the rounding bounds of the earlier passes (:math:`E_{-1} = 0`). The partial products of one product add up to at most its magnitude, so the Dst value that pass p reads and the sum that it forms are both bounded in magnitude by :math:`M_p = |d| + S + E_{p-1}`.

* Lane alignment. A lane keeps 10 fractional bits of :math:`s_p Q_l`. Each of its products below the largest exponent is rounded by at most half of that unit, and at most seven are, so the error is at most :math:`e_1 = 3.5 \cdot 2^{-10} s_p (Q_0 + Q_1)`.
* Combiner alignment. Both lane sums and the Dst datum are rounded to 23 fractional bits of the common exponent, whose power of two is at most :math:`\max(s_p Q_0, s_p Q_1, M_p)`. The error is at most :math:`e_2 = 1.5 \cdot 2^{-23} \max(s_p Q_0, s_p Q_1, M_p)`.
* Final rounding. The sum is rounded to 24 significant bits, an error of at most :math:`e_3 = 2^{-24} (M_p + e_1 + e_2)`.

With :math:`E_p = E_{p-1} + e_1 + e_2 + e_3`, the result :math:`R_P` after P passes satisfies

.. math::

   |R_P - T| \le \delta_P S + E_{P-1}.

A 16-bit accumulator changes only the last two steps, and the bound holds for BF16 slots with EXP8 operands and FP16 slots with FP16 operands under the same conditions, together with no FP16 clamp and no flush. Let :math:`t` be the significant bits of the slot format, 8 for BF16 and 11 for FP16.

* With round to nearest, the combiner rounds its three terms to 10 fractional bits of the common exponent, so :math:`e_2 = 1.5 \cdot 2^{-10} \max(s_p Q_0, s_p Q_1, M_p)`. The final rounding with ties away from zero errs by at most half a unit in the last place, so :math:`e_3 = 2^{-t} (M_p + e_1 + e_2)`.
* With stochastic rounding, the combiner aligns to 23 fractional bits, and :math:`e_2` is that of an FP32 accumulator. The final rounding either truncates, an error of :math:`f` units in the last place, or adds one unit, an error of :math:`1 - f` units, which happens only when :math:`F \ge 1`. Both are below one unit whatever R is. Truncating :math:`f` to :math:`F` changes only how often each outcome occurs, and a sum with :math:`F` = 0xFFFF and R = 0 is truncated by nearly a whole unit, so the step takes one full unit, :math:`e_3 = 2^{1-t} (M_p + e_1 + e_2)`.

:math:`E_p` and the bound on :math:`|R_P - T|` then follow as above, with :math:`\delta_P` of the operands' row.

The error-bound test evaluates this bound for each datum from the operand and Dst values alone. It compares the engine's result after each of passes 1 to 4 of a four-pass command, which is the result of a command with that many passes, with :math:`T` computed in float64 by NumPy, and adds :math:`17 \cdot 2^{-53} (|d| + S)` for the rounding of the float64 sum. Its 10,000 blocks of 8 x 16 results are split evenly between BF16 and FP16 operands. Within each block every operand exponent is drawn from a window of random width up to 40 (up to 30 for FP16), and half of the blocks start from a random FP32 Dst value, the others from a clear. A second test checks the bound of 16-bit accumulators in the same way, as the Verification chapter describes.
