Mutation testing
================

The mutant table ``dv/mutants/mutants.tsv`` lists one-line faults that are planted in the RTL on purpose to measure whether the tests notice them. These are deliberate test bugs. Each is applied by ``dv/mutants/run.py`` to a copy of the repository, so the RTL in the tree never contains one, and no define, parameter or switch of the product selects one. A mutant is killed when the test mapped to it fails on the copy.

Table
-----

The table is tab-separated with one header line. A row is never rewritten once committed, except for its status, its line number, its file when a module is split and the line moves with its logic, the whitespace of its text and a signal name that the RTL has renamed, which leaves the fault the same.

.. list-table:: Columns of mutants.tsv
   :header-rows: 1
   :widths: 15 85

   * - Column
     - Content
   * - id
     - M followed by three digits, in the order of drawing
   * - unit
     - RTL folder of the file (cmd, spad, math, dma, csr, unpack, pack, srcrf, seq, acc, top)
   * - class
     - control or datapath, by the rule below
   * - file, line
     - the line that carries the fault
   * - old, new
     - the line before and after the fault, without its indentation
   * - test
     - the pytest node that must catch the fault, optionally preceded by NAME=VALUE settings of its run's environment
   * - status
     - new (not run yet), killed, survived, equivalent or waived

The rules for the table are these:

* The table is committed before any of its rows is run.
* A row leaves the table only when its mutant does not build or its line no longer holds the old text.
* A row is found by the tokens of its old text, so lines added above it and reformatting do not lose it. The old text must occur exactly once in its file. ``run.py --relocate`` moves the line number and the whitespace of the old and new text to the file as it is, and the tokens stay as drawn. A match that now spans several lines keeps its text as drawn.
* Later draws only add rows.
* A surviving mutant gets a new test that kills it, or is proved equivalent with eqy or mcy. At most two rows are waived, each with its reason in this chapter.
* The rows of a unit join the CI target in the landing in which the unit's own tests first pass. Every unit's tests now pass, so ``make mutants`` runs every row that is neither equivalent nor waived.

Drawing
-------

``dv/mutants/draw.py --seed S --count N`` appends N rows. With ``--since REVISION`` it draws only from the lines added or changed since that git revision, which is how the rows of a new feature are drawn on its own lines. The candidate lines are the lines of taped-out logic in every ``.sv`` file under ``rtl/`` except ``rtl/pkg`` and ``rtl/common``. Comments, preprocessor lines, assertion macros, the ``ifndef SYNTHESIS`` blocks, module headers, declarations, loop headers and reset conditions are skipped, and so is a line to which no operator applies. GNU ``shuf`` orders the candidates with a random source derived from the seed. The first candidates of that order that are not yet in the table give ceil(N/2) control rows and floor(N/2) datapath rows, so every unit is drawn from roughly in proportion to its size.

A line is control when one of its signal names contains a control word (valid, ready, busy, state, count, grant, pending, stall, hazard, sticky, step, error, write and similar) or has a short one (en, ptr, req, gnt, last, first, sel, rst and similar) as an underscore-separated part. Every other line is datapath. Names in capitals are parameters and do not count. The rule is mechanical, so the classification of a few lines differs from an engineer's judgement (M011 sets a rounding sticky bit, M027 steps a scratchpad address), and it is kept as drawn.

The operator is picked from the fixed list below among those that apply to the line, and the site within the line, by a generator seeded with the seed, the file and the line number.

.. list-table:: Operators
   :header-rows: 1
   :widths: 20 80

   * - Operator
     - Fault
   * - eq_ne
     - ``==`` and ``!=`` swapped
   * - relation
     - ``<`` and ``<=`` swapped, ``>`` and ``>=`` swapped (never a nonblocking assignment)
   * - and_or
     - ``&&`` and ``||`` swapped
   * - bitwise
     - binary ``&`` and ``|`` swapped
   * - plus_minus
     - binary ``+`` and ``-`` swapped
   * - not_drop
     - a ``!`` or ``~`` removed
   * - bit_flip
     - ``1'b0`` and ``1'b1`` swapped, ``'0`` and ``'1`` swapped
   * - const_inc
     - a constant incremented, where it still fits its width
   * - index_inc
     - an index on the right-hand side incremented
   * - ternary_swap
     - the two arms of a ``?:`` swapped

The first 30 rows (M001 to M030) were drawn with ``draw.py --seed 1 --count 30``. The test column was then set by hand for one row, M025, whose fault only shows in a performance counter that the register test reads after reset. Later it was set to the new test that kills a survivor (M003, M005, M027), and the two test_formats rows (M011, M014) gained MXU_TOP_ROWS=8, which they lost again when test_formats came to derive its block counts from ROWS. The draw depends on the candidate lines at the time, so it is reproduced only from the RTL of the landing that committed the table. M010 (``combine_ctrl.opnd_fmt = stage_q[STAGE_RD].opnd_fmt;`` in mxu_math_array) left the table when its line was replaced by the per-row copies of the combiner controls, and M031 was added with ``draw.py --seed 2 --count 1``, so the table holds 30 rows again, 16 of them control.


Rows M032 to M037 were drawn with ``draw.py --seed 1101 --count 6 --since 4e44712``, on the lines that stochastic rounding and the review changes added to the RTL of release 1.0, before any of them ran. Their test column is the one that the draw gives.

Running
-------

``run.py`` copies the tree once into ``<work>/source`` and from there into ``<work>/job<n>`` for each parallel job. A job takes the next row, writes its fault into its copy, builds the test's model in ``<work>/job<n>/build`` (MXU_BUILD_DIR), runs the test, and puts the original file back. Every mutant thus gets a Verilator build of its own, but the rows of one job share one copy, so the generated C++ keeps its paths and ccache (used when installed, in ``<work>/ccache``) compiles only the objects that the fault changed. Before the mutants, the tests of each test file run once on the unmodified copy as a baseline. The test files of one folder and settings share a model, and the other baselines of such a model start only when the first has finished, so they compile from the cache. A job takes a row only when the row's baseline has finished, and waits only when no baseline or row is ready. The default work folder is ``build/mutants``.

A row marked equivalent is not run against a test. Its proof (``equiv.py --cut``, described under Survivors) is run again on the snapshot instead, next to the mutants, and a proof that fails counts as a failed row. ``--prove`` runs only these proofs, and ``--no-prove`` skips them. ``make mutants`` and ``make ci`` run the proofs. The four took 26 s on one job and peaked at 0.72 GB, close to the 0.5 GB of Verilator for the top-level testbench at ROWS = 2, so ``make ci`` runs one job per core.

``make mutants`` runs every row, three at a time under ``nice``, with MXU_TOP_ROWS=2, which builds the top-level testbench at ROWS = 2. The rows of csr, dma, unpack, pack, srcrf, seq and acc are tested only at the top level and run on that build. test_formats, which the two rows of mxu_pack_conv name, sizes its GEMMs in blocks of ROWS rows and repeats each of its parts 8 / ROWS times, so it converts as many values at ROWS = 2 as at ROWS = 8 and runs the same stimulus as before at ROWS = 8.

.. code-block:: sh

   python dv/mutants/run.py --jobs 3 --env MXU_TOP_ROWS=2
   python dv/mutants/run.py --ids M005 M008 --keep
   python dv/mutants/run.py --check
   python dv/mutants/run.py --prove

.. list-table:: Results of one mutant
   :header-rows: 1
   :widths: 20 80

   * - Result
     - Meaning
   * - killed
     - the mapped test failed, including a failure raised by the testbench's cycle watchdog
   * - survived
     - the mapped test passed
   * - no build
     - the model did not build; this is not a kill
   * - line gone
     - the old text is not found exactly once in its file
   * - timeout
     - the run passed the wall-clock limit (``--timeout``, default one hour); this is not a kill
   * - baseline fails
     - the mapped test fails without the fault, so its mutants are not run
   * - not run
     - pytest could not collect or start the test
   * - not proved
     - the proof of a row marked equivalent failed or did not finish

The summary ends with the line ``N passed, M failed``, in which passed counts the killed mutants and failed every other selected row that is not marked equivalent or waived. The exit status is non-zero when M is not zero, so ``make mutants`` and ``make ci`` fail on a surviving row as on a row that could not run. ``--record`` writes the results into the status column.

Results
-------

Every row was run with ``run.py`` on the shared machine, the unit rows two at a time and the top-level rows three at a time, each against the test that its row named when it was drawn. Every mapped test passed on the unmodified copy. 21 rows were killed and 7 survived, and M005 and M018 were not run at first. Of the survivors, M003 and M027 are killed by new tests, which their rows now name, M007, M012, M017 and M021 are proved equivalent, and M013 is waived. M005 was then run against test_math_array_r8 and test_math_forwarded_clamp and survived both, and test_math_forwarded_carry_clamp kills it. The table thus holds 24 killed rows, 4 equivalent rows and 2 waived rows, and no row is open. M031, drawn later in place of M010, was killed by its test at the first run (``run.py --ids M031 --no-baseline``, the baseline of test_gemm_random having passed in the CI run of the same RTL). M011 and M014 were first killed on the ROWS = 8 build and, once test_formats had been sized by ROWS, again on the ROWS = 2 build (``run.py --ids M011 M014 --env MXU_TOP_ROWS=2``), after a baseline run that passed. M011 failed the first check of the FP32 slots, and M014 every check of the INT32 slots packed to FP32.

.. list-table:: Results of the 36 rows
   :header-rows: 1
   :widths: 8 8 10 26 14 34

   * - Id
     - Unit
     - Class
     - Test
     - Result
     - Note
   * - M001
     - cmd
     - datapath
     - test_cmd
     - killed
     -
   * - M002
     - cmd
     - datapath
     - test_cmd
     - killed
     -
   * - M003
     - dma
     - control
     - test_store_aw_stall
     - killed
     - survived test_dma_errors, whose stores never queue a burst behind a stalled address
   * - M004
     - cmd
     - control
     - test_cmd
     - killed
     -
   * - M005
     - math
     - datapath
     - test_math_forwarded_carry_clamp
     - killed
     - survived test_math_array_r8 and test_math_forwarded_clamp, whose sums round up outside the forwarded round carry
   * - M006
     - math
     - datapath
     - test_math_array_r8
     - killed
     -
   * - M007
     - pack
     - datapath
     - test_gemm_random
     - equivalent
     - every field of acc_rd_o is assigned after the default (register cut)
   * - M008
     - math
     - datapath
     - test_math_array_r8
     - killed
     - by forwarding_chains
   * - M009
     - srcrf
     - datapath
     - test_gemm_random
     - killed
     -
   * - M011
     - pack
     - control
     - test_formats
     - killed
     - ROWS = 8 and ROWS = 2 builds
   * - M012
     - unpack
     - datapath
     - test_gemm_random
     - equivalent
     - the default of a loop variable that is read only after it is assigned (register cut)
   * - M013
     - csr
     - datapath
     - test_registers
     - waived
     - see below
   * - M014
     - pack
     - datapath
     - test_formats
     - killed
     - ROWS = 8 and ROWS = 2 builds
   * - M015
     - srcrf
     - datapath
     - test_gemm_random
     - killed
     -
   * - M016
     - srcrf
     - control
     - test_gemm_random
     - killed
     -
   * - M017
     - pack
     - control
     - test_gemm_random
     - equivalent
     - 4 - a and 4 + a are zero together in three bits, and ring_free is only compared with zero (register cut)
   * - M018
     - spad
     - datapath
     - test_spad
     - waived
     - see below
   * - M019
     - unpack
     - control
     - test_gemm_random
     - killed
     -
   * - M020
     - math
     - datapath
     - test_math_array_r8
     - killed
     - by forwarding_chains
   * - M021
     - dma
     - datapath
     - test_dma_errors
     - equivalent
     - every field of r_beat is assigned after the default (two granules, eqy and register cut)
   * - M022
     - spad
     - control
     - test_spad
     - killed
     -
   * - M023
     - cmd
     - control
     - test_cmd
     - killed
     -
   * - M024
     - cmd
     - control
     - test_cmd
     - killed
     -
   * - M025
     - seq
     - control
     - test_registers
     - killed
     -
   * - M026
     - dma
     - control
     - test_dma_errors
     - killed
     -
   * - M027
     - unpack
     - control
     - test_fp8_scaled_steps
     - killed
     - survived test_gemm_random, which has no FP8 input, the only format that reads a scale position
   * - M028
     - dma
     - control
     - test_dma_errors
     - killed
     -
   * - M029
     - cmd
     - control
     - test_cmd
     - killed
     -
   * - M030
     - dma
     - control
     - test_dma_errors
     - killed
     -
   * - M031
     - srcrf
     - control
     - test_gemm_random
     - killed
     -
   * - M032
     - math
     - datapath
     - test_math_array_r8
     - killed
     -
   * - M033
     - math
     - datapath
     - test_math_array_r8
     - killed
     -
   * - M034
     - pack
     - datapath
     - test_formats
     - killed
     -
   * - M035
     - csr
     - control
     - test_registers
     - killed
     -
   * - M036
     - pack
     - control
     - test_formats
     - killed
     -
   * - M037
     - csr
     - control
     - test_registers
     - killed
     - Unpacker B's FP8 flush event is read at index 2. It survived test_registers until the test raised an FP8 flush on each unpacker, and is now killed on the ROWS = 2 build (``run.py --ids M037 --env MXU_TOP_ROWS=2``), where STICKY reads 0x0 against the model's 0x4 after the flush on unpacker B.

Survivors
---------

``dv/mutants/equiv.py ID ...`` proves with eqy that a row's fault leaves its module unchanged. The signal that the faulty line assigns differs by construction, so it is not a match point, and its readers are compared instead. It reads the module with and without the fault (SYNTHESIS defined, default parameters, the instances below it as black boxes), and eqy splits the pair into partitions at the matched registers and proves each with SAT. A row counts as equivalent only when eqy proves every partition. A module with a type parameter cannot be read alone, because the parameter's default is only a placeholder. Such a module is elaborated as the one instance in the module that instantiates it, at that module's default parameters, and that netlist is proved. mxu_unpack_addr is read in this way inside mxu_unpacker, which gives it the beat record (beat_t) and the same ROWS, UNIT_B and WR_ROWS as its own defaults. As a check of the flow, the killed row M030 was run through it too and was not proved.

The new tests are these:

* ``dv/tests/top/test_axi_stall.py`` stores several multi-burst commands while the AXI address channels are stalled in most cycles, so that a burst waits behind an address held valid. A monitor fails when AWVALID or ARVALID drops, or the address, length, size or burst changes, before the handshake, and the stored data are compared with the model. It kills M003, which loads the next burst over a held address.
* ``dv/tests/top/test_fp8_steps.py`` runs FP8 GEMMs of two to four K steps and two to four tiles, with a distinct scale byte for every position, and compares the results with the model. It kills M027, which reads the scales of every step after the first from the wrong position. The registers of M027's line were later renamed (``ag_tile_pos_q`` to ``address_tile_position_q``), and its row follows the names.
* ``dv/tests/unit/math/test_math_clamp.py`` issues 64 pairs of ELWADD into FP16 blocks in consecutive cycles. In three of every four pairs the first adds 16 to 32 to a Dst of 65504, the largest value of exponent 30, so that every sum rounds up into exponent 31, and in the fourth the Dst is a little lower and the sums stay below. The second of each pair adds zero to the forwarded sum. Every result is compared with the model, and the test fails when fewer than 1000 sums reach exponent 31. It was written for M005, which moves the clamp threshold of a forwarded FP16 sum that rounds up by one binade, but M005 survived it with 6137 such sums, every result equal to the model. The test stays in the suite, because it checks that case.

eqy did not finish on mxu_pack and mxu_unpacker, which it split into several thousand partitions, within its 30-minute limit, and neither did ``equiv.py --passes`` (Yosys's equiv_make, equiv_simple and equiv_induct without partitions). ``equiv.py --cut ID ...`` is the proof that finishes. It reads both versions as above, unmaps the enables and synchronous resets of the registers, and turns every instance below the module into ports. Every register is then cut into an input for its output and an output for its next value, named after the register, so that each side is combinational logic between the same inputs. The registers of the two sides must match by name, clock, reset and reset value. A miter of the two sides is written as an AIG, and ABC's ``iprove`` shows that no input makes any compared output differ. The two modules thus compute the same next state and outputs from the same state, and as they leave reset in the same state, they stay equal. A row counts as equivalent only when ``iprove`` reports the miter unsatisfiable. M007, M012, M017 and M021 are proved this way, and the killed row M030 is not, as a check of the flow. On the shared machine under load, the proofs of M007 and M017 took about 8 minutes each, that of M012 5 minutes and that of M021 a few seconds, most of it in reading the RTL. M012 now lies in ``mxu_unpack_addr``, the unpacker's address generator, whose proof takes about 5 s inside mxu_unpacker (``run.py --ids M012 --prove``). It cuts the same 52 registers and compares the same 9 ports as the proof of the module read alone before it had the type parameter. Two faults planted the same way in nearby lines of the module, ``<`` made ``<=`` in the comparison that sets load_need and ``+ 1`` added to the row of a slot, are not proved. M007 and M017 now lie in ``mxu_pack_ctrl``, the packer's control, whose proofs took 36 s and 31 s (``run.py --ids M007 M017 --prove``). For M007, M012 and M021 the two cut netlists are identical apart from source attributes, because the overwritten default leaves no logic. For M017 the subtractor that drives ring_free becomes an adder, and its one reader compares it with zero.

M005 moves the clamp threshold of a forwarded FP16 sum whose rounding carries into the next binade, so that a sum rounding up from exponent 30 to 65536 is forwarded as the clamp value 131008. Such a carry happens only when the forwarded sum keeps bits below its FP16 lsb, which needs the sum to be formed at a lane exponent at or above the Dst's. In test_math_forwarded_clamp the Dst is above the lanes, so the lane terms are rounded at the Dst's exponent before the sum and the forwarded sum has no bit below its lsb.

``dv/mutants/miter.py M005`` checks the row with a miter (``dv/mutants/mxu_combine_miter.sv``). It feeds the original and the faulty mxu_combine from the same two lanes and asserts that their results and status flags agree, and SymbiYosys runs it for 14 cycles from reset. It is run by hand and is not part of ``make mutants``. The operands are FP16 into an FP16 accumulator, the only format whose clamp the fault moves, and a Dst is forwarded only from the instruction one stage ahead, as the array issues it. A Dst read from the accumulator is an FP16 slot. The first run reported a difference that the RTL does not have. read_slang takes the part select ``position[TOP_W-1:0]`` of at_least's signed argument in mxu_combine_accum as signed and leaves the selected bit undefined from index 16 up, and the solver set that bit differently in the two copies. A run with the fault left out of the copy reported a difference as well. The select was then written with an explicit ``$unsigned`` in both copies, which keeps its meaning, and the RTL now has it so. With it, the run had checked the first 10 cycles without a difference when it ended without a result after 20 minutes on the shared machine, and a run without the fault was stopped in the same cycle after 40 minutes. The miter thus decides nothing about M005, and the test below decides it.

``test_math_forwarded_carry_clamp`` in ``dv/tests/unit/math/test_math_clamp.py`` issues 64 pairs of ELWADD into FP16 blocks in consecutive cycles. The first of each pair adds A and B of exponent 29 to a Dst of exponent 29 or less, with mantissas drawn so that the sum is 65520 in three of every four pairs and 65504 in the fourth. 65520 is formed at the lane exponent with a round bit below its lsb and rounds up to 65536. The second of each pair adds zero to the forwarded sum. Every result is compared with the model, and the test fails when fewer than 1000 sums reach exponent 31. Without the fault it passes with 6144 sums reaching exponent 31, every result equal to the model. With M005 it fails at the first pair, where the assertion combine_fwd_is_slot of mxu_combine finds that the forwarded Dst (the clamp value) differs from the slot that stage F writes for the same sum (65536).

Two rows are waived, which is the limit:

* M018 changes an argument of the ``$error`` message in the elaboration check of ROWS_PER_BANK. The check's generate block is not elaborated for a legal depth, so the mutated text never reaches a legal design.
* M013 changes the reset value of prdata_q in the register file of mxu_csr (mxu_csr_regs). prdata_q and pready_q are loaded at the same clock edges, and pready_q resets to 0, so the reset value of prdata_q is on PRDATA only while PREADY is low. A requester samples PRDATA only with PREADY high, so no read returns the fault. An equivalence check does not apply, because the register's reset value differs.
