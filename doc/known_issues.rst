Known issues
============

Each entry is a missed target, a feature that is not enabled, a failing test kept in the suite, or a weakness found by review or by a probe. Failing tests stay in the suite and are marked as expected failures with a pointer to this page, so that CI reports them without failing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason and state
   * - Stage A at the margin
     - In the engine timing after synthesis (``make synth``), the accumulate loop of stage A in every combiner has 346 ps of setup slack at the slow corner, 2,104 ps of logic, which is 4.4 ps past the 2.1 ns aim (13 endpoints under the 350 ps margin kept for wires). The Dst path from the math array's select registers through ``dst_i`` to the same registers has 369 ps. The layout of ``mxu_combine`` alone (``make pnr-mxu_combine``) passes with 49.7 ps of setup slack at WC, on the stage A loop, with wires and with 500 ps allowed for the Dst ports. The Dst path through the wires of the math array has not been timed after layout. A leading-one predictor beside the adder is not built.
   * - Reset recovery is not timed in the engine
     - syn/mxu.sdc declares a false path from rst_ni only in a build that holds the reset synchronizer (mxu_top). The synthesis report does not time recovery and removal, because the reset tree is not buffered before placement. A unit layout keeps OpenSTA's recovery and removal checks on the synchronized reset it receives on rst_ni. The check at every register of the engine needs a layout of mxu_top, which is not run.
   * - CI run time
     - On this release's final state, ``.ci/run`` on the 8-core machine (clean clone, empty HOME, nothing else running) passed in 885 s, inside the thirty-minute aim, with lint (97 s), elab (170 s), tests (544 s) and formal (569 s) inside the ten-minute aim and mutants (870 s) past it. The same state has not been run on two cores. A run pinned to two cores of an earlier state of this release, before the numerics rule, control rule, race, command flow and random pack tests were added, passed in 3,308 s, well inside the 120-minute limit. The Verification chapter gives the stages.
   * - Negative strides
     - DMA strides are unsigned, so a 2-D transfer always walks upwards.
   * - Mutant runs
     - Every mutant row is settled: 24 are killed, M007, M012, M017 and M021 are proved equivalent, and M013 and M018 are waived, which is the limit of two. ``make mutants`` proves the four equivalent rows again with register cuts, which took 8 minutes on three jobs of the loaded shared machine.
   * - Unit layouts not finished
     - Of the fifteen builds of ``make pnr``, nine have passed sign-off: ``mxu_cmd_r2`` on the current RTL, ``mxu_csr_r2``, ``mxu_seq_r2`` and ``mxu_acc_r2`` on this release's RTL, ``mxu_dma`` on earlier RTL (see below), ``mxu_lane``, ``mxu_combine``, ``mxu_pack_conv`` and ``mxu_fwd_sel_row``. The packer is laid out by parts, ``mxu_pack_ctrl_r2``, ``mxu_pack_ring_r2`` and ``mxu_pack_wq``, each under 40,000 cells at ROWS = 2, beside one of its lanes (``mxu_pack_conv``), and the wires between the parts are timed only by ``make synth``, without wire models. The first layout of ``mxu_pack_ctrl_r2`` routed globally with no overflow (+53.4 ps estimated WC setup) and its detailed routing was stopped for memory at 4.4 GB. ``mxu_pack_wq`` was stopped in placement for memory, and ``mxu_pack_ring_r2`` has not been started. ``mxu_unpack_r2_w1_b2`` stopped in detailed routing twice, once killed for memory at 11.8 GB and once for time after 26 minutes in its first iteration (9,641 violations left, +591.2 ps WC setup after global routing). Its global route and cut-down routing runs show no floorplan fault, and its detailed routing needs about 13 GB. ``mxu_spad_b2_d256`` failed in global routing at the first attempt, was stopped for time before detailed routing at the second, and at the third, on the current RTL, its detailed router reached 15.8 GB 30% into its first iteration (3,324 violations, +91.1 ps WC setup after global routing) and was stopped for memory. ``mxu_srcrf_r2_a1_e4`` routed globally with no overflow at both attempts (+691.1 ps WC setup after global routing at the second), and both detailed routers were stopped for memory, at 9.4 GB after 6.5 minutes and after 10 minutes. After two attempts each, ``mxu_unpack_r2_w1_b2``, ``mxu_spad_b2_d256`` and ``mxu_srcrf_r2_a1_e4`` are recorded as misses with these figures. Their detailed routers need 10 GB to more than 16 GB each, so each needs the 23 GB build machine alone for one to three hours. The figures are in the Physical design chapter.
   * - Layouts older than their unit's RTL
     - One signed-off layout, that of ``mxu_dma``, was made on RTL that has changed since. The unit now keeps its scratchpad turn on the load or store path until that path's beat is granted, and the turn follows a beat that is presented alone and still waits when the other path arrives. Its current RTL has been synthesized and passes its reset check and gate-level GEMM (``make gls-mxu_dma``, ``make gls-unit-dma``). On earlier RTL of this release the build passed global routing with 763.7 ps of estimated setup slack at WC, and its detailed routing was stopped for memory and, at a second start, for time. It was not started on the current RTL, because its detailed routing needs about 10 GB for two hours or more. ``mxu_cmd_r2`` has passed on the current RTL, and ``mxu_seq_r2``, ``mxu_csr_r2`` and ``mxu_acc_r2`` on this release's RTL.
   * - FP8 unpack beside its scale granules
     - An unpacker reads a row's E8M0 scale granule in the same cycle as the row and does not schedule it apart, so a scale granule in the bank of a row read with it costs a cycle. The Interface chapter states this as part of the bank rule. With a row stride of 0x210 and scale_addr 0x4000, E4M3 unpacks at 32 bytes per cycle instead of 64 (test_fp8_unpack_rate of dv/tests/top/test_spad_fairness.py).
   * - Wide enables not yet placed at full size
     - Two paths found by reading the RTL have enough logic after synthesis but a fan-out that only a layout at ROWS = 8 would time. The issue signal of mxu_seq, combinational from its hazard lookup and the bank-ready check (about 1.16 ns of logic before wires), enables 9,728 read registers of mxu_srcrf, whose tile and block selects drive 9,728 and 4,864 loads from the loop registers. The packer's ``pipe_en`` enables its pipeline and all 64 lanes, about 12,000 registers, with 466 ps of slack before placement. No layout build holds these fan-outs at ROWS = 8. Registered copies of the enables per group of registers would cut them and were not built. The scratchpad grant is a third such path. It is combinational from a requester's registers through the bank arbiters of mxu_spad and back into the requester, where in mxu_pack it decides the pop of the write queue, whose head and tail select about 4,850 register bits, and in mxu_dma the stage pops and the turn between loads and stores. Each unit's synthesis times its own share against 750 ps port delays, and only the linked engine timing of ``make synth`` holds the whole path, without wires. Registering the grant would cut it, at a cycle of scratchpad latency for every requester, and was not built. The path from an engine's ready through the wait grant, start and refill arbiter of mxu_cmd to the free-list head, which was 47.5 ps inside the 350 ps wire margin, no longer exists, because the refill decision is now taken from registered state (``make synth-unit-path``, see the Physical design chapter). An engine's start still enables the 768 bits of its list's decode register and two stages, and the worst path from ``eng_cmd_ready_i`` to a register of mxu_cmd has 578.3 ps of slack before wires at ROWS = 8. ROWS does not change that logic, so the layout of ``mxu_cmd_r2`` times it at full size, and it passes with 85.7 ps of setup slack at WC (``make pnr-mxu_cmd_r2``).
   * - Review findings left open
     - A review of mxu_spad, mxu_srcrf, mxu_acc, mxu_seq and mxu_top found no functional fault there, and these weaknesses are left. Several assertions hold by construction and check nothing beyond the logic they sit beside: ``spad_read_returned_once``, ``spad_gnt_needs_valid`` and ``spad_conflict_matches`` of the scratchpad, the one-hot, request and work-conserving checks of ``mxu_spad_arb``, the copy checks and ``acc_one_reader_per_half`` of ``mxu_acc``, ``seq_perf_partition``, ``seq_read_ready``, ``seq_release_on_issue`` and ``seq_done_busy`` of ``mxu_seq``, and ``srcrf_read_tile_range`` at four A tiles. The partition of PERF[1] into issue, bank, hazard and empty cycles is therefore not compared with an independent count. Abbreviated names remain in the scratchpad ports (``up_*``, ``pk_*``), ``mxu_spad_rdret``, the arbiter's ``prio_*`` and the element-wise flags (``elw``), and mxu_top writes the operand read select widths as literals. The assertions of mxu_top are disabled by the raw ``rst_ni`` instead of the synchronized reset, which is harmless because every unit is held in reset in those two cycles. ``perf_o.issue`` of mxu_seq feeds a 32-bit counter adder of mxu_csr combinationally, and ``make synth`` gives the worst path from mxu_seq into mxu_csr 1,296.0 ps of slack.
