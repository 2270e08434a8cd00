Physical design
===============

The block is implemented with the stock OpenROAD flow scripts on the ASAP7 kit. Every build, from the synthesis of the full engine to the unit layouts, reads the same flow settings (``syn/config.mk``) and the same constraints (``syn/mxu.sdc``). The targets are defined in ``syn/flow.mk`` and write everything under the build folder (``build/`` by default).

Flow
----

.. csv-table::
   :header: Target, Result
   :widths: 30 70
   :delim: |

   ``make synth`` | The full engine (``mxu_top``, ROWS = 8) synthesized unit by unit, linked and timed at both corners, summarized in ``build/syn/summary.txt``. ``make synth-timing`` times the existing netlists again.
   ``make synth-unit UNIT=<module>`` | One module synthesized alone with the parameters in ``UNIT_PARAMS`` and timed with the same report, in ``build/syn-unit``.
   ``make synth-unit-path UNIT=<module>`` | The worst WC setup path and its depth from each point in ``PATH_FROM`` (ports or pins) to those in ``PATH_TO``, on the netlist that ``make synth-unit`` left for the same ``UNIT`` and ``UNIT_PARAMS``.
   ``make synth-math`` | ``mxu_lane`` and ``mxu_combine`` synthesized alone and timed, as a quick check of the math pipeline stages.
   ``make pnr``, ``make pnr-<build>`` | Every layout build in turn, or one. Each build leaves ``build/pnr/<build>.summary`` and fails unless the sign-off rule holds.
   ``make gls`` | The reset check of every layout build's synthesized netlist in Icarus, and the top-level GEMM at ROWS = 2 in Verilator with each unit's netlist in place of its RTL. ``make gls-<build>``, ``make gls-units`` and ``make gls-unit-<unit>`` run one part.

Timing is checked for setup and hold at two corners, WC (slow process, the SS libraries) and BC (fast process, the FF libraries). Synthesis maps to the RVT cells. The SystemVerilog front end is slang, and adders are left to the flow's own mapping (no ABC adder map). The repairs aim at 20 ps of setup slack and 10 ps of hold slack, because the extracted parasitics of the routed design come out worse than the estimates the repairs work from.

Constraints
-----------

.. csv-table::
   :header: Constraint, Value, Reason
   :widths: 28 18 54
   :delim: |

   Clock ``core_clock`` on ``clk_i`` | 2,500 ps | 400 MHz target.
   Clock uncertainty, setup | 50 ps | Jitter and the skew left after clock tree synthesis.
   Clock uncertainty, hold | 10 ps | Hold compares one edge with itself, so jitter cancels, and the skew of the propagated tree is timed directly. A 50 ps hold margin asked for a delay buffer on almost every register input.
   Input delay, every input but ``clk_i`` | max 750 ps, min 20 ps | The surrounding logic registers its side, so it takes 30% of the period at the slow corner and a small hold share.
   Output delay, every output | max 750 ps, min 20 ps | As for inputs.
   Input delay, ``dst_i`` and ``dst_fwd_i`` of ``mxu_combine`` | max 500 ps, min 20 ps | These ports come from the Dst select of ``mxu_fwd_sel``, ``dst_i`` through one and-or level from a register and ``dst_fwd_i`` straight from a register. ``make synth`` times the whole path in the engine, and only a layout of ``mxu_combine`` alone uses this budget.
   Output delay, ``dst_o`` and ``self_o`` of ``mxu_fwd_sel`` | max 1,950 ps, min 20 ps | What the combiner keeps of the period after its 500 ps, less the setup uncertainty, which the path takes once. The select must deliver these outputs within the combiner's 500 ps, and the two layouts together check the path.
   Input delay, ``ram_data_i`` and ``wr_data_i`` of ``mxu_fwd_sel`` | max 250 ps, min 20 ps | Driven straight from the read data register of ``mxu_acc`` and the combiner's result register, so the outside share is a clock-to-output delay and a wire. The and-or level to ``dst_o`` keeps the other 250 ps of the combiner's 500 ps.
   ``ring_sel_o`` of ``mxu_pack_ctrl``, ``ring_sel_i`` of ``mxu_pack_ring`` | max output 1,325 ps, max input 1,125 ps | The select comes from registers of the control through its pair flag, the command record multiplexer and a compare, about 730 ps after synthesis, and the ring decodes it into the selects of 2,048 slot multiplexers in about 440 ps. The control takes 45% of the period.
   ``pipe_en_o`` of ``mxu_pack_wq``, ``pipe_en_i`` of ``mxu_pack_ctrl`` and ``mxu_pack_ring`` | max output 2,200 ps, max input 250 ps | Copies of the write queue's tail flag, one register each, so the queue takes 10% of the period. The control takes one copy for its beat generator and one for its first stage, the ring one, and each group of eight lanes one for ``en_i``, whose layout keeps its 750 ps input delay.
   ``stage_o`` and ``stage_valid_o`` of ``mxu_pack_ctrl``, ``stage_i`` and ``stage_valid_i`` of ``mxu_pack_wq`` | max output 2,200 ps, max input 250 ps | Driven straight from the control's first stage registers, so the control takes 10% of the period.
   ``last_done_o`` of ``mxu_pack_wq``, ``last_done_i`` of ``mxu_pack_ctrl`` | max output 950 ps, max input 1,500 ps | The completion flag follows the scratchpad grant, which arrives at 750 ps, through the pop of the queue's head, and the control only counts it. The queue takes 60% of the period.
   ``lane_valid_o``, ``slot_fmt_o``, ``out_fmt_o``, ``relu_o``, ``scale_o``, ``stochastic_o`` and ``reseed_o`` of ``mxu_pack_ctrl``, ``slot_o`` of ``mxu_pack_ring`` | max output 1,700 ps | The lane's layout (``mxu_pack_conv``) keeps the default 750 ps input delay, so the lane takes the rest of the period less the setup uncertainty.
   ``result_i`` and ``lane_sat_i`` of ``mxu_pack_wq`` | max input 1,700 ps | The lane's layout keeps the default 750 ps output delay, so the lane takes the rest of the period less the setup uncertainty.
   ``slot_gnt_o`` of ``mxu_spad_access``, ``slot_gnt_i`` of ``mxu_spad_return`` | max output 750 ps, max input 1,700 ps | The grants also leave ``mxu_spad`` for the requesters, which keep 30% of the period, and a read return only gates them into its first register, so the access part takes the rest less the setup uncertainty.
   ``bank_rdata_o`` of ``mxu_spad_access``, ``bank_rdata_i`` of ``mxu_spad_return`` | max output 1,450 ps, max input 1,000 ps | The read data leave a macro 218 ps after the clock and, at full depth, pass the select of four macros and the buffers to 34 slot registers, so the access part takes 40%. The read returns keep the rest for their bank select, 32 inputs wide at full size.
   Port delay reference | clock pin of one flip-flop of the build | Neighbouring registers sit on the same clock tree, so port delays count from the clock as it arrives at a register. The tree's insertion delay would otherwise appear as a hold violation on every input. A virtual clock was rejected, because after clock tree synthesis it keeps one source latency for both corners, while the insertion delay at BC is about two thirds of that at WC (``make pnr-mxu_acc_r2``).
   False path from ``rst_ni`` | ``mxu_top`` only | The block reset is asynchronous and released through the reset synchronizer. A unit laid out alone receives the synchronized reset on ``rst_ni``, which its layout times as recovery and removal.

No other timing exception is used.

Each port between two parts of the packer or of the scratchpad has the driving part's share as the input delay of the part it drives, and the rest of the period less the 50 ps setup uncertainty as the output delay of the driving part. The two shares of such a port add up to 2,450 ps, so the two layouts together cover the path. The pipeline enable into the lanes is the one exception, at 1,950 ps, because the lane's layout assumes 750 ps where the queue takes 250 ps. The wires between the parts are timed only by ``make synth``, which links the engine without wire models.

Synthesis
---------

``make synth`` synthesizes every unit that ``mxu_top`` instantiates once, alone, with the parameters that ``mxu_top`` gives it at ROWS = 8, because one synthesis of the whole engine needs more memory than the build machine leaves beside the layouts. A module that a unit repeats (the lane, the combiner and the two conversions) is a black box there and is synthesized once, because the front end gives every instance a module of its own. OpenSTA times the linked netlist, setup at WC and hold at BC. The 384 lanes and combiners would add about 3.4 million cells, more than the timer fits in memory beside the layouts, so ``make synth-timing`` links them as Liberty timing models extracted from their netlists (``syn/timing_model.tcl``), one per corner. A model holds the setup and hold time of each input, the clock-to-output delay of each output as a table of its load and the capacitance of each input, so every instance is timed with the loads of the array as built. The paths inside a lane or a combiner are the same in every instance and are timed once on its own netlist in the same run. A model's setup and hold do not follow the arriving transition, and the depth of a path into or out of a model counts only the levels outside it. Cell counts and areas include the lanes and combiners in full. The flow flattens modules below 1,000 gate equivalents, and a build with black boxes keeps every module, because the flow has no size figure for a black box.

The timing is taken before placement, with ideal clocks and no wires. The aim is 2.1 ns of logic between registers, which leaves 400 ps for wires and clock skew. The 50 ps clock uncertainty is already in the slack, so an endpoint with less than 350 ps of setup slack counts as under margin. Hold before clock tree synthesis is for information only, between -13 and -80 ps in every unit, on inputs with the 20 ps hold share and on macro pins. Recovery and removal are not timed after synthesis, because the reset tree is not buffered before placement. A unit layout times them on the synchronized reset it receives on ``rst_ni``, and no layout of ``mxu_top`` is run.

.. csv-table:: Units synthesized alone at the parameters of ROWS = 8, WC setup slack with the SDC's port delays, no wires
   :header: Unit, Cells, Register to register, Input to register, Register to output, Worst path
   :widths: 16 10 12 12 12 38
   :delim: |

   ``mxu_csr`` | 9,561 | 1,762 ps | 816 ps | 1,582 ps | ``paddr_i`` to the DMA error log write pointer, 19 levels
   ``mxu_cmd`` | 28,644 | 414 ps | 371 ps | 640 ps | ``sem_req_i`` through the wait grant to ``eng_cmd_start_o`` (input to output, 321 ps, 16 levels)
   ``mxu_dma`` | 40,878 | 1,395 ps | 1,293 ps | 1,088 ps | ``cmd_i`` to ``cmd_ready_o`` (input to output, 866 ps, 3 levels)
   ``mxu_spad`` | 381,761 | 1,698 ps | 850 ps | 1,083 ps | address of a requester through the bank arbiters to its grant (input to output, 275 ps), 14 levels
   ``mxu_seq`` | 4,445 | 1,344 ps | 1,172 ps | 1,009 ps | ``srf_rd_ready_i`` to ``srf_release_o`` (input to output, 820 ps)
   ``mxu_acc`` | 49,179 | 2,052 ps | 1,433 ps | 1,601 ps | ``math_rd_i`` to ``pack_rd_gnt_o`` (input to output, 757 ps), 5 levels
   ``mxu_lane`` | 9,000 | 983 ps | 534 ps | 1,601 ps | ``opnd_fmt_i`` to the L1 products, 26 levels
   ``mxu_combine`` | 8,799 | 340 ps | -157 ps | 1,601 ps | ``dst_i`` through the Dst alignment and the stage A adder to the accumulate register, 42 levels. Stage A from its own register back to it arrives at 2,091 ps.
   ``mxu_pack_conv`` | 6,834 | 1,099 ps | 283 ps | 772 ps | ``slot_i`` to the first conversion register, 32 levels
   ``mxu_unpack_conv`` | 6,639 | 2,173 ps | 976 ps | 1,599 ps | ``raw_i`` to the event register, 14 levels
   ``mxu_srcrf`` | 437,626 | 1,872 ps | 1,227 ps | 1,360 ps | ``a_wr_i`` through the write decode to the A operand flops, 11 levels
   ``mxu_unpack`` | 211,235 | 786 ps | 1,034 ps | 1,154 ps | read pointer of the beat buffer through the head multiplexer and the conversion to the operand row register, 28 levels
   ``mxu_pack`` | 600,375 | 466 ps | 1,125 ps | 1,044 ps | tail valid flag of the write queue through the pipeline hold to the first pipeline register, 13 levels

The figures come from ``make synth-unit`` (``mxu_cmd`` at ROWS = 8, ``mxu_dma``, ``mxu_seq``, ``mxu_acc``, ``mxu_spad``, ``mxu_srcrf`` and the two conversions) and from the report of ``make synth`` (the other units). ``mxu_unpack`` and ``mxu_pack`` were synthesized with their conversion module as a black box (``SYNTH_BLACKBOXES``) and timed linked with its netlist, and their counts include the conversions. Inside the engine an input is driven by a register of another unit rather than 750 ps of outside logic, so input-to-register slack gains up to about 650 ps there. The command unit's path from the host semaphore request, for example, has about 1.75 ns of logic from a register of ``mxu_csr``.

Stochastic rounding changed five of these units. On the current RTL ``make synth-unit`` gives these figures, each with the release's earlier RTL in the same flow in parentheses where it was run:

.. csv-table:: Units changed by stochastic rounding and the review changes, ``make synth-unit``, WC setup slack, no wires
   :header: Unit, Cells, Register to register, Input to register, Register to output
   :widths: 28 18 18 18 18
   :delim: |

   ``mxu_combine`` | 11,645 (8,841) | 401.4 ps (345.6 ps) | 40.2 ps (92.8 ps) | 1,600.6 ps
   ``mxu_pack_conv`` | 7,525 (6,826) | 1,087.4 ps (1,133.0 ps) | 415.5 ps (407.9 ps) | 833.7 ps (850.6 ps)
   ``mxu_seq``, ROWS = 2 | 5,478 | 1,358.2 ps | 1,184.7 ps | 1,022.9 ps
   ``mxu_cmd``, ROWS = 2 | 28,630 | 441.1 ps | 370.5 ps | 640.3 ps
   ``mxu_csr``, ROWS = 2 | 9,875 (9,772) | 1,771.9 ps | 900.3 ps | 1,522.9 ps

In ``mxu_combine`` the stage A loop went from 44 to 41 levels, and its worst path through R (a random bit through the 16-bit carries and the round decision) has 514.3 ps. The input-to-register figure is that of ``dst_i`` with its 500 ps input delay. The stage A figure depends on the synthesis's mapping more than on the logic. The same RTL with the random field moved to the end of the stage A record gives 173.6 ps, so 401.4 ps is one result of the mapping and not a dependable margin.

The ``mxu_cmd`` row is of the current RTL (Command unit below). The ``mxu_unpack`` row predates the address generator as a module of its own (``mxu_unpack_addr``), which synthesis keeps apart with the same registers. Without the conversions, the synthesis step of ``make -f syn/flow.mk synth-unit UNIT=mxu_unpack`` with ``SYNTH_BLACKBOXES=mxu_unpack_conv SYNTH_MINIMUM_KEEP_SIZE=`` gives 102,880 cells before the split and 104,928 after it at ROWS = 2, with 14,309 registers in both.

The ``mxu_pack`` row predates two changes. A block is now read from the accumulator port in the cycle it lands, which adds a path from the read valid register through the select of 2,048 slot multiplexers to the first pipeline register, and the write queue is the module ``mxu_pack_wq`` with its write flag reset. ``make synth-unit UNIT=mxu_pack UNIT_PARAMS='ROWS 2' SYNTH_BLACKBOXES=mxu_pack_conv SYNTH_MINIMUM_KEEP_SIZE=`` gave 76,727 cells without the lanes before the changes and 83,977 after them. Its timing step, run by hand with the netlist of ``make synth-unit UNIT=mxu_pack_conv`` added to ``MXU_NETLISTS``, links 520,777 cells, with 533 ps of register-to-register slack at WC (slot format register into the first register of a lane, 28 levels), at least 1,068 ps from every input and 17 ps of hold slack at BC. At ROWS = 8 the same steps give 151,233 cells outside the lanes and 612,078 in all, 533.1 ps register to register, 1,225.1 ps between registers of the unit's own logic and 17.1 ps of hold slack.

Command unit
~~~~~~~~~~~~

Each command list of ``mxu_cmd`` reads its next command while fewer than three of its commands are held in its decode register and stages or are in flight, whatever its engine does in that cycle, and a spare stage per list (256 bits) takes a read that lands while the engine stalls. An engine's ready therefore no longer reaches the refill arbiter, the list heads, the links or the free list. The table compares the RTL before and after this registered refill decision, from ``make synth-unit UNIT=mxu_cmd`` with ``UNIT_PARAMS='ROWS 8'`` and ``UNIT_PARAMS='ROWS 2'`` and from ``make synth-unit-path`` with ``PATH_FROM='eng_cmd_ready_i*'`` and ``PATH_TO='u_pool/free_head_q*/D'`` (free list head) or ``PATH_TO='u_pool/*/D u_sem/*/D'`` (every register). ROWS reaches only the push check, so both sizes agree except where a row names a size.

.. csv-table:: ``mxu_cmd`` before and after the registered refill decision, WC setup slack without wires
   :header: Figure, Before, After
   :widths: 28 36 36
   :delim: |

   Cells, ROWS = 8 and ROWS = 2 | 21,253 and 21,243 (4,658.5 um² at ROWS = 8) | 28,644 and 28,622 (5,655.0 um² at ROWS = 8)
   ``eng_cmd_ready_i`` to the free list head | 302.5 ps to 325.2 ps, 29 to 31 levels (DMA, unpackers, math), 629.2 ps (pack) | no path
   ``eng_cmd_ready_i`` to any register, ROWS = 8 | 138.0 ps, 33 levels, to a list head | 578.3 ps, 27 levels, to the pool's free count
   Register to register, ROWS = 8 | 441.5 ps, 32 levels | 413.5 ps, 36 levels
   Register to register, ROWS = 2 | 440.2 ps, 32 levels | 580.8 ps, 36 levels
   Input to register | 70.6 ps, 35 levels, ``sem_req_i`` to a list head, 456 of 3,705 endpoints under the margin | 370.5 ps, 30 levels, ``sem_req_i`` to the pool's free count, none of 4,482 endpoints under the margin
   Input to output | 321.9 ps, 5 of 90 endpoints under the margin | 321.3 ps, 16 levels, ``sem_req_i`` through the wait grant to ``eng_cmd_start_o``, 4 of 90 endpoints under the margin

After the change the worst register-to-register path runs from the held counts through the room outputs and the push to the links at both sizes. The spare stages add 1,280 register bits and their multiplexers, 7,391 cells and 996.5 um² at ROWS = 8. The earlier second command RAM, a copy that only refills math's decode register, took ``make synth-unit UNIT=mxu_cmd UNIT_PARAMS='ROWS 2'`` from 19,734 cells and 4 macros (482.0 ps register to register, 14.7 ps input to register) to 21,243 cells and 8 macros (440.2 ps and 70.6 ps). Hold at BC is -40.0 ps at the macros' write data before clock tree synthesis, at every size.

Engine timing
~~~~~~~~~~~~~

``make synth`` was run on the current RTL from a clean build folder with two jobs (``SYN_JOBS=2``) in 14 min 29 s, and its largest step, the engine timing, peaked at 9.0 GB. The linked engine has 5,271,046 cells.

.. csv-table:: Engine timing after synthesis (``make synth``), WC setup, lanes and combiners as timing models
   :header: Path group, WNS, TNS, "Endpoints failing, under margin, timed"
   :widths: 34 14 12 40
   :delim: |

   Register to register | 368.8 ps | 0 | 0, 0, 301,509
   Input to register | 801.6 ps | 0 | 0, 0, 3,256
   Register to output | 1,488.0 ps | 0 | 0, 0, 425
   Inside one lane, register to register | 982.9 ps | 0 | 0, 0, 608
   Inside one combiner, register to register | 345.6 ps | 0 | 0, 13, 323

The table and the text below are of release 1.0's RTL. ``make synth`` on the RTL with stochastic rounding, before the enable copies, linked 5,675,942 cells and failed register to register at WC by 204.3 ps (TNS -51,453.4 ps, 2,416 endpoints), every failing path from the tail flag of ``mxu_pack_wq``, whose one register drove 323 loads with 1,624 ps of delay, through the beat generator of ``mxu_pack_ctrl`` into its first stage registers. The write queue now gives each group of pipeline registers its own copy of the flag (the control's beat generator, its first stage, the ring, each group of eight lanes and the queue itself). ``make synth`` on the current RTL, from a clean build folder with two jobs (``SYN_JOBS=2``), partly beside the layout of ``mxu_csr_r2``, in 16 min 19 s with a peak of 9.2 GB, links 5,675,799 cells (``mxu_math_array`` 3,852,657, ``mxu_pack`` 657,076) and meets the clock register to register with 250.3 ps of slack at WC (0 of 308,656 endpoints failing, 336 under the 350 ps margin). The worst path runs from the output format register of ``mxu_pack_ctrl`` through one buffer that drives 384 loads (753 ps) into the first stage of every conversion lane, 22 levels, with 64 endpoints under the margin. The Dst path of ``mxu_math_array`` has 316.3 ps (3 levels outside the combiner model, 272 endpoints under the margin), stage A inside each combiner 401.4 ps, inputs 906.8 ps and outputs 1,488.0 ps. Hold at BC is as below. Known issues lists the paths under the margin.

Every register-to-register path meets the clock with the 350 ps wire margin except 13 endpoints inside each combiner, the accumulate loop of stage A, with 345.6 ps of slack over 44 levels, which is 2,104 ps of logic and 4.4 ps under the margin. The worst path outside the combiners runs from the Dst select registers of the math array through the combiners' ``dst_i`` to their accumulate registers (368.8 ps, 3 levels outside the combiner model). Hold at BC before clock tree synthesis is -2.5 ps (TNS -43,111 ps) on an address pin of a scratchpad macro, 38.0 ps inside a lane and 20.8 ps inside a combiner. The path from an engine's ready through the command unit's refill arbiter to its free list, 483 ps from ``mxu_dma`` in the run before, no longer exists.

.. csv-table:: Worst setup slack at WC between units in the engine timing (``make synth``), the ten worst pairs and four more
   :header: Start unit to end unit, Slack, Levels
   :widths: 60 20 20
   :delim: |

   ``mxu_math_array`` to ``mxu_math_array`` | 368.8 ps | 3
   ``mxu_cmd`` to ``mxu_cmd`` | 411.0 ps | 33
   ``mxu_pack`` to ``mxu_pack`` | 532.1 ps | 28
   ``mxu_pack`` to ``mxu_unpack`` | 591.9 ps | 39
   ``mxu_unpack`` to ``mxu_unpack`` | 592.4 ps | 35
   top-level inputs to ``mxu_csr`` | 801.6 ps | 18
   ``mxu_dma`` to ``mxu_cmd`` | 1,000.9 ps | 29
   ``mxu_unpack`` to ``mxu_pack`` | 1,023.3 ps | 31
   ``mxu_unpack`` to ``mxu_csr`` | 1,040.2 ps | 25
   ``mxu_unpack`` to ``mxu_dma`` | 1,127.1 ps | 27
   ``mxu_srcrf`` to ``mxu_math_array`` | 1,195.6 ps | 1
   ``mxu_seq`` to ``mxu_math_array`` | 1,534.2 ps | 17
   ``mxu_math_array`` to ``mxu_acc`` | 1,821.1 ps | 10
   ``mxu_math_array`` to ``mxu_csr`` | 1,909.6 ps | 10

The overflow and flush counts of ``mxu_math_array`` leave the array through a register, because their adder trees span every row and fed the 33-bit saturating adders of ``mxu_csr`` directly (830.3 ps over 30 levels before the register, 1,909.6 ps after it). The scratchpad grant reaches the unpackers through the arbiters of the request crossbar, and its worst path starts at a request of ``mxu_pack`` (591.9 ps, 39 levels). The worst input path runs from ``paddr_i`` through the register decode of ``mxu_csr`` to the write pointer of its DMA error log (801.6 ps, 18 levels, against 882.8 ps in the run before the run bit followed a halt in its own cycle).

The first complete link (``make synth-timing MXU_PARTIAL=1``, without ``mxu_pack`` and ``mxu_srcrf``, 4,175,534 cells) missed the clock by up to 2,528 ps on the fanouts of single math array registers on unbuffered nets, the accumulator write request into the macro enables of ``mxu_acc`` (-2,528 ps) and the hazard counters of ``mxu_seq`` (-747 ps), and the phase register into all 256 lanes (-500 ps). The math array now presents each accumulator request a cycle early, and ``mxu_acc`` registers it with a copy of the enable and address registers for each RAM row, so that a register drives 8 macros, while ``mxu_seq`` registers its own copy. In ``make synth-unit UNIT=mxu_acc`` the input-to-register slack of ``math_rd_i`` went from -568 ps (704 endpoints failing) to 1,433 ps. The Dst select has one selector per output row with its select registers decided a cycle before stage A and copied for every slot, so the select into each combiner is one AO222 level driven by a register with 32 loads (247 ps of arrival at ``dst_i`` instead of 353 ps, timed with OpenSTA on the math array's netlist with black-box lanes and combiners). With the combiner's 1.84 ns from ``dst_i`` to its accumulate register, the Dst path has about 2.09 ns of logic, within the 2.1 ns aim. The lane and combiner controls have a copy per row, and no control unit needed a change.

Some enables reach more registers at ROWS = 8 than any layout build holds, so only the engine timing of ``make synth`` sees their whole paths, without wires. Registered copies of the enables per group of registers, or a registered scratchpad grant at a cycle of latency for every requester, would cut them and were not built.

.. csv-table:: Enables with a fan-out that no layout holds at ROWS = 8
   :header: Enable, Loads in the RTL at ROWS = 8, Timed by
   :widths: 26 40 34
   :delim: |

   issue signal of ``mxu_seq``, combinational from its hazard lookup and the bank-ready check | 9,728 read registers of ``mxu_srcrf``, whose tile and block selects drive 9,728 and 4,864 loads from the loop registers | each unit's share against the SDC's port delays (``make synth-unit``)
   ``pipe_en`` of the packer, a copy per group of registers since stochastic rounding | its pipeline and all 64 lanes with their generators | 250.3 ps register to register in the engine timing (``make synth``), whose worst path is now another
   scratchpad grant, combinational from a requester through the bank arbiters of ``mxu_spad`` back into it | in ``mxu_pack`` the pop of the write queue, whose head and tail select about 4,850 register bits, and in ``mxu_dma`` the stage pops and the turn between loads and stores | each unit's share against 750 ps port delays (``make synth-unit``)
   scratchpad grant into an unpacker | the beat take of ``mxu_unpacker``, which enables its request address, the write of the beat record into its buffer and the load of a whole job into its address generator | 591.9 ps from ``mxu_pack`` into ``mxu_unpack`` in the engine timing (``make synth``), across the request crossbar
   pop of an unpacker's beat buffer, combinational from ``srf_free_i`` of ``mxu_srcrf`` | 2,432 conversion register enables per unpacker, of which ``mxu_unpack_r2_w1_b2`` holds 304 | each unit's share against the SDC's port delays (``make synth-unit``)
   write-stage valid of the Dst select, one register shared by every row | the load enables of ``written_q`` in ``mxu_fwd_sel``, 4,096 registers, of which ``mxu_fwd_sel_row`` holds 512 | ``make synth`` without wires
   read bank select ``rd_bank_q`` and write selects of ``mxu_srcrf`` | about 9,700 read multiplexer bits and 2,000 element write enables, about a twentieth of which ``mxu_srcrf_r2_a1_e4`` holds | ``make synth`` without wires
   ready of an engine into ``mxu_cmd`` | the 768 bits of its list's decode register and two stages | 578.3 ps before wires at ROWS = 8 (``make synth-unit-path``). ROWS does not change that logic, and ``make pnr-mxu_cmd_r2`` passes with 85.7 ps at WC.

Memories
--------

The RAM wrappers map to the kit's macros when ``MXU_ASAP7_MACROS`` is defined, which the flow does. Simulation models of both macros, matching their LEF pins, are in ``syn/macros``.

.. csv-table::
   :header: Memory, Macro, Macros at full size
   :widths: 34 28 38
   :delim: |

   Scratchpad bank, 1024 x 128 | ``fakeram_256x128`` (1RW) | 4 per bank, 128 in all
   Accumulator half, one 32 x 512 RAM per output row | ``fakeregfile_64x64`` (1R1W) | 8 per row, ROWS x 8 per half, 128 in all
   Command pool, two copies of 64 x 256 | ``fakeregfile_64x64`` (1R1W) | 4 per copy, 8 in all

Unit layouts
------------

``make pnr`` lays the block out unit by unit with two output rows (ROWS = 2), one build per unit, through the whole flow to a routed and filled design. The lanes, the combiners, the packer's conversion lanes and the Dst select of one row of the math array are laid out once each, since every instance is the same. A unit that stays past about 40,000 cells at two rows is laid out at a reduced parameter that keeps its structure. The packer and the scratchpad are laid out in parts, each a module that its build takes whole (``mxu_pack_ctrl``, ``mxu_pack_ring``, ``mxu_pack_wq`` and one ``mxu_pack_conv``, and ``mxu_spad_access`` and two ``mxu_spad_return``), and ``mxu_pack`` and ``mxu_spad`` only connect them. The ports between the parts are timed with the shares given under Constraints.

.. csv-table:: Layout builds
   :header: Build, Unit, Parameters, Cells after synthesis
   :widths: 24 16 40 20
   :delim: |

   ``mxu_csr_r2`` | ``mxu_csr`` | ROWS = 2 | 9,708
   ``mxu_cmd_r2`` | ``mxu_cmd`` | ROWS = 2 | 28,622 (8 macros)
   ``mxu_seq_r2`` | ``mxu_seq`` | ROWS = 2 | 5,051
   ``mxu_dma`` | ``mxu_dma`` | none | 40,867
   ``mxu_acc_r2`` | ``mxu_acc`` | ROWS = 2 | 12,347 (32 macros)
   ``mxu_pack_ctrl_r2`` | ``mxu_pack_ctrl`` | ROWS = 2 | 17,503
   ``mxu_pack_ring_r2`` | ``mxu_pack_ring`` | ROWS = 2 | 37,530
   ``mxu_pack_wq`` | ``mxu_pack_wq`` | none | 23,127
   ``mxu_lane`` | ``mxu_lane`` | none | 9,000
   ``mxu_combine`` | ``mxu_combine`` | none | 8,841
   ``mxu_pack_conv`` | ``mxu_pack_conv`` | none | 6,826
   ``mxu_fwd_sel_row`` | ``mxu_fwd_sel`` | a row of 16 slots as ``data_t``, GROUPS = 16, DELAY = 3 | 5,806
   ``mxu_unpack_r2_w1_b2`` | ``mxu_unpack`` | ROWS = 2, WR_ROWS = 1, BUF_BEATS = 2 | 32,022
   ``mxu_srcrf_r2_a1_e4`` | ``mxu_srcrf`` | ROWS = 2, A_TILE_COUNT = 1, ELEMENT_W = 4 | 36,666
   ``mxu_spad_access_b2_d256`` | ``mxu_spad_access`` | BANKS = 2, ROWS_PER_BANK = 256 | 5,193 (2 macros)
   ``mxu_spad_return_b2_unpack`` | ``mxu_spad_return`` | BANKS = 2, FIRST_SLOT = 0, SLOTS = 16 | 11,653
   ``mxu_spad_return_b2_write`` | ``mxu_spad_return`` | BANKS = 2, FIRST_SLOT = 16, SLOTS = 18 | 13,206

The cells of ``mxu_dma`` are those of ``make gls-mxu_dma`` on the current RTL, those of ``mxu_unpack_r2_w1_b2`` and of the scratchpad's parts those of ``make synth-unit`` at the build's parameters.

The packer's parts are each under 40,000 cells at ROWS = 2 without a reduced parameter. ``mxu_pack_ctrl`` holds the command records, the accumulator reader, the ring occupancy, the beat generator, the INT8 scales and the first pipeline stage without its slots. ``mxu_pack_ring`` holds the block ring (4,096 bits at ROWS = 2) with its write pointer, the lane select and the first slot registers (2,048 bits). ``mxu_pack_wq`` holds the second and third pipeline stages, the packing of the lane results into granules and the scratchpad write queue. In one piece (``mxu_pack_r2``) the unit has 513,487 cells at ROWS = 2, 430,070 of them in the 64 conversion lanes, which do not depend on ROWS (``make gls-synth-mxu_pack_r2`` on the RTL before the split), and it was never laid out.

.. csv-table:: Parts of ``mxu_pack`` at ROWS = 2 (``make synth-unit UNIT=<part> UNIT_PARAMS='ROWS 2'``, no parameter for ``mxu_pack_wq``), WC setup slack, no wires
   :header: Part, Cells, Area (um²), Ports, Register to register, Input to register, Register to output, Worst path
   :widths: 16 9 10 8 10 10 10 27
   :delim: |

   ``mxu_pack_ctrl`` | 17,503 | 2,401.3 | 4,042 | 1,202.4 ps | 798.5 ps | 125.8 ps | a first stage register through one buffer to ``stage_o``. ``ring_sel_o`` has 394.0 ps, from the record pointer of the beat generator through the record multiplexer and the pair compare, 13 levels.
   ``mxu_pack_ring`` | 37,530 | 5,066.8 | 3,086 | 1,930.9 ps | 884.2 ps | 649.2 ps | ``ring_sel_i`` through the lane select to a slot register
   ``mxu_pack_wq`` | 23,127 | 3,636.8 | 4,700 | 1,723.7 ps | 516.9 ps | 139.3 ps | the tail flag to ``pipe_en_o``. ``spad_gnt_i`` reaches ``last_done_o`` with 393.8 ps, 8 levels.

The three parts have 78,160 cells together, against 83,977 for the unit without its lanes in one synthesis. The register-to-output slack of the control is under the 350 ps wire margin at 262 ports, and that of the write queue at ``pipe_en_o``, all driven straight from registers against a 10% share that already counts the wire.

The other reduced builds keep every structure of their unit at a smaller size.

* ``mxu_unpack_r2_w1_b2``. Neither the converters nor the beat buffer depend on ROWS, so at ROWS = 2 alone the unit has 196,830 cells, and 40,186 with three buffered beats. WR_ROWS is the number of operand rows an unpacker converts and writes per cycle (8 in the engine) and BUF_BEATS the depth of its beat buffer (6 in the engine). With one write row each unpacker has one converter and four granule slots, and every beat carries one row, as it does in the engine for a row stride whose rows share banks. The address generator, the bank rule, the request and grant logic, the buffer's pointers and counts, the row decode of the operand file's write ports and the completion records are kept, so every command runs, at a lower rate. The buffer needs two beats for its pointers, so no smaller size keeps every structure. The write ports follow the parameter WR_PORTS, which equals WR_ROWS unless it is set, so each unpacker of the build has one write port of 313 bits, which carries every operand row with its full index, instead of eight. The build has 3,526 ports instead of 7,908, and at the flow's 40% utilization its core edges have room for 4,252 pins two tracks apart, so it is laid out with the flow's settings. At full size the unit's netlist is unchanged (``make synth-unit UNIT=mxu_unpack`` with its conversions as black boxes, 106,849 cells, the same text apart from source attributes). ``make synth-unit`` gives 1,294.6 ps of register-to-register slack at WC and 5.7 ps of hold slack at BC without wires. With ``MXU_UNPACK_WR_ROWS=1 MXU_UNPACK_BUF_BEATS=2`` the top-level testbench builds the engine with an unpack unit of these sizes and eight write ports (WR_PORTS = 8). ``test_gemm_random`` and ``test_fp8_scaled_steps`` pass on it at ROWS = 2 on the current RTL, and ``test_formats``, ``test_unpack_a_before_b``, ``test_gemm_64_bf16``, ``test_format_pass_change`` and ``test_random_forwarding`` passed at ROWS = 8 on the RTL before the write ports followed WR_PORTS.
* ``mxu_srcrf_r2_a1_e4``. The A tiles do not depend on ROWS, and every stored bit is a flop with its hold multiplexer, so with one A tile per bank the unit still has 150,926 cells at ROWS = 2 (``make synth-unit UNIT=mxu_srcrf UNIT_PARAMS='ROWS 2 A_TILE_COUNT 1'``). Fewer B blocks alone would leave the A tile and its read register whole. ELEMENT_W stores the low 4 bits of each 19-bit operand, and the bits above read as zero. Every element, write enable, ownership flag, read multiplexer and read register is kept, each 4 bits wide, at about a fifth of the unit's width. ``make synth-unit UNIT=mxu_srcrf UNIT_PARAMS='ROWS 2 A_TILE_COUNT 1 ELEMENT_W 4'`` gives 36,666 cells with 1,266 ps of setup slack at WC, and 43,661 cells at 5-bit elements. The narrow element also shortens the select nets of the read multiplexers, so their full-width timing is the one of ``make synth``.
* The scratchpad's parts. ``mxu_spad`` flattens the requester ports into slots and connects the parts, and its one cell ties the unpackers' write flags to zero. ``mxu_spad_access`` holds the crossbar, with the bank decode, one round-robin arbiter and request multiplexer per bank and the conflict output, and the access registers and macros. ``mxu_spad_return`` holds the read returns of a range of slots, and ``mxu_spad`` has two of them, one for the 16 unpacker slots and one for the 18 pack and DMA slots, because the 34 read returns have about 25,900 cells and 4,700 ports at two banks. Every build has two banks of 256 rows. Two banks are the fewest that ``mxu_spad`` allows, and they keep the bank decode, an arbiter and multiplexer per bank and the bank select of every read return. 256 rows are one ``fakeram_256x128`` per bank, and every port keeps its full width. The bank is the low bit of the granule address and the row the 8 bits above it, and the bits above those are ignored. ``make synth-unit`` gives the access part 3,145 ports and 502.3 ps of setup slack at WC, and the two read returns 2,358 and 2,620 ports and 670.7 ps, without wires. The read return multiplexers select from 2 banks instead of 32, so the full crossbar's timing is the one of ``make synth``. In one piece, ``make synth-unit UNIT=mxu_spad UNIT_PARAMS='BANKS 2 ROWS_PER_BANK 256'`` gave 30,196 cells and two macros before the split and gives 29,735 after it, 46,563 cells at four banks and 101,505 at eight before the split. A flattened equivalence check of ``mxu_spad`` before and after the split, with the RAM as a black box, at two banks of 256 rows and at 32 banks of 1,024 rows, finds the same 214 registers at the smaller size, and ABC proves every output and register input equal.
* ``mxu_fwd_sel_row``. The select does not depend on ROWS. The flow sets only value parameters of a layout's top module, so the unit is laid out inside the wrapper ``syn/layout/mxu_fwd_sel_row.sv``, which only sets the row type. The math array's per-row copies of the lane and combiner controls, its control pipeline and the wires between its parts have no layout.

The flow's floorplan is 40% utilization with pins two tracks apart and a 2 um macro halo. The builds below change it on their lines in ``syn/flow.mk``.

.. csv-table:: Floorplan settings that differ from the flow's
   :header: Build, Settings, Reason
   :widths: 22 30 48
   :delim: |

   ``mxu_acc_r2`` | 3 um x halo, 5 um core margin, no dummy clock loads, routing layers derated by 15% without the platform's global routing script | The macro pins sit on one side edge and rows are cut 2 um around a macro, so with a 2 um halo the channels had no rows and clock leaf buffers landed across the macros. The margin is a free ring for the 3,100 ports, which overflowed the global router beside the macros. One dummy load could not be legalized. With the platform's 25% derating, 15 tracks beside one macro column stayed over capacity.
   ``mxu_pack_ctrl_r2``, ``mxu_pack_wq`` | 30% utilization, pins one track apart | 4,042 and 4,700 ports, where their dies at 40% have about 3,200 and 4,000 places two tracks apart, estimated from their cell area.
   ``mxu_srcrf_r2_a1_e4`` | 15% utilization, pins one track apart | 11,108 ports, which need about 14,000 pin places.
   ``mxu_spad_return_b2_unpack``, ``mxu_spad_return_b2_write`` | pins one track apart | 2,358 and 2,620 ports would fill about 90% of the 2,700 and 2,900 places two tracks apart at 40%.

Sign-off
~~~~~~~~

Every build is checked by ``syn/pnr_report.tcl`` on the final database with the parasitics extracted from the routed wires. A build passes when every signal net with two or more pins has wires, every driver of a net with a load has extracted parasitics, the detailed router reports no violation after its last iteration, and the setup and hold slack is not negative at WC and at BC. The dummy loads that clock tree synthesis adds drive no net, and an input port that the unit does not read drives a net without loads, so neither is counted as a driver. The script writes one line of figures to ``build/pnr/<build>.summary`` and stops with an error if a figure cannot be read, a line of OpenSTA's parasitic annotation report is not understood, WC or BC is not set up, or a corner has no timed path. ``make pnr`` fails unless every build passes. Run on the global-route database of ``mxu_seq_r2`` before detailed routing, the report failed the build on 4,365 nets without wires, and it still failed the routed ``mxu_seq_r2`` with the extracted wires of one net with a load cut out of its parasitics.

Layout results
--------------

Stochastic rounding changed the netlists of ``mxu_combine``, ``mxu_pack_conv``, ``mxu_pack_ctrl_r2``, ``mxu_pack_wq``, ``mxu_seq_r2`` and ``mxu_cmd_r2``, and the review changes that came with it those of ``mxu_csr_r2`` and ``mxu_acc_r2``. ``mxu_combine`` and ``mxu_pack_conv`` were laid out again on the current RTL and pass sign-off, with the figures in the table below. Their earlier layouts gave 8,662 cells and 49.7 ps of WC setup slack (``mxu_combine``) and 6,538 cells and 104.5 ps (``mxu_pack_conv``). The two ran side by side with three flow threads each. ``mxu_csr_r2`` was laid out again on the current RTL, in which the reserved fields of IRQ_ENABLE and ILLEGAL are assigned in every cycle, alone with four flow threads, and passes. A later rewrite of the next IRQ_ENABLE value as one selection of the whole write word leaves the synthesized netlists of ``mxu_csr_r2`` and of ``mxu_csr`` in ``make synth`` the same text once source attributes are stripped, so the layout, ``make synth`` and ``make gls-unit-csr`` were not repeated, and ``make gls-mxu_csr_r2`` passes on it. ``mxu_seq_r2`` was laid out again on the current RTL and passes (5,966 cells and 682.7 ps before). ``make pnr-mxu_cmd_r2`` on the current RTL, with four flow threads beside the layout of ``mxu_seq_r2``, routed with no DRC violation in 1 h 35 min (detailed routing 66 min at 11.3 GB, violations 7,433, 881, 534, 17, 0) and 39.6 ps of WC setup slack, and failed sign-off with -8.2 ps of hold slack at BC (TNS -70.4 ps). The worst path runs from a seed bit of ``push_cmd_i`` through one input buffer into the write data of a pool macro, 206.9 ps of arrival against the macro's 50 ps hold time and the 10 ps uncertainty, a path that the flow's 10 ps repair margin did not hold after routing. The build now keeps 30 ps of hold margin in the repair, as ``mxu_spad_access_b2_d256`` does, and has not been laid out again. The layouts of ``mxu_cmd_r2``, ``mxu_acc_r2``, ``mxu_pack_ctrl_r2`` and ``mxu_pack_wq`` are not yet repeated on the current RTL, so their rows below are those of the earlier RTL, which the Known issues chapter lists.

``mxu_csr_r2``, ``mxu_cmd_r2``, ``mxu_dma``, ``mxu_unpack_r2_w1_b2``, ``mxu_srcrf_r2_a1_e4``, the packer's three parts and the scratchpad's parts were laid out on the current RTL, apart from later changes to comments and checks. ``mxu_seq_r2``, ``mxu_acc_r2``, ``mxu_lane``, ``mxu_combine``, ``mxu_pack_conv`` and ``mxu_fwd_sel_row`` passed on earlier RTL of this release, whose sources changed since only by renames, package constants of the same values and assertions. The netlists that were compared across those changes are named under Gate-level results. The last attempt at ``mxu_spad_b2_d256`` (the scratchpad in one piece) ran on the RTL before this release's renames.

.. csv-table:: Sign-off figures of the passed builds (``make pnr-<build>``, ``build/pnr/<build>.summary``), slack and TNS in ps
   :header: Build, Cells, Area (um²), Die (um²), WC setup WNS / TNS, WC hold WNS / TNS, BC setup WNS / TNS, BC hold WNS / TNS, DRC, Unrouted nets
   :widths: 16 10 9 9 10 10 10 10 6 10
   :delim: |

   ``mxu_csr_r2`` | 11,194 | 1,401.8 | 3,486.0 | 412.6 / 0 | 16.5 / 0 | 793.5 / 0 | 12.2 / 0 | 0 | 0
   ``mxu_cmd_r2`` | 30,841 (8 macros) | 5,978.9 | 14,709.3 | 85.7 / 0 | 29.3 / 0 | 563.2 / 0 | 5.1 / 0 | 0 | 0
   ``mxu_dma`` | 41,230 | 5,839.8 | 14,582.7 | 798.8 / 0 | 26.2 / 0 | 880.9 / 0 | 13.5 / 0 | 0 | 0
   ``mxu_seq_r2`` | 6,556 | 879.1 | 2,202.6 | 756.7 / 0 | 23.0 / 0 | 860.6 / 0 | 11.9 / 0 | 0 | 0
   ``mxu_acc_r2`` | 22,017 (32 macros) | 9,881.8 | 26,001.2 | 529.5 / 0 | 35.0 / 0 | 746.9 / 0 | 19.9 / 0 | 0 | 0
   ``mxu_lane`` | 8,871 | 1,132.3 | 3,026.7 | 293.6 / 0 | 18.2 / 0 | 1,030.4 / 0 | 9.7 / 0 | 0 | 0
   ``mxu_combine`` | 11,697 | 1,372.2 | 3,594.4 | 44.8 / 0 | 28.5 / 0 | 1,061.7 / 0 | 13.7 / 0 | 0 | 0
   ``mxu_pack_conv`` | 7,329 | 839.4 | 2,307.6 | 169.1 / 0 | 27.7 / 0 | 997.6 / 0 | 14.7 / 0 | 0 | 0
   ``mxu_fwd_sel_row`` | 7,270 | 979.1 | 2,303.5 | 78.8 / 0 | 37.6 / 0 | 168.0 / 0 | 17.3 / 0 | 0 | 0
   ``mxu_pack_ctrl_r2`` | 19,492 | 2,631.5 | 8,366.2 | 57.8 / 0 | 27.2 / 0 | 159.3 / 0 | 13.8 / 0 | 0 | 0
   ``mxu_pack_ring_r2`` | 38,932 | 5,356.7 | 13,121.0 | 324.9 / 0 | 28.2 / 0 | 648.6 / 0 | 14.7 / 0 | 0 | 0
   ``mxu_pack_wq`` | 26,686 | 4,049.6 | 12,566.9 | 105.9 / 0 | 29.4 / 0 | 186.3 / 0 | 10.8 / 0 | 0 | 0
   ``mxu_spad_return_b2_unpack`` | 13,377 | 1,775.4 | 4,293.3 | 619.9 / 0 | 30.0 / 0 | 688.7 / 0 | 15.1 / 0 | 0 | 0
   ``mxu_spad_return_b2_write`` | 15,077 | 2,001.6 | 4,832.2 | 625.4 / 0 | 25.7 / 0 | 691.0 / 0 | 13.6 / 0 | 0 | 0
   ``mxu_spad_access_b2_d256`` | 8,259 (2 macros) | 3,723.3 | 9,085.1 | 248.6 / 0 | 79.8 / 0 | 622.3 / 0 | 17.6 / 0 | 0 | 0
   ``mxu_unpack_r2_w1_b2`` | 32,599 | 4,320.6 | 10,822.4 | 494.3 / 0 | 28.3 / 0 | 1,125.0 / 0 | 13.6 / 0 | 0 | 0
   ``mxu_srcrf_r2_a1_e4`` | 37,733 | 4,710.9 | 31,522.9 | 716.1 / 0 | 39.2 / 0 | 1,213.5 / 0 | 22.9 / 0 | 0 | 0

Cells exclude fill, tap and decap cells, and area is that of the cells and macros. The worst WC path of ``mxu_fwd_sel_row`` runs from ``wr_data_i`` through the and-or level to ``dst_o`` (78.8 ps, printed by ``make pnr-mxu_fwd_sel_row``), so the select delivers its outputs within the combiner's 500 ps, and the two layouts together cover the Dst path. The wires between the select, the combiners and ``mxu_acc`` are not laid out, and neither are those between the parts of the packer and of the scratchpad.

.. csv-table:: Run time and peak memory of the passed layouts on this release's RTL
   :header: Build, Flow threads, Wall time, Detailed routing, Violations after each iteration, Peak memory
   :widths: 22 10 12 14 26 16
   :delim: |

   ``mxu_seq_r2`` | 3 | 24 min | 15 min | 1,321, 161, 38, 0 | 2.8 GB
   ``mxu_csr_r2`` | 4 | 13 min | 8 min | 2,336, 187, 97, 0 | 4.3 GB
   ``mxu_acc_r2`` | 3 | 2 h 57 min | 2 h 20 min | 5,823, 1,053, 636, ..., 0 after the ninth | 10.9 GB
   ``mxu_cmd_r2`` | 3 | 2 h 17 min | 1 h 4 min | 7,463, 942, 573, 9, 0 | 10.8 GB
   ``mxu_dma`` | 5 | 1 h 24 min | 48 min | 9,343, 906, 392, 10, 0 | 13.7 GB
   ``mxu_pack_ctrl_r2`` | 3 | 1 h 4 min | 47 min | 3,337, 284, 93, 1, 1, 0 | 7.4 GB
   ``mxu_pack_ring_r2`` | 4 | 41 min | 26 min | 7,928, 719, 302, 1, 0 | 12.4 GB
   ``mxu_pack_wq`` | 3 | 54 min | 31 min | 5,905, 717, 297, 1, 0 | 10.5 GB
   ``mxu_spad_return_b2_unpack`` | 2 | 24 min | 17 min | 1,969, 135, 44, 4, 4, 0 | 4.5 GB
   ``mxu_spad_return_b2_write`` | 2 | 28 min | 20 min | 2,664, 212, 82, 4, 4, 0 | 6.1 GB
   ``mxu_spad_access_b2_d256`` | 7 | 25 min | 10 min | 4,899, 1,367, 1,112, 89, 5, 5, 0 | 7.8 GB
   ``mxu_unpack_r2_w1_b2`` | 3 to global routing, then 6 | 57 min | 37 min | 9,440, 1,499, 964, 19, 1, 0 | 11.8 GB
   ``mxu_srcrf_r2_a1_e4`` | 5 to global routing, then 6 | 49 min | 22 min | 7,068, 758, 380, 5, 0 | 17.5 GB

.. csv-table:: Clock tree and global routing of the layouts on the current RTL
   :header: Build, Hold buffers in clock tree synthesis, Routing resources used, Overflow, Estimated WC setup slack
   :widths: 28 18 18 12 24
   :delim: |

   ``mxu_csr_r2`` | 5 | 13.03% | 0 | 373.0 ps
   ``mxu_dma`` | 38 | 13.81% | 0 | 791.1 ps
   ``mxu_pack_ctrl_r2`` | 10 | 13.47% | 0 | 53.4 ps
   ``mxu_pack_ring_r2`` | 27 | 16.21% | 0 | 293.1 ps
   ``mxu_pack_wq`` | 20 | 14.77% | 0 | 103.0 ps
   ``mxu_spad_return_b2_unpack`` | 1 | 18.77% | 0 | 612.9 ps
   ``mxu_spad_return_b2_write`` | 1 | 19.70% | 0 | 619.2 ps
   ``mxu_spad_access_b2_d256``, first layout | 69 | 26.89% | 0 | 237.9 ps
   ``mxu_spad_access_b2_d256`` | 500 | 26.95% | 0 | 255.7 ps
   ``mxu_unpack_r2_w1_b2`` | 79 | 19.68% | 0 | 445.5 ps
   ``mxu_srcrf_r2_a1_e4`` | 0 | 7.95% | 0 | 691.1 ps

The wall time is that of ``make pnr-<build>``, and the peak memory is that of its largest flow step, the detailed router every time. Builds that ran side by side shared the machine's 8 cores and 23 GB. ``mxu_unpack_r2_w1_b2`` and ``mxu_srcrf_r2_a1_e4`` ran the flow's ``grt`` target side by side, with three and five threads, and each ``make pnr`` then resumed from its global route with six threads while the other build's flow was stopped, so that no other flow step ran beside either detailed router. Only lint, simulations, proofs and unit syntheses of other work ran beside them. Wall time counts the steps that ran, 16 and 22 minutes to the end of global routing, and not the time stopped. Three earlier attempts at ``mxu_unpack_r2_w1_b2``, with 7,908 ports before its write ports followed WR_PORTS, stopped in detailed routing at 12.7 GB with two threads and 11.8 GB with four, beside other routers. The two earlier attempts at ``mxu_srcrf_r2_a1_e4`` were stopped for memory beside other routers at 9.4 GB, and alone its router peaked at 17.5 GB in the second iteration. The first layout of ``mxu_spad_access_b2_d256``, with the flow's 10 ps hold repair margin and two threads, routed with no violation after eight iterations (39 min, 5.4 GB) and failed sign-off with -2.6 ps of hold slack at BC (TNS -11.6 ps), from a bank's write data register into the write data pin of its macro, 56.6 ps of delay against the macro's 50 ps hold time and the 10 ps uncertainty. Its build now keeps 30 ps of hold margin in the repair, which added 500 hold buffers instead of 69, and the second layout passed. In ``make pnr-mxu_cmd_r2`` clock tree synthesis added 375 hold buffers, global routing ended 70 minutes after the start with no overflow and 17.76% of the routing resources used, and detailed routing left 7,463, 942, 573, 9 and then no violations. An earlier RTL of the unit on this release (21,243 cells and 8 macros) was placed and routed globally, with 1,034 hold buffers, no overflow at 17.9% of the routing resources and an estimated setup slack of 21.7 ps at WC, and its detailed routing did not run. In ``make pnr-mxu_acc_r2`` the hold repair closed 1,692 failing endpoints with 3,672 buffers, 20 minutes from the start. Global routing used 23.6% of the routing resources with no overflow, and the incremental route after the repair added 3 hold buffers, 13 minutes for both. The first two iterations of detailed routing took 48 and 46 minutes, peaked at 10.0 GB and 10.9 GB and left 5,823 and 1,053 violations, the third left 636 and the ninth none.

Several settings come from layouts that failed.

* ``mxu_csr_r2`` and ``mxu_seq_r2`` first stopped in clock tree synthesis at the hold repair's buffer limit (in ``mxu_csr``, 1,406 endpoints against 1,443 register clock pins failed hold with a 50 ps uncertainty and a 30 ps repair margin). The hold uncertainty and the hold repair margin are now 10 ps each.
* ``mxu_combine`` first failed setup at WC by 156.8 ps (TNS -4,760.7 ps) from ``dst_i`` and ``dst_fwd_i`` into stage A with the general 30% input budget, while its register-to-register paths had 69.3 ps. It passed with the 20% budget of its Dst ports.
* The first sign-offs of ``mxu_seq_r2`` and ``mxu_acc_r2`` on this release's RTL failed on input port bits that the unit does not read (182 and 3). Their nets have no load and no wire to extract, and the report no longer counts such a driver.
* In the first layout of ``mxu_acc_r2`` 1,800 endpoints failed hold after clock tree synthesis, all at the write data pins of the ``fakeregfile_64x64`` macros, which the unit's input ports drive without a register. The worst was -249.4 ps at BC, and the repair stopped at the buffer limit after 4,112 buffers at -158.5 ps. The table gives the floorplans and clock tree options tried against it. An attempt without an outcome is the flow's clock tree step run alone on the placed design, 25 s to 60 s each, and a layout took about 8 minutes to the end of clock tree synthesis with three threads.

.. csv-table:: Floorplan and clock tree attempts for ``mxu_acc_r2``, before hold repair, latencies at BC, hold slack WC / BC in ps
   :header: Floorplan, Clock tree options, Macro clock latency, Register clock latency, Worst macro clock slew, Hold WNS, Outcome
   :widths: 20 20 12 12 8 12 16
   :delim: |

   40%, 2 um halo | the flow's | 222 to 511 ps | 234 to 284 ps | 601 ps | -188.3 / -249.4 | First layout, repair stopped at the buffer limit
   40%, 2 um halo | one leaf buffer per macro | 217 to 388 ps | 233 to 283 ps | 312 ps | -122.2 / -154.5 | Second attempt, not run further
   40%, 2 um halo | one leaf buffer per macro, a buffer every 20 um | 241 to 368 ps | 258 to 323 ps | 313 ps | -59.3 / -112.8 |
   40%, 2 um halo | a buffer every 20 um | 252 to 526 ps | 243 to 308 ps | 601 ps | -197.5 / -258.9 |
   40%, 2 um halo | macro clusters of one, or of 4 and 8 with a diameter | | | | | Clock tree synthesis crashed
   40%, 2 um halo, macros turned | one leaf buffer per macro | 218 to 310 ps | 241 to 290 ps | 249 ps | -25.5 / -59.1 |
   40%, 3 um x halo | the flow's | 248 to 303 ps | 256 to 290 ps | 130 ps | -18.5 / -53.1 | Layout, hold repaired, stopped in global routing
   40%, 3 um x halo | one leaf buffer per macro | 220 to 286 ps | 251 to 285 ps | 239 ps | -22.9 / -49.5 |
   40%, 3 um x halo | one leaf buffer per macro, a buffer every 30 um | 233 to 320 ps | 257 to 297 ps | 272 ps | -54.0 / -74.3 |
   30%, 3 um x halo, 5 um margin | the flow's | 222 to 480 ps | 258 to 296 ps | 552 ps | -257.5 / -248.4 | Layout, repair stopped at the buffer limit
   40%, 3 um x halo, 5 um margin | the flow's | | | | | Layout, a dummy load could not be legalized
   40%, 3 um x halo, 5 um margin | the flow's without dummy loads | 256 to 314 ps | 254 to 285 ps | 137 ps | -33.0 / -73.7 | Final layout

With a 2 um halo a clock leaf buffer landed across the macro from its clock pins, 28 um to 92 um away, and no clock tree option moved it. Turned macros left three of a block of nine 68 um from a row. A 3 um x halo leaves a strip of rows beside every pin edge, 2.2 um from every clock pin. That floorplan was stopped in global routing after 22 of 30 extra iterations with 711 congested cells, nearly all where the ports meet macros placed against the core edge, so the final floorplan adds the 5 um margin as a ring for the ports. In the final floorplan the write data still fail hold before repair at 1,668 endpoints, because they reach a macro 20 ps of input delay and an input buffer of about 20 ps after the reference register's clock, against the macro's 50 ps hold time and the 10 ps uncertainty. With the platform's 25% derating, global routing left one track of overflow in each of 15 cells beside one macro column, and the incremental route after the repair did not finish in 25 or in 51 minutes. Registering the write data in front of the macros would remove the hold buffers, but it moves the accumulator write one cycle later and changes the forwarding distances, so it is left for a later release.

The scratchpad in one piece
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. csv-table:: Attempts of ``make pnr-mxu_spad_b2_d256`` before the scratchpad was laid out by parts
   :header: Build, Attempts, Furthest step, Best global route, Detailed router peak, Stopped by
   :widths: 17 15 19 19 15 15
   :delim: |

   ``mxu_spad_b2_d256``, the scratchpad in one piece, now laid out by parts | 3 at 22% utilization, after one at 40% | detailed routing, 30% into the first iteration with 3,324 violations | no overflow, 19.95% of the derated resources used, 91.1 ps estimated WC setup (hold 11.7 ps), 36,912 cells placed, 48 hold buffers | 15.8 GB in 24 minutes | memory

The attempt of ``mxu_spad_b2_d256`` at the flow's 40% utilization stopped at pin placement. The first attempt at 22% of ``mxu_spad_b2_d256`` failed in global routing with one track of overflow on M7 (22.9% of the routing resources used, 39,568 nets), and the second, with the 15% derating, routed globally with no overflow after 14 extra iterations and was stopped for time in the repair after global routing. With three flow threads, its global routing ended 1 hour 41 minutes after the start. The detailed routers need about 10 GB or more (``mxu_dma``, ``mxu_unpack_r2_w1_b2``) and more than 16 GB (``mxu_spad_b2_d256``, ``mxu_srcrf_r2_a1_e4``), so each build needs the machine without another router of that size.

Gate-level checks
-----------------

``make gls-<build>`` checks that a unit leaves reset with its control outputs known, on the synthesized netlist (``1_2_yosys.v``) of its layout build with the macro models of ``syn/macros``. ``syn/gls/reset_tb.py`` writes the testbench from the netlist's ports, and Icarus Verilog (``-gno-specify``) runs it with the kit's RVT cell models, every input but the clock, the reset and an input listed as ``input=value`` in ``GLS_OUTPUTS`` held at zero. The access part of the scratchpad holds the first slot of each unpacker on bank 0 (``slot_valid_i=0x101``), so that its grant depends on the arbiter's pointer. The outputs checked are listed in ``GLS_OUTPUTS`` of ``syn/flow.mk``, where a name with /N stands for the valid flag of each of the port's N elements, and outputs qualified by a valid flag and not reset are data and are not checked. The check fails if every checked output is already known before reset, which would mean the registers did not start from X, or if any has an X or Z bit on one of 32 falling clock edges after a reset of four cycles.

The check of ``mxu_csr_r2`` then reads the 60 register words of ``syn/gls/csr_registers.txt``, ID to PERF[13], over APB and compares each whole, unknown bits included, with its reset value from the register map at ROWS = 2. PERF[0] counts cycles, so it must be known, above 0 and at most the number of rising clock edges since the release of reset. Its inputs hold the command unit's reset state (64 free entries, a room of 48 in every list, a maximum of 15 on every semaphore, empty lists) and AXI idle, so that POOL, QUEUE, SEM and STATUS read their reset values as well. The same testbench runs a second time on the front end's netlist, the flow's ``1_1_yosys_canonicalize.rtlil`` after ``proc``, with its ``$bwmux`` cells mapped to gates for Icarus. A register bit that the SystemVerilog front end leaves undefined is X there, whereas synthesis may give it any value. On the RTL that assigned the reserved fields of IRQ_ENABLE and ILLEGAL only in the reset branch, this second run read ILLEGAL as xx00x0x0 and IRQ_ENABLE with 23 unknown bits and failed, while the synthesized netlist read 0 in both.

``make gls-unit-<unit>`` runs the top-level GEMM with one unit's netlists in place of its RTL, and ``make gls-units`` runs it for every unit. The testbench is ``dv/tests/top/mxu_tb_top.sv`` at ROWS = 2 with ``MXU_GLS`` defined, which ties off its design probes, and the test ``syn/gls/test_gls_top.py`` loads a 16 x 32 x 32 BF16 GEMM through DMA, unpacks, multiplies and packs it to FP32, stores it through DMA and compares all of AXI memory with the reference model bit for bit, with the command stream of ``test_gemm_64_bf16``. Every netlist is synthesized at the parameters that ``mxu_top`` gives its module at ROWS = 2. A module that a unit repeats is a black box there and is synthesized once, the lanes and combiners are the netlists of their layout builds, and they stay RTL in the run of the math array. A layout build's netlist comes from ``make gls-synth-<build>`` and the others from ``make gls-part-<build>``. ``syn/gls/param_check.py`` checks in slang that every instance in the engine has exactly the parameters of its module as synthesized, and ``syn/gls/netlist.vlt`` waives Verilator's PINNOTFOUND for the parameters in ``mxu_top.sv`` and ``mxu_pack.sv``. ``syn/gls/mxu_asap7_seq.sv`` replaces the library's flip-flops, whose sequential primitives Verilator cannot run. Each netlist module is verilated once as a hierarchical block (``--hierarchical``) shared by every instance, because a flat build copies the logic per instance and took the lanes past 8 GB, and ``no_inline`` did not change that. Compiling the model at ``-O0`` cut the build of the ``csr`` run from 332 s to 209 s, because the compiler takes most of the build time and the run is about 400 cycles. A run fails after ``GLS_UNIT_TIMEOUT`` seconds (2,400 by default) or past ``GLS_UNIT_MEMORY`` KB of virtual memory (6,000,000 by default), and its compiler runs ``GLS_BUILD_JOBS`` jobs (2 by default).

Gate-level results
------------------

The runs on the earlier RTL took place before the last changes to the RTL, which moved constants into the packages, renamed local signals and changed assertions. The netlists of ``mxu_csr_r2``, ``mxu_cmd_r2``, ``mxu_seq_r2``, ``mxu_dma``, ``mxu_acc_r2``, ``mxu_lane``, ``mxu_combine``, ``mxu_pack_conv``, ``mxu_fwd_sel_row`` and ``mxu_math_array_r2`` were synthesized again after those changes and are identical to those of the runs apart from source line attributes, so the runs were not repeated. The sources of the other netlists changed only by the new package constants and were not synthesized again. Later renames leave unchanged the netlists of ``make synth-unit UNIT=mxu_dma`` and ``UNIT=mxu_combine`` (the same cells per type and connections once the names are mapped), of ``UNIT=mxu_unpack`` at the sizes of ``mxu_unpack_r2_w1_b2`` and ``mxu_unpack_r2_bb`` (apart from source line attributes and the renamed registers, across the move of its beat and walk types out of a class), and of ``UNIT=mxu_csr`` and ``UNIT=mxu_seq`` at ``UNIT_PARAMS='ROWS 2'`` (apart from source line attributes, across the package's named tag width and derived granule address width). ``mxu_cmd_r2`` and ``mxu_dma`` were checked again on the current RTL, after the registered refill decision and after the change of the DMA unit's scratchpad turn, and the packer's parts after its split. The latest renames and the checks written against the ports leave unchanged the netlists of ``make synth-unit`` for ``mxu_seq`` (5,051 cells) and ``mxu_acc`` (12,347 cells) at ``UNIT_PARAMS='ROWS 2'``, ``mxu_srcrf`` at the sizes of its layout build (36,666 cells), ``mxu_lane`` (9,000 cells), ``mxu_math_array`` at ROWS = 2 with the lanes and combiners as black boxes (14,464 cells), ``mxu_spad`` at the sizes of its former layout build before its split (30,196 cells), and ``mxu_unpack`` at full size with the conversions as black boxes (106,849 cells), in each case the same text once source attributes are stripped and renamed signals are mapped. After the layouts of this release, the checks were rewritten against the ports and for the formal proofs, and the comments were shortened. Those changes leave unchanged the netlists of ``make synth-unit`` for ``mxu_seq`` (5,051 cells), ``mxu_cmd`` (28,622 cells), ``mxu_csr`` (9,806 cells) and ``mxu_acc`` (12,347 cells) at ``UNIT_PARAMS='ROWS 2'``, ``mxu_srcrf`` at the sizes of its layout build (36,666 cells), ``mxu_spad_access`` at the sizes of its layout build (5,193 cells), ``mxu_pack_wq`` (23,127 cells), ``mxu_unpack_conv`` (6,639 cells) and ``mxu_pack_conv`` (6,826 cells, whose constants were named), each against the RTL before them, and every other changed source file is the same once comments and white space are removed. The layouts of ``mxu_csr_r2``, ``mxu_unpack_r2_w1_b2`` and ``mxu_srcrf_r2_a1_e4`` ran on RTL before those changes.

.. csv-table:: ``make gls-<build>`` on the earlier RTL, synthesis and check in wall time
   :header: Build, Cells, Synthesis, Check, Result
   :widths: 24 18 12 10 36
   :delim: |

   ``mxu_csr_r2`` | 9,806 | 39 s | 8 s | Passed, 6 outputs
   ``mxu_cmd_r2`` | 21,243 (8 macros) | 128 s | 11 s | Passed, 12 outputs
   ``mxu_seq_r2`` | 5,051 | 27 s | 4 s | Passed, 7 outputs
   ``mxu_dma`` | 40,878 | 54 s | 18 s | Passed, 12 outputs
   ``mxu_acc_r2`` | 12,347 (32 macros) | 17 s | 6 s | Passed, 2 outputs
   ``mxu_pack_r2`` | 513,487 | 3,183 s | 153 s | Passed, 7 outputs
   ``mxu_lane`` | 9,000 | 66 s | 4 s | Passed, 1 output
   ``mxu_combine`` | 8,841 | 81 s | 4 s | Passed, 1 output
   ``mxu_pack_conv`` | 6,826 | 54 s | 3 s | Passed, 1 output
   ``mxu_fwd_sel_row`` | 5,806 | 12 s | 3 s | Passed, 3 outputs
   ``mxu_unpack_r2_w1_b2`` | 36,449 | 350 s | 20 s | Passed, 22 outputs
   ``mxu_srcrf_r2_a1_e4`` | 36,666 | 57 s | 23 s | Passed, 3 outputs
   ``mxu_spad_b2_d256`` | 30,196 (2 macros) | 65 s | 23 s | Passed, 7 outputs

.. csv-table:: ``make gls-<build>`` on the current RTL, target in wall time with synthesis
   :header: Build, Cells, Target, Result
   :widths: 24 18 22 36
   :delim: |

   ``mxu_csr_r2`` | 9,875 | 17 s (14 s synthesis) | Passed, 6 outputs and 60 register words, on the synthesized and the front end's netlist
   ``mxu_cmd_r2`` | 28,622 (8 macros) | | Passed, 12 outputs
   ``mxu_dma`` | 40,867 | 67 s | Passed, 12 outputs
   ``mxu_pack_ctrl_r2`` | 17,503 | 99 s (75 s synthesis) | Passed, 6 outputs
   ``mxu_pack_ring_r2`` | 37,530 | 136 s (102 s synthesis) | Passed, 1 output
   ``mxu_pack_wq`` | 23,127 | 118 s (91 s synthesis) | Passed, 5 outputs
   ``mxu_unpack_r2_w1_b2`` | 32,022 | about 60 s | Passed, 8 outputs
   ``mxu_spad_access_b2_d256`` | 5,193 (2 macros) | about 15 s | Passed, 2 outputs
   ``mxu_spad_return_b2_unpack`` | 11,653 | about 15 s | Passed, 1 output
   ``mxu_spad_return_b2_write`` | 13,206 | about 15 s | Passed, 1 output

``mxu_pack_r2``, the packer in one piece before its split, peaked at 1.7 GB in synthesis and 5.1 GB in Icarus, and 83,417 of its cells are outside the lanes, 23,981 of them in the write queue. Its check first failed on ``spad_we_o``, unknown on all 32 sampled edges after reset, so the write flag at the head of the write queue is now reset and checked.

.. csv-table:: ``make gls-units`` on the earlier RTL (``GLS_BUILD_JOBS=2``), wall time
   :header: Unit, Netlists (cells), Synthesis, Build, Run, Result
   :widths: 13 39 10 9 7 22
   :delim: |

   ``csr`` | ``mxu_csr_r2`` (9,806) | 39 s | 317 s | 10 s | Passed
   ``cmd`` | ``mxu_cmd_r2`` (21,243, 8 macros) | 128 s | 370 s | 4 s | Passed
   ``dma`` | ``mxu_dma`` (40,878) | 54 s | 187 s | 3 s | Passed
   ``spad`` | ``mxu_spad_bb`` (64,844), 32 x ``mxu_spad_bank`` (1,466), 34 x ``mxu_spad_rdret`` (7,929), 381,342 in all | 232 s | 790 s | 10 s | Passed
   ``unpack`` | ``mxu_unpack_r2_bb`` (104,928), 16 x ``mxu_unpack_conv`` (6,639), 211,152 in all | 506 s | 625 s | 8 s | Passed
   ``srcrf`` | ``mxu_srcrf_r2_bb`` (62,311), 2 x ``mxu_srcrf_bank_r2`` (122,245), 306,801 in all | 230 s | 1,164 s | 8 s | Passed
   ``seq`` | ``mxu_seq_r2`` (5,051) | 27 s | 189 s | 6 s | Passed
   ``math_array`` | ``mxu_math_array_r2`` (14,464), lanes and combiners RTL | 30 s | 200 s | 6 s | Passed
   ``lanes`` | 64 x ``mxu_lane`` (9,000), 32 x ``mxu_combine`` (8,841), 858,912 in all | 147 s | 196 s | 8 s | Passed
   ``acc`` | ``mxu_acc_r2`` (12,347, 32 macros) | 17 s | 176 s | 6 s | Passed
   ``pack`` | ``mxu_pack_r2_bb`` (83,913), 64 x ``mxu_pack_conv`` (6,826), 520,777 in all | 285 s | 403 s | 6 s | Passed

Build covers the hierarchical blocks, Verilator and the compiler, and Run the simulation. The whole target took 6,609 s (1 h 50 min) of wall time, every synthesis included. The synthesis of ``mxu_pack_r2`` and the ``cmd`` build both include about 80 s in which the virtual machine was paused. In every run the 4,194,304 bytes of AXI memory that the model defines, the stored result included, were equal to the model. The GEMM takes 254 cycles from the first command to the last store, and the test 424 cycles with reset and checks. The ``srcrf`` build, mostly Verilator and the compiler on the bank block, is the reason for the 2,400 s limit.

.. csv-table:: ``make gls-unit-<unit>`` on the current RTL, wall time
   :header: Unit, Netlists (cells), Build, Run, Result
   :widths: 13 49 10 8 20
   :delim: |

   ``csr`` | ``mxu_csr_r2`` (9,875) | 98 s | 3 s | Passed
   ``cmd`` | ``mxu_cmd_r2`` (28,633, 8 macros) | 205 s | 4 s | Passed
   ``seq`` | ``mxu_seq_r2`` (5,478) | 171 s | 5 s | Passed
   ``acc`` | ``mxu_acc_r2`` (12,347, 32 macros) | 196 s | 3 s | Passed
   ``lanes`` | 64 x ``mxu_lane`` (9,000), 32 x ``mxu_combine`` (11,645) | 215 s | 5 s | Passed
   ``unpack`` | ``mxu_unpack_r2_bb`` (104,380), 16 x ``mxu_unpack_conv`` (6,639) | 442 s | 6 s | Passed
   ``dma`` | ``mxu_dma`` (40,867) | 185 s | 4 s | Passed
   ``pack`` | ``mxu_pack_ctrl_r2`` (18,580), ``mxu_pack_ring_r2`` (37,530), ``mxu_pack_wq`` (24,240), 64 x ``mxu_pack_conv`` (7,525), ``mxu_pack`` as RTL | 419 s | 6 s | Passed
   ``spad`` | ``mxu_spad_bb`` (64,887), 32 x ``mxu_spad_bank`` (1,466), 34 x ``mxu_spad_read_return`` (7,929) | 459 s | 5 s | Passed
   ``math_array`` | ``mxu_math_array_r2`` (15,237), lanes and combiners RTL | 190 s | 4 s | Passed

The ``csr``, ``cmd``, ``seq``, ``acc``, ``math_array``, ``lanes``, ``unpack`` and ``pack`` runs are of the current RTL, the ``csr`` run alone and the others two at a time with ``GLS_BUILD_JOBS=2``, and the ``pack`` run has the copies of the pipeline enable. The ``csr`` run uses the netlist of the layout of ``mxu_csr_r2`` in the table above. The ``dma`` and ``spad`` rows are of earlier RTL of this release. The ``spad`` run is of the scratchpad after its split into parts and its renames, 9 min 53 s with synthesis. The ``math_array`` run is of the registered overflow and flush counts. In the ``pack`` run the 4,194,304 bytes of AXI memory, the scratchpad and the accumulator were equal to the model, in 254 cycles of GEMM as before the split.

A fault put into a netlist is found by the run. With one AOI21 cell of ``mxu_acc_r2``, in the logic of bit 5 of the packer's read data, changed to an OAI21, the ``acc`` run (flat build) failed with 10 mismatching words of the result, each with bit 5 set where the model has it clear. With one XOR2 cell of ``mxu_lane`` changed to an XNOR2, the ``lanes`` run with its hierarchical blocks failed with 362 mismatching words. Both faulty netlists were copies run by hand with ``syn/gls/test_gls_top.py``, and the target runs none of them.
