Known issues
============

Each entry is a missed target, a feature that is not enabled, a failing test kept in the suite, or a weakness found by review or by a probe. Failing tests stay in the suite and are marked as expected failures with a pointer to this page, so that CI reports them without failing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason and state
   * - Stage A at the margin
     - In the engine timing after synthesis (``make synth``), the accumulate loop of stage A in every combiner has 345.6 ps of setup slack at WC, 2,104 ps of logic, so its 13 endpoints are 4.4 ps under the 350 ps margin kept for wires. The layout of ``mxu_combine`` alone passes with 49.7 ps of setup slack at WC with wires and with 500 ps allowed for the Dst ports (``make pnr-mxu_combine``), but the Dst path through the wires of the math array has not been timed after layout. A leading-one predictor beside the adder is not built. The Physical design chapter gives the figures under Engine timing and Layout results.
   * - Reset recovery is not timed in the engine
     - syn/mxu.sdc declares a false path from rst_ni only in a build that holds the reset synchronizer (mxu_top). The synthesis report does not time recovery and removal, because the reset tree is not buffered before placement. A unit layout keeps OpenSTA's recovery and removal checks on the synchronized reset it receives on rst_ni. The check at every register of the engine needs a layout of mxu_top, which is not run.
   * - CI run time
     - On this release's final state, ``.ci/run`` on the 8-core machine (clean clone, empty HOME, nothing else running) passed in 885 s, inside the thirty-minute aim, with lint (97 s), elab (170 s), tests (544 s) and formal (569 s) inside the ten-minute aim and mutants (870 s) past it. The same state has not been run on two cores. A run pinned to two cores of an earlier state of this release, before the numerics rule, control rule, race, command flow and random pack tests were added, passed in 3,308 s, well inside the 120-minute limit. The Verification chapter gives the stages.
   * - Negative strides
     - DMA strides are unsigned, so a 2-D transfer always walks upwards.
   * - Mutant runs
     - Every mutant row is settled: 24 are killed, M007, M012, M017 and M021 are proved equivalent, and M013 and M018 are waived, which is the limit of two. ``make mutants`` proves the four equivalent rows again with register cuts, which took 8 minutes on three jobs of the loaded shared machine.
   * - Unit layouts not finished
     - Of the fifteen builds of ``make pnr``, nine have passed sign-off, so the target fails. The packer's three parts have none. The first layouts of ``mxu_pack_ctrl_r2`` and ``mxu_pack_wq`` were stopped for memory, in detailed routing and in placement, and ``mxu_pack_ring_r2`` has not been started. The wires between the parts are timed only by ``make synth``, without wire models. ``mxu_unpack_r2_w1_b2``, ``mxu_srcrf_r2_a1_e4`` and ``mxu_spad_b2_d256`` routed globally with no overflow at their latest attempts, but none finished detailed routing. Their detailed routers reached 9.4 GB to 15.8 GB before they were stopped for memory or time, and these three are recorded as misses. Each needs the build machine without another detailed router of that size. The Physical design chapter gives every attempt with its best figures under Layout results.
   * - Layouts older than their unit's RTL
     - One signed-off layout, that of ``mxu_dma``, was made on RTL before this release's changes to the unit. The unit now keeps its scratchpad turn on the load or store path until that path's beat is granted, and the turn follows a beat that is presented alone and still waits when the other path arrives. The current RTL passes its reset check and gate-level GEMM (``make gls-mxu_dma``, ``make gls-unit-dma``), and no layout of it has finished. On this release's earlier RTL the build routed globally with 763.7 ps of estimated setup slack at WC, and its detailed routing was stopped for memory and, at a second start, for time. ``mxu_cmd_r2`` has passed on the current RTL, and ``mxu_seq_r2``, ``mxu_csr_r2`` and ``mxu_acc_r2`` on this release's RTL. The Physical design chapter gives the attempts under Layout results.
   * - FP8 unpack beside its scale granules
     - An unpacker reads a row's E8M0 scale granule in the same cycle as the row and does not schedule it apart, so a scale granule in the bank of a row read with it costs a cycle. The Interface chapter states this as part of the bank rule. With a row stride of 0x210 and scale_addr 0x4000, E4M3 unpacks at 32 bytes per cycle instead of 64 (test_fp8_unpack_rate of dv/tests/top/test_spad_fairness.py).
   * - Wide enables not yet placed at full size
     - The issue signal of mxu_seq, the packer's ``pipe_en`` and the scratchpad grant each reach thousands of registers at ROWS = 8, and no layout build holds these fan-outs at full size. Each unit's synthesis times its own share, and only the engine timing of ``make synth`` holds the whole paths, without wires. Registered copies of the enables per group of registers, or a registered grant at a cycle of scratchpad latency for every requester, would cut them and were not built. The ready path of mxu_cmd into its free-list head no longer exists, because the refill decision is taken from registered state, and since ROWS does not change that logic, ``make pnr-mxu_cmd_r2`` times the remaining ready paths at full size and passes with 85.7 ps of setup slack at WC. The Physical design chapter lists the fan-outs and their figures under Engine timing.
   * - Review findings left open
     - A review of mxu_spad, mxu_srcrf, mxu_acc, mxu_seq and mxu_top found no functional fault there, and these weaknesses are left. Several assertions hold by construction and check nothing beyond the logic they sit beside: ``spad_read_returned_once``, ``spad_gnt_needs_valid`` and ``spad_conflict_matches`` of the scratchpad, the one-hot, request and work-conserving checks of ``mxu_spad_arb``, the copy checks and ``acc_one_reader_per_half`` of ``mxu_acc``, ``seq_perf_partition``, ``seq_read_ready``, ``seq_release_on_issue`` and ``seq_done_busy`` of ``mxu_seq``, and ``srcrf_read_tile_range`` at four A tiles. The partition of PERF[1] into issue, bank, hazard and empty cycles is therefore not compared with an independent count. Abbreviated names remain in the scratchpad ports (``up_*``, ``pk_*``), ``mxu_spad_rdret``, the arbiter's ``prio_*`` and the element-wise flags (``elw``), and mxu_top writes the operand read select widths as literals. The assertions of mxu_top are disabled by the raw ``rst_ni`` instead of the synchronized reset, which is harmless because every unit is held in reset in those two cycles. ``perf_o.issue`` of mxu_seq feeds a 32-bit counter adder of mxu_csr combinationally, and ``make synth`` gives the worst path from mxu_seq into mxu_csr 1,296.0 ps of slack.
