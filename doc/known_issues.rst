Known issues
============

Each entry is a missed target, a feature that is not enabled, a failing test kept in the suite, or a weakness found by review or by a probe. Failing tests stay in the suite and are marked as expected failures with a pointer to this page, so that CI reports them without failing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason and state
   * - Stage A at the margin
     - In the engine timing after synthesis (``make synth``) of release 1.0, the accumulate loop of stage A in every combiner had 345.6 ps of setup slack at WC, 4.4 ps under the 350 ps margin kept for wires. With stochastic rounding, ``make synth-unit UNIT=mxu_combine`` gives 401.4 ps over 41 levels, but the same RTL with one record field in another order gives 173.6 ps, so the figure follows the synthesis's mapping more than the logic and is no dependable margin. The layout of ``mxu_combine`` alone passes with 44.8 ps of setup slack at WC with wires and with 500 ps allowed for the Dst ports (``make pnr-mxu_combine``, 49.7 ps in release 1.0), but the Dst path through the wires of the math array has not been timed after layout. A leading-one predictor beside the adder is not built.
   * - Layouts not repeated on the current RTL
     - Stochastic rounding and the review changes changed the netlists of ``mxu_seq_r2``, ``mxu_cmd_r2``, ``mxu_acc_r2``, ``mxu_pack_ctrl_r2`` and ``mxu_pack_wq``, and the copies of the packer's pipeline enable those of ``mxu_pack_ctrl_r2`` and ``mxu_pack_wq`` again. On the current RTL ``make pnr-mxu_seq_r2`` passes, and ``make gls-mxu_seq_r2`` and ``make gls-mxu_cmd_r2`` pass, as do ``make gls-unit-<unit>`` for csr, cmd, seq, math_array, lanes, acc, unpack and pack. ``make pnr-mxu_cmd_r2`` routed with no DRC violation and 39.6 ps of WC setup slack and failed sign-off with -8.2 ps of hold slack at BC (TNS -70.4 ps), from a seed bit of ``push_cmd_i`` through an input buffer into the write data of a pool macro. Its build now keeps 30 ps of hold margin in the repair and has not been laid out again. ``mxu_acc_r2``, ``mxu_pack_ctrl_r2`` and ``mxu_pack_wq`` were not laid out on the current RTL, and neither were ``make gls-mxu_acc_r2``, ``make gls-mxu_pack_ctrl_r2`` and ``make gls-mxu_pack_wq`` run. Until these pass, stochastic rounding is not claimed as release 1.1. The detailed routers of ``mxu_cmd_r2`` and ``mxu_acc_r2`` take one to three hours alone, and each needs the machine without another large router.
   * - Paths under the wire margin in the engine timing
     - ``make synth`` on the current RTL meets the clock register to register with 250.3 ps of setup slack at WC, but 336 endpoints are under the 350 ps margin kept for wires (none in release 1.0, whose worst path had 368.8 ps). 64 are the first stage registers of the packer's conversion lanes, from the output format register of ``mxu_pack_ctrl`` through one buffer that drives 384 loads, 22 levels, and 272 are the Dst path into the combiners (316.3 ps). Copies of the lane controls per group of lanes, as the pipeline enable now has, would cut the first, and were not built. Before the enable copies the packer failed the clock by 204.3 ps at 2,416 endpoints, from the write queue's tail flag through the pipeline enable, which is fixed.
   * - Reset recovery is not timed in the engine
     - syn/mxu.sdc declares a false path from rst_ni only in a build that holds the reset synchronizer (mxu_top). The synthesis report does not time recovery and removal, because the reset tree is not buffered before placement. A unit layout keeps OpenSTA's recovery and removal checks on the synchronized reset it receives on rst_ni. The check at every register of the engine needs a layout of mxu_top, which is not run.
   * - CI run time
     - On the current RTL, ``.ci/run`` on the 8-core machine (clean clone, empty HOME, nothing else running) passed in 1,295 s, inside the thirty-minute aim, with lint (120 s) and elab (166 s) inside the ten-minute aim and formal (799 s), tests (815 s) and mutants (1,282 s) past it. Its stages took 9,964 s of processor time without the solvers of formal, so a run on two cores would take at least 83 minutes, inside the 120-minute limit with less room than before. The same state has not been run on two cores. A run pinned to two cores of an earlier state of this release, before the numerics rule, control rule, race, command flow, random pack and specification tests were added, passed in 3,308 s, well inside the 120-minute limit. The Verification chapter gives the stages.
   * - Negative strides
     - DMA strides are unsigned, so a 2-D transfer always walks upwards.
   * - Wires between layout parts
     - Every build of ``make pnr`` passes sign-off, but the packer and the scratchpad are laid out by parts and the math array by its lanes, combiners and one row of the Dst select, so the wires between the parts are timed only by ``make synth``, without wire models. No layout of the whole engine is run.
   * - FP8 unpack beside its scale granules
     - An unpacker reads a row's E8M0 scale granule in the same cycle as the row and does not schedule it apart, so a scale granule in the bank of a row read with it costs a cycle. The Interface chapter states this as part of the bank rule. With a row stride of 0x210 and scale_addr 0x4000, E4M3 unpacks at 32 bytes per cycle instead of 64 (test_fp8_unpack_rate of dv/tests/top/test_spad_fairness.py).
   * - Wide enables not yet placed at full size
     - The issue signal of mxu_seq, the scratchpad grant (into the packer, the DMA and the unpackers), the pop of an unpacker's beat buffer, the write-stage valid of the Dst select and the bank and write selects of the operand file each reach thousands of registers at ROWS = 8, and no layout build holds these fan-outs at full size. Each unit's synthesis times its own share, and only the engine timing of ``make synth`` holds the whole paths, without wires. Registered copies of the enables per group of registers, or a registered grant at a cycle of scratchpad latency for every requester, would cut them and were not built. The ready path of mxu_cmd into its free-list head no longer exists, because the refill decision is taken from registered state, and since ROWS does not change that logic, ``make pnr-mxu_cmd_r2`` times the remaining ready paths at full size and passes with 85.7 ps of setup slack at WC. The Physical design chapter lists the fan-outs and their figures under Engine timing.
   * - Stochastic rounding checks left open
     - A review of the stochastic rounding RTL found no functional fault and left these weaknesses. No cover point requires a forward at distance 1 between a nearest and a stochastic instruction into one block, in either direction, although test_sr_accumulate alternates the modes into one block. No cover point requires a reseeding MATH instruction held by a bank or hazard wait, or a reseeding or stochastic pack beat held in the first stage while the pipeline holds. The packer checks that a reseed rides only on a data beat and that stochastic rounding never reaches an integer output, but it does not count the reseeds of a job. The 32 seed bits of each row of the math array load on the row's read-stage valid with the load flag, about 330 loads of one enable at ROWS = 8, where a load gated by the flag would cut the fan-out. The reseed flags of the math array's combiner registers and of the packer's first stage are not reset, and every reader qualifies them with a reset valid.
   * - Review findings left open
     - A review of every unit and new tests of the specification found one functional fault, a command that waits on the post of a failing DMA command starting while halt_on_error is set, which is fixed and tested (test_halt_before_waiter). The overflow and flush counts of the math array and the performance events of mxu_seq are registered before mxu_csr. These weaknesses are left. The semaphore proof leaves out cmd_decode_held and cmd_push_answered, because it cuts out the pool and the push checker, and the sequencer's proof leaves out the checks of mxu_fwd_sel, which use operators that its front end does not read, so only simulation checks them. The port-rule assertions of mxu_srcrf hold in its proof by the harness's assumptions. The read check of mxu_acc (acc_pack_rd_data) still starts its record of written blocks afresh at every reset. Kept from power-up, the record took in a write from the random state of a clock edge that Verilator gives the design at time 0, before the first reset (the Results of the Verification chapter give the case), so such a record must start at the end of the first reset. The testbench compares every accumulator block that its dumps read, across resets. Known-value checks (``MXU_ASSERT_KNOWN``) cannot fail under Verilator, which is two-state, and are empty in the proofs.
