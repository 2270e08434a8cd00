Mutation testing
================

The mutant table ``dv/mutants/mutants.tsv`` lists one-line faults that are planted in the RTL on purpose to measure whether the tests notice them. These are deliberate test bugs. Each is applied by ``dv/mutants/run.py`` to a copy of the repository, so the RTL in the tree never contains one, and no define, parameter or switch of the product selects one. A mutant is killed when the test mapped to it fails on the copy.

Table
-----

The table is tab-separated with one header line. A row is never rewritten once committed, except for its status, its line number and the whitespace of its text.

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

``dv/mutants/draw.py --seed S --count N`` appends N rows. The candidate lines are the lines of taped-out logic in every ``.sv`` file under ``rtl/`` except ``rtl/pkg`` and ``rtl/common``. Comments, preprocessor lines, assertion macros, the ``ifndef SYNTHESIS`` blocks, module headers, declarations, loop headers and reset conditions are skipped, and so is a line to which no operator applies. GNU ``shuf`` orders the candidates with a random source derived from the seed. The first candidates of that order that are not yet in the table give ceil(N/2) control rows and floor(N/2) datapath rows, so every unit is drawn from roughly in proportion to its size.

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

The first 30 rows (M001 to M030) were drawn with ``draw.py --seed 1 --count 30``. The test column was then set by hand for one row, M025, whose fault only shows in a performance counter that the register test reads after reset. The draw depends on the candidate lines at the time, so it is reproduced only from the RTL of the landing that committed the table.

Running
-------

``run.py`` copies the tree once into ``<work>/source`` and from there into ``<work>/job<n>`` for each parallel job. A job takes the next row, writes its fault into its copy, builds the test's model in ``<work>/job<n>/build`` (MXU_BUILD_DIR), runs the test, and puts the original file back. Every mutant thus gets a Verilator build of its own, but the rows of one job share one copy, so the generated C++ keeps its paths and ccache (used when installed, in ``<work>/ccache``) compiles only the objects that the fault changed. Before the mutants, the tests of each test file run once on the unmodified copy as a baseline. The default work folder is ``build/mutants``.

``make mutants`` runs every row, three at a time under ``nice``, with MXU_TOP_ROWS=2, which builds the top-level testbench at ROWS = 2. The rows of csr, dma, unpack, pack, srcrf, seq and acc are tested only at the top level and run on that build. The two pack rows mapped to ``test_formats`` set MXU_TOP_ROWS=8 in their test column, because that test's streams are written for 8-row blocks, so CI builds the top level at ROWS = 8 once more for them.

.. code-block:: sh

   python dv/mutants/run.py --jobs 3 --env MXU_TOP_ROWS=2
   python dv/mutants/run.py --ids M005 M008 --keep
   python dv/mutants/run.py --check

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

The summary ends with the line ``N passed, M failed``, in which passed counts the killed mutants and failed every other selected row that is not marked equivalent or waived. The exit status is non-zero when M is not zero. ``--record`` writes the results into the status column.

Results
-------

The rows of cmd, spad and math were run against the tests ``test_cmd``, ``test_spad`` and ``test_math_array_r8``, three at a time. All three tests passed on the unmodified copy. The top-level rows were not run, because the top-level tests did not yet pass on the unmodified design.

.. list-table:: Unit rows
   :header-rows: 1
   :widths: 10 10 12 18 50

   * - Id
     - Unit
     - Class
     - Result
     - Note
   * - M001
     - cmd
     - datapath
     - killed
     - semaphore values wrong from cycle 0
   * - M002
     - cmd
     - datapath
     - killed
     - queue room one too high
   * - M004
     - cmd
     - control
     - killed
     - start without ready
   * - M023
     - cmd
     - control
     - killed
     - every push refused as an illegal opcode
   * - M024
     - cmd
     - control
     - killed
     - start withheld without a semaphore wait
   * - M029
     - cmd
     - control
     - killed
     - MATH with m_count 8 refused
   * - M018
     - spad
     - datapath
     - survived
     - equivalent, see below
   * - M022
     - spad
     - control
     - killed
     - unpacker A slot valid taken from the next slot
   * - M005
     - math
     - datapath
     - survived
     - forwarding at distance 1 not exercised
   * - M006
     - math
     - datapath
     - killed
     - lane sums misaligned for FP32 accumulators
   * - M008
     - math
     - datapath
     - survived
     - forwarding at distance 1 not exercised
   * - M010
     - math
     - datapath
     - killed
     - operand format taken from the wrong stage
   * - M020
     - math
     - datapath
     - survived
     - forwarding at distance 1 not exercised

M018 changes an argument of the ``$error`` message in the elaboration check of ROWS_PER_BANK. The check's generate block is not elaborated for a legal depth, so the mutated text never reaches the design, and the elaborated netlists of mxu_spad with and without the fault are identical apart from source locations.

M005, M008 and M020 lie in the combiner's distance-1 forwarding path (mxu_combine_accum), which takes the previous result of the same block before it is rounded. The math array testbench holds every instruction until the previous write to its block has landed, as the first-release sequencer does, so that path never runs in the unit test. A test that issues the next instruction to the same block in the following cycle is needed. It kills M005 with an FP16 result that rounds up into exponent 31 (ELWADD, FP16 operands and accumulator, a = 16.0, b = 0, Dst 0x7BFF0000, giving 0x7C000000) followed in the next cycle by ELWADD of zeros to the same block, which must leave 0x7C000000. It kills M020 with 1.0 + 2^-24 in an FP32 accumulator (Dst 0x3F800000, ELWADD a = 2^-24, b = 0, giving 0x3F800001 by ties away) followed in the next cycle by ELWADD of zeros to the same block, which must leave 0x3F800001. M008 puts a wrong exponent on every forwarded Dst that lies above the lane exponent, so the second of these pairs also kills it.
