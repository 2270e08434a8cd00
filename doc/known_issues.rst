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
     - On this release's final state, ``.ci/run`` on the 8-core machine (clean clone, empty HOME, nothing else running) passed in 641 s, inside the thirty-minute aim, with lint (58 s), elab (95 s), tests (421 s) and formal (418 s) inside the ten-minute aim and mutants (631 s) past it. The same state has not been run on two cores. A run pinned to two cores of an earlier state of this release, before the numerics rule, control rule, race, command flow, random pack and specification tests were added, passed in 3,308 s, well inside the 120-minute limit. The Verification chapter gives the stages.
   * - Negative strides
     - DMA strides are unsigned, so a 2-D transfer always walks upwards.
   * - Mutant runs
     - Every mutant row is settled: 24 are killed, M007, M012, M017 and M021 are proved equivalent, and M013 and M018 are waived, which is the limit of two. ``make mutants`` and ``make ci`` prove the four equivalent rows again with register cuts, 26 s on one job.
   * - Layouts of mxu_csr and mxu_cmd on earlier RTL
     - The layout builds ``mxu_csr_r2`` and ``mxu_cmd_r2``, their gate-level reset checks and the engine timing of ``make synth`` were run before the math events were registered in mxu_csr and the host semaphore operation became one bit, so the Physical design chapter gives their figures for the earlier RTL. On the current RTL, ``make synth-unit UNIT=mxu_csr UNIT_PARAMS='ROWS 2'`` gives 9,875 cells (1,302.3 um²), against 9,772 cells (1,285.7 um²) for the earlier RTL in the same flow, with 1,771.9 ps of setup slack at WC from register to register and 900.3 ps from an input, and ``make gls-unit-csr`` passes.
   * - Wires between layout parts
     - Every build of ``make pnr`` passes sign-off, but the packer and the scratchpad are laid out by parts and the math array by its lanes, combiners and one row of the Dst select, so the wires between the parts are timed only by ``make synth``, without wire models. No layout of the whole engine is run.
   * - FP8 unpack beside its scale granules
     - An unpacker reads a row's E8M0 scale granule in the same cycle as the row and does not schedule it apart, so a scale granule in the bank of a row read with it costs a cycle. The Interface chapter states this as part of the bank rule. With a row stride of 0x210 and scale_addr 0x4000, E4M3 unpacks at 32 bytes per cycle instead of 64 (test_fp8_unpack_rate of dv/tests/top/test_spad_fairness.py).
   * - Wide enables not yet placed at full size
     - The issue signal of mxu_seq, the packer's ``pipe_en``, the scratchpad grant (into the packer, the DMA and the unpackers), the pop of an unpacker's beat buffer, the write-stage valid of the Dst select and the bank and write selects of the operand file each reach thousands of registers at ROWS = 8, and no layout build holds these fan-outs at full size. Each unit's synthesis times its own share, and only the engine timing of ``make synth`` holds the whole paths, without wires. Registered copies of the enables per group of registers, or a registered grant at a cycle of scratchpad latency for every requester, would cut them and were not built. The ready path of mxu_cmd into its free-list head no longer exists, because the refill decision is taken from registered state, and since ROWS does not change that logic, ``make pnr-mxu_cmd_r2`` times the remaining ready paths at full size and passes with 85.7 ps of setup slack at WC. The Physical design chapter lists the fan-outs and their figures under Engine timing.
   * - Review findings left open
     - A review of every unit and new tests of the specification found one functional fault, a command that waits on the post of a failing DMA command starting while halt_on_error is set, which is fixed and tested (test_halt_before_waiter). The overflow and flush counts of the math array and the performance events of mxu_seq are registered before mxu_csr. These weaknesses are left. The semaphore proof leaves out cmd_decode_held and cmd_push_answered, because it cuts out the pool and the push checker, and the sequencer's proof leaves out the checks of mxu_fwd_sel, which use operators that its front end does not read, so only simulation checks them. The port-rule assertions of mxu_srcrf hold in its proof by the harness's assumptions. The read check of mxu_acc (acc_pack_rd_data) still starts its record of written blocks afresh at every reset. Kept from power-up, the record took in a write from the random state of a clock edge that Verilator gives the design at time 0, before the first reset (the Results of the Verification chapter give the case), so such a record must start at the end of the first reset. The testbench compares every accumulator block that its dumps read, across resets. Known-value checks (``MXU_ASSERT_KNOWN``) cannot fail under Verilator, which is two-state, and are empty in the proofs.
