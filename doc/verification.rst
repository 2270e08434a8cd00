Verification
============

Sombor-MXU is verified against a transaction-level Python reference model written from this specification (dv/model). The cocotb testbenches drive the RTL in Verilator, compare every result with the model or with an independent implementation (NumPy, ml-dtypes), and run with the RTL's concurrent assertions enabled (``--assert``). SymbiYosys proves the invariants that simulation reaches least easily, and Verilator measures line and branch coverage of the RTL.

Testbenches
-----------

Each testbench is a pytest entry point that builds one Verilator model through dv/mxu_runner.py and runs its cocotb tests. ``make test`` runs all of them, and ``pytest dv/tests/unit/cmd`` runs one.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Testbench
     - Design under test
     - What the tests cover
   * - dv/tests/unit/model
     - reference model only
     - Command layouts, input and output conversions against ml-dtypes, and the arithmetic model.
   * - dv/tests/unit/cmd
     - mxu_cmd
     - Push order in every list, pool reservation and full pool, every refusal reason and a fuzz of illegal fields, back-to-back starts, semaphore posts and waits from every engine and the host in one cycle at values 0, 1, max - 1 and max, host writes racing engine requests, and random traffic checked against the model each cycle.
   * - dv/tests/unit/spad
     - mxu_spad
     - Read latency, bank conflicts, round-robin fairness, write then read, address wrap past the configured depth, random traffic from all four requesters and a reset in mid-traffic.
   * - dv/tests/unit/math
     - mxu_math_array (ROWS = 8)
     - Reset with an idle and with a busy pipeline, directed arithmetic corners, single rounding into a BF16 accumulator, random instructions over every operation, format pair and phase into shared blocks, back-to-back chains into one block that exercise forwarding at distances 1 to 9 with special values fed forward, and the error bound over 10,000 random blocks at one to four passes (run in four shards).
   * - dv/tests/top
     - mxu_top in mxu_tb_top
     - End-to-end GEMM and element-wise streams, the utilization target, unpack ordering, resets in mid-traffic and after drain, DMA errors, the register map and the format conversions.
   * - dv/tests/top/test_datamove.py
     - mxu_top in mxu_tb_top
     - DMA round trips of random 2-D shapes and strides with random stalls on every AXI channel, the burst split of every request (INCR, 32-byte beats, at most 16 beats, 4 KiB splits, WSTRB and WLAST) checked by a monitor at the ports, exactly 16 bursts outstanding per direction with responses held, loads and stores in flight together, errors on concurrent loads and stores up to a log overflow, and pack outcomes at the format edges (NaN, infinity, FP16 exponent 31, a BF16 slot with a nonzero low half) against ml-dtypes.
   * - dv/tests/top/test_corners.py
     - mxu_top in mxu_tb_top
     - Numeric corners through the whole engine, every accumulator slot compared bit for bit with the model: ties in lane, combiner and Dst alignment, BF16 sums one ulp off the correctly rounded sum (ELWADD and MATMUL), lane exponents at 0 and wrapped past 512, FP16 results at exponent 31 and clamped, read back at distances 1 to 4 and from the RAM, changes of pass count and of slot format between two accumulations at distances 1 to 5, an infinity, a flush and an INT32 saturation read at distance 1, pack reads held while math rewrites the same block, one instruction per cycle into one block with no hazard stall, and a random stream of small commands that takes every Dst distance from 0 to 4. Each stream is replayed datum by datum with mxu_arith_scalar, which must agree with the model and must show that the stream reaches its corners, and the probes of mxu_tb_top must show the intended Dst distances.

Testbench probes
----------------

mxu_tb_top brings three internal signals of mxu_top out as output ports, so that top-level tests can observe forwarding and the accumulator's read-port sharing without reaching into the hierarchy. Each is sampled on the rising clock edge like any other output.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Port
     - Width
     - Meaning
   * - probe_dst_valid
     - 1
     - The instruction in stage A of the math pipeline (seven cycles after its issue) uses a Dst operand, that is, it is not the cleared first contribution to its block.
   * - probe_dst_dist
     - 3
     - Source of that Dst operand: 0 for the accumulator RAM, or the distance d (1 to 4) in issue cycles to the older instruction into the same block whose result is forwarded. Distance 1 is the combiner's own stage A result, 2 the result in the write stage, 3 and 4 the results written one and two cycles earlier. It is 0 whenever probe_dst_valid is 0.
   * - probe_pack_hold
     - 1
     - A pack read request is presented and not granted in this cycle. mxu_acc holds it when math reads the same half in that cycle (any block), or when math writes the very block that pack requests (the same-row hold of DR17). The request stays presented and is granted in a later cycle.

Formal proofs
-------------

``make formal`` runs formal/run.sh, which runs every .sby file in formal/ with ``sby -f`` and fails unless every task of every file ends in PASS. FAIL, ERROR, UNKNOWN and a time-out are failures. A prove task uses k-induction with the stated depth, so a pass holds for every trace length. Each cover task reaches the situations that its properties are written for, which shows that the assumptions do not exclude them. The times below are wall-clock times of ``make formal`` on a shared machine.

.. list-table::
   :header-rows: 1
   :widths: 18 30 22 30

   * - Job
     - Property
     - Size
     - Method and result
   * - formal/sem.sby
     - No semaphore post is lost or counted twice, and every value stays within 0..max (table below).
     - mxu_cmd (ROWS = 1) with its eight semaphores and five engines. The pool and the push checker are cut, so the decode registers are free inputs.
     - k-induction, depth 6 (the step closes at 1): PASS, 51 s. Cover, depth 6: 32 of 32 reached, 34 s.
   * - formal/srcrf.sby
     - An operand bank is never written while math owns it.
     - mxu_srcrf, ROWS = 1, two banks
     - k-induction, depth 3: PASS, 136 s. Cover, depth 8: 2 of 2 reached, 112 s.
   * - formal/seq_hazard.sby
     - Math never reads a stale accumulator block while a newer value is in flight. Every Dst operand is the newest earlier write to its block, taken from the RAM or from the right forwarding distance, forwarding never crosses a change of accumulator format, no RAM row is read in the cycle in which it is written, and a hazard stall only holds a Dst read behind a newest write of another format.
     - mxu_seq (ROWS = 1, two operand banks seen through the bank handshake) with the shipped forwarding selection (mxu_fwd_sel) and the math pipeline's control stages. Data are replaced by write tags, and one freely chosen block is watched.
     - k-induction, depth 2: PASS, 35 s. Cover, depth 20: 9 of 9 reached, 241 s.

In the forwarding proof the commands, the bank handshake and the completion handshake are free inputs, so every instruction stream that mxu_seq can issue is covered. Each write into the watched block carries the number of writes to that block before it, and the RAM model returns these tags with the read latency of mxu_acc. Because the watched block is any block, the result holds for every block. The cover task reaches a Dst read from the RAM and from each of the distances 1 to 4, an issue after a format-change wait, a clear issued over a write of another format, and a read at distance 1 behind a clear. The concurrent assertions array_dst_newest, array_read_not_stale and array_self_same_format state the same property in mxu_math_array for every top-level test.

In the semaphore proof the engines and the host are free inputs. The only assumptions are their protocols: an engine holds a completion and its payload until it is accepted, and the host leaves at least one idle cycle after each request. The properties are immediate assertions in formal/mxu_sem_fv.sv, checked every cycle after reset.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Property
     - Concurrent assertion in the RTL
   * - A completion with a post is accepted exactly when its post is granted, and an ungranted post is still presented in the next cycle.
     - cmd_no_lost_post (mxu_cmd), sem_post_gnt_has_req (mxu_sem)
   * - The value after a cycle is the value at its start, or the value written by the host, plus granted posts minus granted waits.
     - none
   * - The value never leaves 0..max.
     - sem_value_in_range, sem_next_in_range
   * - Waits granted on a semaphore never exceed its value at the start of the cycle, and none is granted on a semaphore that the host writes in that cycle.
     - sem_no_wait_on_write only (the bound on the count has none)
   * - Posts granted never exceed the room below max, and a post or wait is refused only when the room or the value is used up.
     - none
   * - Grants follow the fixed priority DMA, unpack A, unpack B, math, pack.
     - none
   * - Every host request is answered once, a write with value above max is refused, and a host post is refused only when the engine posts of its cycle filled the room.
     - sem_answer_once (at most one answer)
   * - After reset every value is 0 and every max is 15.
     - none
   * - A start needs a valid decode register, a ready engine and CTRL.run, and the semaphore-wait flag is raised exactly for a requested wait that is not granted.
     - cmd_start_rule, cmd_start_needs_run, cmd_sem_wait_no_start (flag and start never together)

Coverage
--------

Coverage is measured on the same testbenches. With ``MXU_COVERAGE=1`` the runner builds each model apart (folder name ending in -coverage) with ``--coverage-line --coverage-user`` and without toggle coverage, and each run writes build/coverage/<build>-<test module>[-<test cases>].dat. dv/coverage_report.py then merges the runs with ``verilator_coverage --write``, writes annotated sources with ``verilator_coverage --annotate`` into build/coverage/annotated, and prints the figures per RTL unit (a folder under rtl/) and for the whole RTL. It also writes summary.txt, uncovered.txt and excluded.txt into build/coverage. Both scripts place build/ at MXU_BUILD_DIR when it is set.

::

   MXU_COVERAGE=1 pytest dv/tests
   python dv/coverage_report.py

The lanes and combiners (rtl/math) are not instrumented in these builds, because Verilator would compile each of their 384 instances apart. Their figures come from one earlier instrumented run of the math array testbench (91.3% line, 96.1% branch), and the report lists their files as not measured.

The figures count coverage points. A point is one source location, and it counts as hit when any instance in any run reached it.

* Line coverage is the share of points hit among every point of Verilator's line coverage, that is every block and every branch arm.
* Branch coverage is the share of branch arms hit. These are the points that Verilator files as branch: both arms of an if outside an else-if chain, and both arms of a conditional operator. Case items and the arms of an else-if chain are filed as blocks, so they count in line coverage only.
* The report also gives the blocks alone, which is the figure that ``verilator_coverage --report summary`` calls line.
* Cover properties (``MXU_COVER``) are counted apart and do not enter these figures.

The report fails below 90% line or 90% branch coverage for the whole RTL. It also fails when a file of the shipped file list (rtl/mxu.f) with procedural code has no point in any run, because the total is then incomplete, and when an exclusion no longer matches any point of a measured file.

Exclusions are kept in dv/coverage_exclusions.txt, one a line: a path glob from the repository root, optionally followed by ``:line``, ``:first-last`` or ``:/regex/`` on the source line, then the reason. An entry without a reason is rejected. The file holds no exclusion at present.

CI run time
-----------

``.ci/run`` installs the system packages and the Python environment and runs ``make ci``. Its five stages do not depend on one another, so make runs them side by side, and each appends its wall-clock and processor seconds to build/ci-times.txt. The coverage report follows once all five have passed. The targets are ten minutes for lint, tests and elab and thirty minutes for the whole of ``.ci/run`` on the 8-core machine. A machine with 2 cores must finish well inside 120 minutes, because a run past that never lands.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - What keeps it short
   * - lint
     - The format check and Verilator and slang at ROWS = 8 and 2 are five make targets that run in parallel.
   * - elab
     - One Yosys run reads the full design at ROWS = 8. It needs about 5 GB of memory.
   * - formal
     - The three SymbiYosys jobs, one after another (see above).
   * - tests
     - Every testbench runs in a pytest process of its own with coverage on, so the model builds overlap. The tests of one Verilator configuration share its build.
   * - mutants
     - Each mutant needs a Verilator build of its own. Three jobs each keep one copy of the tree, so ccache recompiles only the objects that the fault changes, and the top-level rows use the ROWS = 2 build (:doc:`mutants`).

The times below were taken on the shared 8-core machine while other builds and layout runs kept its load average between 50 and 70, so the wall-clock figures are rough and only the processor seconds carry over to another machine. The 8-core and 2-core columns are measured after the landings are merged, on a quiet machine, with this command (``taskset -c 0,1`` in front of ``.ci/run`` for the 2-core run)::

   rm -rf build && /usr/bin/time -f "ci %e s wall" .ci/run > ci.log 2>&1; tail -n 1 ci.log; cat build/ci-times.txt

.. list-table::
   :header-rows: 1
   :widths: 14 38 24 24

   * - Stage
     - Shared machine, wall (processor)
     - 8 cores, wall
     - 2 cores, wall
   * - lint
     - 516 s (126 s), and 795 s (132 s) with the five steps one after another
     - not measured yet
     - not measured yet
   * - elab
     - 603 s (159 s)
     - not measured yet
     - not measured yet
   * - formal
     - 1009 s (184 s)
     - not measured yet
     - not measured yet
   * - tests
     - not measured as a whole
     - not measured yet
     - not measured yet
   * - mutants
     - not measured as a whole
     - not measured yet
     - not measured yet
   * - .ci/run
     - not measured
     - not measured yet
     - not measured yet

The tests and mutants stages were not run whole on the shared machine, because the whole test suite was not to be run there. Their parts were. The three top-level tests that the mutants use took 838 s (648 s) with the ROWS = 2 build of the top testbench included, and each test ran for 2 to 14 s of that. With the build in place a top-level mutant took 100 to 220 s. The unit rows took 1318 s on two jobs and the top-level rows 2314 s on three jobs, with the drawn tests and before the jobs kept to the builds they had made.

Results
-------

The unit testbenches and the model tests were run with the assertions on, and the unit testbenches also with coverage. Every test passed.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Testbench
     - Result
   * - dv/tests/unit/model
     - 163 tests passed (no RTL, so no coverage)
   * - dv/tests/unit/cmd
     - 10 tests passed
   * - dv/tests/unit/spad
     - 9 tests passed (random traffic at three seeds)
   * - dv/tests/unit/math
     - 10 tests passed (five in the ROWS = 8 set, and the error bound as a reset check and four shards)
   * - dv/tests/top
     - not run

Coverage of these runs, per RTL unit:

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Unit
     - Line
     - Branch
     - Blocks alone
   * - cmd
     - 99.32% (145/146)
     - 98.75% (79/80)
     - 100.00% (66/66)
   * - common
     - 92.31% (12/13)
     - 90.00% (9/10)
     - 100.00% (3/3)
   * - math
     - 91.30% (252/276)
     - 96.05% (146/152)
     - 85.48% (106/124)
   * - spad
     - 96.05% (73/76)
     - 96.88% (31/32)
     - 95.45% (42/44)
   * - measured files
     - 94.32% (482/511)
     - 96.72% (265/274)
     - 91.56% (217/237)

All four cover properties in these units were hit. Nineteen files of the shipped file list were not measured (the acc, csr, dma, pack, seq, srcrf and unpack units and mxu_rst_sync), so the figure for the whole RTL does not exist yet and the report exits with a failure.

Not run
-------

The top-level testbench (dv/tests/top) was not run, with or without coverage, so the whole-RTL coverage target has not been measured. The mutant flow ran each of its tests once on the unmodified design before the mutants, top-level tests included, without coverage (Mutation testing chapter).
