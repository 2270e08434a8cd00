Physical design
===============

Flow
----

The block is implemented with the stock OpenROAD flow scripts on the ASAP7 kit. Every build, from the full-size synthesis to the unit layouts, reads the same flow settings (``syn/config.mk``) and the same constraints (``syn/mxu.sdc``). The targets are defined in ``syn/flow.mk`` and write everything under the build folder (``build/`` by default).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Result
   * - ``make synth``
     - The full engine (``mxu_top``, ROWS = 8) synthesized unit by unit, linked and timed at both corners, summarized in ``build/syn/summary.txt``. ``make synth-timing`` times the existing netlists again.
   * - ``make synth-unit UNIT=<module>``
     - One module synthesized alone (parameters in ``UNIT_PARAMS``) and timed with the same report, in ``build/syn-unit``.
   * - ``make synth-unit-path UNIT=<module>``
     - The worst setup path at WC from each of the points in ``PATH_FROM`` (ports or pins) to those in ``PATH_TO``, with its depth, on the netlist that ``make synth-unit`` left for the same ``UNIT`` and ``UNIT_PARAMS``, in ``build/syn-unit``.
   * - ``make synth-math``
     - ``mxu_lane`` and ``mxu_combine`` synthesized alone and timed, as a quick check of the math pipeline stages.
   * - ``make pnr``
     - Every layout build listed below, in turn. ``make pnr-<build>`` runs one. Each build leaves ``build/pnr/<build>.summary`` and fails unless the sign-off rules below hold.
   * - ``make gls``
     - The reset check of every layout build's synthesized netlist in Icarus, and the top-level GEMM at ROWS = 2 in Verilator with each unit's netlist in place of its RTL, one unit at a time. ``make gls-<build>``, ``make gls-units`` and ``make gls-unit-<unit>`` run one part.

Timing is checked at two corners: WC (slow process, the SS libraries) and BC (fast process, the FF libraries). Setup and hold are both checked at both corners. Synthesis maps to the RVT cells. The SystemVerilog front end is slang, and adders are left to the flow's own mapping (no ABC adder map).

Constraints
-----------

.. list-table::
   :header-rows: 1
   :widths: 28 18 54

   * - Constraint
     - Value
     - Reason
   * - Clock ``core_clock`` on ``clk_i``
     - 2,500 ps
     - 400 MHz target.
   * - Clock uncertainty, setup
     - 50 ps
     - Jitter and the skew left after clock tree synthesis.
   * - Clock uncertainty, hold
     - 10 ps
     - Hold compares one edge with itself, so jitter cancels, and after clock tree synthesis the skew of the propagated tree is timed directly. A 50 ps hold margin asked for a delay buffer on almost every register input.
   * - Input delay, every input but ``clk_i``
     - max 750 ps, min 20 ps
     - The surrounding logic registers its side, so it takes 30% of the period at the slow corner and a small hold share.
   * - Output delay, every output
     - max 750 ps, min 20 ps
     - As for inputs.
   * - Input delay, ``dst_i`` and ``dst_fwd_i`` of ``mxu_combine``
     - max 500 ps, min 20 ps
     - These ports come from the Dst select of ``mxu_fwd_sel`` in the math array, ``dst_i`` through one and-or level from the read data register of ``mxu_acc``, the combiner's result register or a register of the select, and ``dst_fwd_i`` straight from a register. ``make synth`` times the whole path through them in the engine. Only a layout of ``mxu_combine`` alone uses this budget.
   * - Output delay, ``dst_o`` and ``self_o`` of ``mxu_fwd_sel``
     - max 1,950 ps, min 20 ps
     - These outputs drive the combiners' ``dst_i`` and ``dst_fwd_i``, so the outside share is what the combiner keeps of the period after its 500 ps, less the 50 ps setup uncertainty, which the path takes once. The select must then deliver them within 500 ps of the clock, the combiner's input delay, and the layouts of the two units together check the whole path.
   * - Input delay, ``ram_data_i`` and ``wr_data_i`` of ``mxu_fwd_sel``
     - max 250 ps, min 20 ps
     - These inputs are driven straight from registers, the read data register of ``mxu_acc`` and the combiner's result register, so the outside share is a clock-to-output delay and a wire, 10% of the period. Their paths through the and-or level to ``dst_o`` keep the other 250 ps of the combiner's 500 ps.
   * - ``ring_sel_o`` of ``mxu_pack_ctrl``, ``ring_sel_i`` of ``mxu_pack_ring``
     - max output 1,325 ps, max input 1,125 ps
     - The ring select comes from registers of the packer's control, its pair flag through the command record multiplexer and a compare, about 730 ps after synthesis. The ring decodes it into the selects of 2,048 slot multiplexers in about 440 ps. The control takes 45% of the period and the ring the rest less the setup uncertainty.
   * - ``pipe_en_o`` of ``mxu_pack_wq``, ``pipe_en_i`` of ``mxu_pack_ctrl`` and ``mxu_pack_ring``
     - max output 2,200 ps, max input 250 ps
     - The pipeline enable is the inverted tail flag of the write queue, so the queue takes 10% of the period. The same net drives ``en_i`` of the 64 lanes, whose layout keeps its 750 ps input delay.
   * - ``stage_o`` and ``stage_valid_o`` of ``mxu_pack_ctrl``, ``stage_i`` and ``stage_valid_i`` of ``mxu_pack_wq``
     - max output 2,200 ps, max input 250 ps
     - Driven straight from the control's first stage registers, so the control takes 10% of the period.
   * - ``land_ptr_o`` of ``mxu_pack_ring``, ``land_ptr_i`` of ``mxu_pack_ctrl``
     - max output 1,200 ps, max input 1,250 ps
     - The ring's write pointer also drives the ring's write decode, and the control reads it only in its checks, so the ring takes half of the period.
   * - ``last_done_o`` of ``mxu_pack_wq``, ``last_done_i`` of ``mxu_pack_ctrl``
     - max output 950 ps, max input 1,500 ps
     - The completion flag follows the scratchpad grant, which arrives at 750 ps, through the pop of the queue's head, and the control only counts it. The queue takes 60% of the period.
   * - ``lane_valid_o``, ``slot_fmt_o``, ``out_fmt_o``, ``relu_o`` and ``scale_o`` of ``mxu_pack_ctrl``, ``slot_o`` of ``mxu_pack_ring``
     - max output 1,700 ps
     - These outputs drive the inputs of the conversion lanes, whose layout (``mxu_pack_conv``) keeps the default 750 ps input delay, so the lane takes the rest of the period less the setup uncertainty.
   * - ``result_i`` and ``lane_sat_i`` of ``mxu_pack_wq``
     - max input 1,700 ps
     - These inputs come from the outputs of the conversion lanes, whose layout keeps the default 750 ps output delay, so the lane takes the rest of the period less the setup uncertainty.
   * - Port delay reference
     - clock pin of one flip-flop of the build
     - Neighbouring registers sit on the same clock tree, so port delays count from the clock as it arrives at a register, not from the ideal edge. The tree's insertion delay would otherwise appear as a hold violation on every input. Before clock tree synthesis the reference has no latency. A virtual clock carrying the registers' insertion delay was considered for the write data of ``mxu_acc``, which come from the combiners' output registers. After clock tree synthesis such a clock keeps only a source latency, one figure for both corners, while the insertion delay at BC is about two thirds of that at WC (``make pnr-mxu_acc_r2``). The reference pin follows each corner, so it is kept.
   * - False path from ``rst_ni``
     - ``mxu_top`` only
     - The block reset is asynchronous and released through the reset synchronizer. A unit laid out alone receives the synchronized reset on ``rst_ni``, which is timed as recovery and removal in its layout.

No other timing exception is used.

The packer is laid out in parts (Unit layouts below), and each port between two parts has the driving part's share as the input delay of the part it drives and the rest of the period, less the 50 ps setup uncertainty, as the output delay of the driving part. The two shares of such a port thus add up to 2,450 ps, and the two layouts together cover the path. The pipeline enable into the lanes is the one port whose shares add up to less, 1,950 ps, because the lane's layout assumes 750 ps where the queue takes 250 ps. The wires between the parts are timed only by ``make synth``, which links the engine without wire models, and no layout holds them.

Synthesis
---------

``make synth`` synthesizes every unit that ``mxu_top`` instantiates once, alone, with the parameters that ``mxu_top`` gives it at ROWS = 8. The lane and the combiner are synthesized once each and are black boxes in the math array, and every unit is a black box in ``mxu_top``. The netlists are then linked into one hierarchical netlist and timed with OpenSTA, setup at WC and hold at BC. One synthesis of the whole engine at once needs more memory than is left next to the layouts that share the build machine.

The 384 lanes and combiners are linked as timing models, not as netlists. As netlists they would add about 3.4 million cells, and a timing run that linked them was killed for memory at 6.8 GB next to the other jobs. ``make synth-timing`` first has OpenSTA extract a Liberty model of each of the two units from its netlist (``write_timing_model``, run by ``syn/timing_model.tcl``), one for WC and one for BC, and every instance in the math array is linked as that cell. A model holds the setup and hold time of each input against the clock, the clock-to-output delay of each output as a table of its load, and the capacitance of each input pin. The paths into and out of every lane and combiner are therefore timed at each instance, with the fanout and loads of the array as built.

.. list-table:: What the timing models leave out, and where it is timed instead
   :header-rows: 1
   :widths: 40 60

   * - Left out of the linked timing
     - Timed instead
   * - Register-to-register paths inside a lane or a combiner
     - On the unit's own netlist, once, in the same run. The summary gives their WNS, TNS and endpoint counts under the engine's path groups, and the 20 worst setup paths include them. These paths begin and end at the unit's own registers and drive only its own cells, so they are the same in every instance.
   * - The dependence of setup and hold at a model input on the transition arriving there
     - Not timed. The extracted values are single numbers per pin and edge.
   * - Hold paths inside a lane or a combiner
     - On the unit's own netlist, printed under the engine's hold figure.
   * - Cell levels inside a model
     - A path that starts or ends in a model is marked so in the list of worst paths, and its depth counts the levels outside the model only.

The cell count and area of a model instance are those of the unit's netlist, so the figures per unit include the lanes and combiners in full.

Inside a unit the flow flattens modules below 1,000 gate equivalents and keeps the others. A build that holds black boxes (``mxu_top`` and ``mxu_math_array``) keeps every module, because the flow has no size figure for a black box and stops.

The timing is taken before placement, with ideal clocks and no wires. The aim is 2.1 ns of logic between registers, which leaves 400 ps for wires and clock skew. Of this, 50 ps is the clock uncertainty already in the slack, so the report counts the endpoints with less than 350 ps of setup slack as under margin. Hold before clock tree synthesis and hold repair is reported for information only.

Recovery and removal are not timed after synthesis. The reset tree is not buffered before placement, so its one net would carry the whole load of the block. A unit layout keeps OpenSTA's recovery and removal checks on the synchronized reset it receives on ``rst_ni``. No layout of ``mxu_top`` is run, so the synchronizer's output is not checked at the registers of the engine.

.. list-table:: Units synthesized alone at the parameters of ROWS = 8, WC setup slack with the SDC's port delays, no wires
   :header-rows: 1
   :widths: 18 12 14 14 14 28

   * - Unit
     - Cells
     - Register to register
     - Input to register
     - Register to output
     - Worst path
   * - ``mxu_csr``
     - 9,561
     - 1,762 ps
     - 816 ps
     - 1,582 ps
     - ``paddr_i`` to the DMA error log write pointer, 19 levels
   * - ``mxu_cmd``
     - 28,644
     - 414 ps
     - 371 ps
     - 640 ps
     - ``sem_req_i`` through the wait grant to ``eng_cmd_start_o`` (input to output, 321 ps, 16 levels)
   * - ``mxu_dma``
     - 40,878
     - 1,395 ps
     - 1,293 ps
     - 1,088 ps
     - ``cmd_i`` to ``cmd_ready_o`` (input to output, 866 ps, 3 levels)
   * - ``mxu_spad``
     - 381,761
     - 1,698 ps
     - 850 ps
     - 1,083 ps
     - address of a requester through the bank arbiters to its grant (input to output, 275 ps), 14 levels
   * - ``mxu_seq``
     - 4,445
     - 1,344 ps
     - 1,172 ps
     - 1,009 ps
     - ``srf_rd_ready_i`` to ``srf_release_o`` (input to output, 820 ps)
   * - ``mxu_acc``
     - 49,179
     - 2,052 ps
     - 1,433 ps
     - 1,601 ps
     - ``math_rd_i`` to ``pack_rd_gnt_o`` (input to output, 757 ps), 5 levels
   * - ``mxu_lane``
     - 9,000
     - 983 ps
     - 534 ps
     - 1,601 ps
     - ``opnd_fmt_i`` to the L1 products, 26 levels
   * - ``mxu_combine``
     - 8,799
     - 340 ps
     - -157 ps
     - 1,601 ps
     - ``dst_i`` through the Dst alignment and the stage A adder to the accumulate register, 42 levels. Stage A from its own register back to it arrives at 2,091 ps.
   * - ``mxu_pack_conv``
     - 6,834
     - 1,099 ps
     - 283 ps
     - 772 ps
     - ``slot_i`` to the first conversion register, 32 levels
   * - ``mxu_unpack_conv``
     - 6,639
     - 2,173 ps
     - 976 ps
     - 1,599 ps
     - ``raw_i`` to the event register, 14 levels
   * - ``mxu_srcrf``
     - 437,626
     - 1,872 ps
     - 1,227 ps
     - 1,360 ps
     - ``a_wr_i`` through the write decode to the A operand flops, 11 levels
   * - ``mxu_unpack``
     - 211,235
     - 786 ps
     - 1,034 ps
     - 1,154 ps
     - read pointer of the beat buffer through the head multiplexer and the conversion to the operand row register, 28 levels
   * - ``mxu_pack``
     - 600,375
     - 466 ps
     - 1,125 ps
     - 1,044 ps
     - tail valid flag of the write queue through the pipeline hold to the first pipeline register, 13 levels

The figures come from ``make synth-unit`` (cmd at ROWS = 8, dma, seq, acc, spad, srcrf, pack and unpack conversions) and from the report run on the netlists of ``make synth`` (the other units). ``mxu_unpack`` and ``mxu_pack`` were synthesized with their conversion module as a black box (the flow's ``SYNTH_BLACKBOXES``) and timed linked with the netlist of that module synthesized alone, as ``make synth`` does for the lanes, because the front end gives each of the 16 and 64 conversion instances its own module and a plain synthesis maps every copy again. Their cell counts include the conversions. Inside the engine an input of a unit is driven by a register of another unit rather than 750 ps of outside logic, so a unit's input-to-register slack gains up to about 650 ps there. The command unit's path from the host semaphore request, for example, comes from a register of ``mxu_csr`` and has about 1.75 ns of logic.

The figures of ``mxu_unpack`` were measured before the unpacker's address generator became a module of its own (``mxu_unpack_addr``). Synthesis keeps that module apart, so the unpacker sets again the beat fields that its sizes fix, and the netlist keeps the same registers. The synthesis step of ``make -f syn/flow.mk synth-unit UNIT=mxu_unpack`` with ``SYNTH_BLACKBOXES=mxu_unpack_conv SYNTH_MINIMUM_KEEP_SIZE=`` gives the counts below, standard cells without the conversions. The timing report of that target needs the conversions' netlist and does not run this way.

.. list-table:: ``mxu_unpack`` before and after the split, conversions as black boxes
   :header-rows: 1
   :widths: 40 20 20 20

   * - Parameters
     - Cells before
     - Cells after
     - Registers, both
   * - ROWS = 2
     - 102,880
     - 104,928
     - 14,309
   * - ROWS = 2, WR_ROWS = 1, BUF_BEATS = 2
     - 22,609
     - 22,750
     - 3,179

``make synth-unit UNIT=mxu_cmd UNIT_PARAMS='ROWS 2'`` was run on the RTL before and after the second command RAM of ``mxu_cmd``, a copy written by every push from which only math's decode register refills. Before it the unit had 19,734 cells and 4 macros, 482.0 ps of register-to-register and 14.7 ps of input-to-register setup slack at WC, the latter from ``sem_req_i`` to the free list head (38 levels). After it the unit has 21,243 cells and 8 macros, 440.2 ps register to register with no endpoint under the wire margin, and 70.6 ps input to register, from ``sem_req_i`` to a list head (35 levels). The refill arbiter now chooses among four lists, which shortens the input path. The register-to-register path from the held counts through the room outputs and the push to the links loses about 40 ps, most of it on the push net, which drives the write enables of twice as many macros and is not buffered before placement. The hold figure at BC (-40.0 ps at the macros' write data, before clock tree synthesis) is the same at every size.

The table's ``mxu_cmd`` row is of the RTL after a later change, which takes the refill decision of every list from registered state. A list reads its next command while fewer than three of its commands are held in its decode register and stages or are in flight, whatever its engine does in that cycle. A third register per list (the spare stage, 256 bits) takes a read that lands while the engine stalls with the decode register and the first stage full. An engine's ready therefore enables the decode register and the stages and changes the pool counts, but it no longer reaches the refill arbiter, the list heads, the links or the free list. The figures below come from ``make synth-unit UNIT=mxu_cmd`` with ``UNIT_PARAMS='ROWS 8'`` and with ``UNIT_PARAMS='ROWS 2'`` (the parameters of the layout build ``mxu_cmd_r2``) and from ``make synth-unit-path`` on each netlist, on the RTL before and after the change. The ready paths were timed with ``PATH_FROM='eng_cmd_ready_i*'``, to the free list head with ``PATH_TO='u_pool/free_head_q*/D'`` and to every register with ``PATH_TO='u_pool/*/D u_sem/*/D'``. Both sizes give the same figures except where the table names a size.

.. list-table:: ``mxu_cmd`` before and after the registered refill decision, WC setup slack without wires
   :header-rows: 1
   :widths: 28 36 36

   * - Figure
     - Before
     - After
   * - Cells, ROWS = 8 and ROWS = 2
     - 21,253 and 21,243 (4,658.5 um² at ROWS = 8)
     - 28,644 and 28,622 (5,655.0 um² at ROWS = 8)
   * - ``eng_cmd_ready_i`` to the free list head
     - 302.5 ps to 325.2 ps, 29 to 31 levels (DMA, unpackers, math), 629.2 ps (pack)
     - no path
   * - ``eng_cmd_ready_i`` to any register, ROWS = 8
     - 138.0 ps, 33 levels, to a list head
     - 578.3 ps, 27 levels, to the pool's free count
   * - Register to register, ROWS = 8
     - 441.5 ps, 32 levels
     - 413.5 ps, 36 levels
   * - Register to register, ROWS = 2
     - 440.2 ps, 32 levels
     - 580.8 ps, 36 levels
   * - Input to register
     - 70.6 ps, 35 levels, ``sem_req_i`` to a list head, 456 of 3,705 endpoints under the margin
     - 370.5 ps, 30 levels, ``sem_req_i`` to the pool's free count, none of 4,482 endpoints under the margin
   * - Input to output
     - 321.9 ps, 5 of 90 endpoints under the margin
     - 321.3 ps, 16 levels, ``sem_req_i`` through the wait grant to ``eng_cmd_start_o``, 4 of 90 endpoints under the margin

ROWS reaches only the push check, so the pool and the semaphores are the same logic at both sizes. The worst register-to-register path after the change is the one from the held counts through the room outputs and the push to the links at both sizes, and its slack differs with the synthesis of the push logic. The paths from ``sem_req_i`` through the wait grant to ``eng_cmd_start_o``, ``done_valid_o`` and ``eng_sem_wait_o`` did not change, and they are input-to-output paths held by the SDC's port delays. The spare stages add 1,280 register bits and their multiplexers, 7,391 cells and 996.5 um² at ROWS = 8. The engine timing below is of the RTL after both changes.

The ``mxu_pack`` row of the table predates two changes to the unit: a block is now read from the accumulator port in the cycle it lands, and the write queue is the module ``mxu_pack_wq``, with its write flag reset. The first adds a path from the accumulator's read valid register through the select of 2,048 slot multiplexers to the first pipeline register. At ROWS = 2, ``make synth-unit UNIT=mxu_pack UNIT_PARAMS='ROWS 2' SYNTH_BLACKBOXES=mxu_pack_conv SYNTH_MINIMUM_KEEP_SIZE=`` gave 76,727 cells without the lanes before the changes and 83,977 after them. The timing step of the same target, run by hand with the netlist of ``make synth-unit UNIT=mxu_pack_conv`` added to ``MXU_NETLISTS``, links 520,777 cells and gives a worst register-to-register slack of 533 ps at WC, from the slot format register into the first register of a lane (28 levels). Its inputs, the read valid flag included, reach their registers with at least 1,068 ps, and the worst hold slack at BC is 17 ps. At ROWS = 8 the same two steps give 151,233 cells outside the lanes and 612,078 in all, a worst register-to-register slack of 533.1 ps at WC, 1,225.1 ps between registers of the unit's own logic, and 17.1 ps of hold slack at BC.

Engine timing
~~~~~~~~~~~~~

``make synth`` was run to its end on the current RTL. Every unit of ``mxu_top`` was synthesized alone at the parameters of ROWS = 8, the unpack and pack conversions once each and linked as netlists, and the lanes and combiners linked as timing models. ``mxu_csr``, ``mxu_seq``, ``mxu_spad``, ``mxu_srcrf`` and ``mxu_acc`` kept the netlists of a run of the same target started 75 minutes earlier, because their sources had not changed, and the other units, the engine link and the timing took 43 minutes on a machine shared with two layouts and a CI run. The sources changed later only in assertions, which synthesis does not read, in tests and in documents. The linked engine has 5,271,020 cells (each model counted at the cells of its netlist). Every register-to-register path of the engine meets the clock with the 350 ps margin kept for wires, except 13 endpoints inside each combiner, the accumulate loop of stage A, which are 4.4 ps under it. The path from an engine's ready through the command unit's start rule and refill arbiter to its free list, 483 ps from ``mxu_dma`` in the run before, no longer exists, and the worst path from ``mxu_dma`` into ``mxu_cmd`` has 1,000.9 ps.

.. list-table:: Engine timing after synthesis (``make synth``), WC setup, lanes and combiners as timing models
   :header-rows: 1
   :widths: 30 14 16 40

   * - Path group
     - WNS
     - TNS
     - Endpoints failing, under margin, timed
   * - Register to register
     - 368.8 ps
     - 0
     - 0, 0, 301,493
   * - Input to register
     - 882.8 ps
     - 0
     - 0, 0, 3,256
   * - Register to output
     - 1,488.0 ps
     - 0
     - 0, 0, 425
   * - Inside one lane, register to register
     - 982.9 ps
     - 0
     - 0, 0, 608
   * - Inside one combiner, register to register
     - 345.6 ps
     - 0
     - 0, 13, 323

The worst path between registers of the engine outside the combiners runs from the Dst select registers of the math array into the combiners' ``dst_i`` and on to their accumulate registers (368.8 ps, 3 levels outside the combiner model). Inside the combiner, stage A from its accumulate register back to it has 345.6 ps of slack, 44 levels, which is 2,104 ps of logic. Hold at BC is -2.5 ps (TNS -43,111 ps) on an address pin of a scratchpad macro, before clock tree synthesis and hold repair, and 38.0 ps inside a lane and 20.8 ps inside a combiner.

The report also gives the worst setup path for each pair of units, by the unit of its start and end point, with its slack and depth. The pairs below are the ten worst and four more that the earlier run named.

.. list-table:: Worst setup slack at WC between units in the engine timing (``make synth``)
   :header-rows: 1
   :widths: 60 20 20

   * - Start unit to end unit
     - Slack
     - Levels
   * - ``mxu_math_array`` to ``mxu_math_array``
     - 368.8 ps
     - 3
   * - ``mxu_cmd`` to ``mxu_cmd``
     - 411.0 ps
     - 33
   * - ``mxu_pack`` to ``mxu_pack``
     - 532.1 ps
     - 28
   * - ``mxu_unpack`` to ``mxu_unpack``
     - 576.7 ps
     - 36
   * - ``mxu_dma`` to ``mxu_unpack``
     - 662.4 ps
     - 40
   * - ``mxu_math_array`` to ``mxu_csr``
     - 830.3 ps
     - 30
   * - top-level inputs to ``mxu_csr``
     - 882.8 ps
     - 17
   * - ``mxu_dma`` to ``mxu_cmd``
     - 1,000.9 ps
     - 29
   * - ``mxu_unpack`` to ``mxu_pack``
     - 1,002.4 ps
     - 31
   * - ``mxu_unpack`` to ``mxu_csr``
     - 1,007.5 ps
     - 26
   * - ``mxu_srcrf`` to ``mxu_math_array``
     - 1,195.6 ps
     - 1
   * - ``mxu_seq`` to ``mxu_math_array``
     - 1,534.2 ps
     - 17
   * - ``mxu_math_array`` to ``mxu_acc``
     - 1,821.1 ps
     - 10
   * - ``mxu_math_array`` to ``mxu_seq``
     - 2,162.5 ps
     - 3

Three groups of paths missed the clock in the earlier run below, each the fanout of one register of the math array on one unbuffered net: the accumulator write request into the macro enables of ``mxu_acc`` (-2,528 ps) and into the hazard counters of ``mxu_seq`` (-747 ps), and the phase register into all 256 lanes (-500 ps). The accumulator requests are now registered in ``mxu_acc``, one copy per RAM row, and in ``mxu_seq``, the Dst selects have a copy per slot, and the lane and combiner controls a copy per row. No control unit needed a change.

.. list-table:: The first complete link, before those changes (``make synth-timing MXU_PARTIAL=1``, without mxu_pack and mxu_srcrf, 4,175,534 cells)
   :header-rows: 1
   :widths: 30 14 16 40

   * - Path group
     - WNS
     - TNS
     - Endpoints failing, under margin, timed
   * - Register to register
     - -2,528 ps
     - -2,007,010 ps
     - 6,066, 8,166, 105,086
   * - Input to register
     - 816 ps
     - 0
     - 0, 0, 3,220
   * - Register to output
     - 1,508 ps
     - 0
     - 0, 0, 425

Recovery and removal are not timed in the engine run either, and the SDC's only exception is the false path on ``rst_ni``, the input of the reset synchronizer.

An earlier partial timing linked every unit but ``mxu_srcrf``, ``mxu_unpack`` and ``mxu_pack``, with the lanes and combiners left out (black boxes), 567,892 cells.

.. list-table:: Earlier partial engine timing after synthesis, WC setup, without lanes and combiners
   :header-rows: 1
   :widths: 22 18 18 42

   * - Path group
     - WNS
     - TNS
     - Endpoints failing, under margin, timed
   * - Register to register
     - -2,536 ps
     - -603,290 ps
     - 1,090, 1,730, 57,516
   * - Input to register
     - 816 ps
     - 0
     - 0, 0, 3,218
   * - Register to output
     - 1,508 ps
     - 0
     - 0, 0, 423

The worst paths run from the write register of the math array (``acc_wr_o``) through 5 cell levels to the read enables of the accumulator macros and arrive at 4.94 ns. Two unbuffered nets, one of 137 loads and one of 64 macro pins, take 4.13 ns of it. Synthesis leaves such nets to placement to buffer, so the figure says little about the logic. The worst endpoints at flip-flops are the hazard counters of ``mxu_seq``, 1.14 ns short, reached from the same register through the same 137-load net and 5 to 7 further levels. Hold at BC is -42.5 ps, on a scratchpad macro address pin.

The accumulator requests are registered in the units that use them. The math array presents a read request one cycle before the RAM access and a write request one cycle before its data. ``mxu_acc`` has one RAM per output row in each half, each with its own copy of the enable and address registers, so that a register drives the pins of 8 macros. ``mxu_seq`` registers the write request for its hazard counters. The register of the math array that drove the 137-load net now drives only these request registers and its own pipeline.

The Dst select of the math array has one selector per output row. Its select registers are decided a cycle before stage A and copied for every slot, and the results at distances 3 and 4 are merged into one held register in that cycle. The select into each combiner is therefore one AO222 level driven by a register with 32 loads.

.. list-table:: Accumulator request and Dst select paths before and after, WC, no wires
   :header-rows: 1
   :widths: 52 24 24

   * - Path
     - Before
     - After
   * - ``mxu_acc`` alone, ``math_rd_i`` to the macro read enables, input to register slack
     - -568 ps, 704 endpoints failing
     - 1,433 ps, to the row copies of the enable
   * - ``mxu_seq`` alone, register to register slack
     - 1,344 ps
     - 1,344 ps
   * - Math array, Dst select register to the ``dst_i`` of a combiner, arrival
     - 353 ps, 6 levels
     - 247 ps, 4 levels
   * - Math array, forwarding register to the ``dst_fwd_i`` of a combiner, arrival
     - 1,321 ps, one unbuffered net of 129 loads
     - 132 ps
   * - Math array, write request register to ``acc_wr_o``, arrival
     - 248 ps
     - 171 ps

The ``mxu_acc`` and ``mxu_seq`` figures come from ``make synth-unit``. The math array was synthesized with ``make synth-unit UNIT=mxu_math_array SYNTH_BLACKBOXES='mxu_lane mxu_combine' SYNTH_MINIMUM_KEEP_SIZE=``, whose report stops at the black boxes, so its paths were timed with OpenSTA on that netlist. Every combiner input carries the largest pin load of that port in the combiner's own netlist (3.4 fF on ``dst_i``, 1.5 fF on ``dst_fwd_i``), and the black-box pins are taken as path ends. With the combiner's 1.84 ns from ``dst_i`` to its accumulate register, the Dst path has about 2.09 ns of logic, within the 2.1 ns aim. The engine timing below links the netlists of ``make synth`` of the same RTL.

Hold at BC before clock tree synthesis and hold repair is between -13 and -80 ps in every unit, on inputs with the 20 ps hold share and on macro pins.

Memories
--------

The RAM wrappers map to the kit's macros when ``MXU_ASAP7_MACROS`` is defined, which the flow does. Simulation models of both macros, matching their LEF pins, are in ``syn/macros``.

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Memory
     - Macro
     - Macros at full size
   * - Scratchpad bank, 1024 x 128
     - ``fakeram_256x128`` (1RW)
     - 4 per bank, 128 in all
   * - Accumulator half, one 32 x 512 RAM per output row
     - ``fakeregfile_64x64`` (1R1W)
     - 8 per row, ROWS x 8 per half, 128 in all
   * - Command pool, two copies of 64 x 256
     - ``fakeregfile_64x64`` (1R1W)
     - 4 per copy, 8 in all

Unit layouts
------------

``make pnr`` lays the block out unit by unit with two output rows (ROWS = 2), one build per unit, through the whole flow to a routed and filled design. The lanes, the combiners, the packer's conversion lanes and the Dst select of one row of the math array are laid out once each, since every instance is the same. A unit that stays past about 40,000 cells at two rows is laid out at a reduced parameter that keeps its structure.

The packer is laid out in parts, each a module that its build takes whole: ``mxu_pack_ctrl``, ``mxu_pack_ring``, ``mxu_pack_wq`` and one conversion lane (``mxu_pack_conv``). ``mxu_pack`` only connects them and holds no cell. The ports between the parts are timed with the shares of Constraints above.

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - Build
     - Unit
     - Parameters
   * - ``mxu_csr_r2``
     - ``mxu_csr``
     - ROWS = 2
   * - ``mxu_cmd_r2``
     - ``mxu_cmd``
     - ROWS = 2
   * - ``mxu_seq_r2``
     - ``mxu_seq``
     - ROWS = 2
   * - ``mxu_dma``
     - ``mxu_dma``
     - none
   * - ``mxu_acc_r2``
     - ``mxu_acc``
     - ROWS = 2
   * - ``mxu_unpack_r2_w1_b2``
     - ``mxu_unpack``
     - ROWS = 2, WR_ROWS = 1, BUF_BEATS = 2. Neither the converters nor the beat buffer depend on ROWS, so at ROWS = 2 alone the unit has 196,830 cells. WR_ROWS is the number of operand rows an unpacker converts and writes per cycle (8 in the engine), and BUF_BEATS the depth of its beat buffer (6 in the engine). With one write row each unpacker has one converter and four granule slots, and every beat carries one row, as it already does in the engine for a row stride whose rows share banks. The address generator, the bank rule, the request and grant logic, the buffer's pointers and counts, the eight write ports with their row decode and the completion records are all kept, so every command runs, at a lower rate. With three buffered beats the build has 40,186 cells. The gate-level run of the unit (``make gls-unit-unpack``) synthesizes it at ROWS = 2 with its engine sizes as a build of its own. The build has 7,908 ports, and at the flow's 40% utilization its die edge has room for only 4,412 pins two tracks apart, so it is laid out at 25% utilization with its pins one track apart (11,212 places).
   * - ``mxu_pack_ctrl_r2``
     - ``mxu_pack_ctrl``
     - ROWS = 2. The packer's command records, accumulator reader, ring occupancy, beat generator, INT8 scales and first pipeline stage without its slots.
   * - ``mxu_pack_ring_r2``
     - ``mxu_pack_ring``
     - ROWS = 2. The packer's block ring with its write pointer, the lane select and the first slot registers.
   * - ``mxu_pack_wq``
     - ``mxu_pack_wq``
     - none. The packer's second and third pipeline stages, the packing of the lane results into granules and the scratchpad write queue.
   * - ``mxu_lane``
     - ``mxu_lane``
     - none
   * - ``mxu_combine``
     - ``mxu_combine``
     - none
   * - ``mxu_pack_conv``
     - ``mxu_pack_conv``
     - none. The packer holds 64 of these conversion lanes, whose number does not depend on ROWS.
   * - ``mxu_fwd_sel_row``
     - ``mxu_fwd_sel``
     - The parameters ``mxu_math_array`` gives each row's select: a row of 16 slots as ``data_t``, GROUPS = 16 and DELAY = 3. The select does not depend on ROWS. The flow sets only value parameters of a layout's top module, so the unit is laid out inside the wrapper ``syn/layout/mxu_fwd_sel_row.sv``, which has the same ports and only sets the row type. Its ``dst_o`` and ``self_o`` are timed against the combiner's budget for ``dst_i`` and ``dst_fwd_i`` (Constraints above). The math array's per-row copies of the lane and combiner controls, its control pipeline and the wires between its parts have no layout.
   * - ``mxu_srcrf_r2_a1_e4``
     - ``mxu_srcrf``
     - ROWS = 2, A_TILE_COUNT = 1, ELEMENT_W = 4. The A tiles do not depend on ROWS, and every stored bit is a flop with its hold multiplexer, so with one A tile per bank the unit still has 150,926 cells at ROWS = 2 (``make synth-unit UNIT=mxu_srcrf UNIT_PARAMS='ROWS 2 A_TILE_COUNT 1'``), most of them in the tiles, the B blocks and the read register of a whole tile. ELEMENT_W stores the low 4 bits of each 19-bit operand, and the bits above read as zero. Every element, write enable, ownership flag, read multiplexer and read register is kept, each 4 bits wide, so the layout has the unit's full structure at about a fifth of its width. Fewer B blocks alone would leave the A tile and its read register whole, far past 40,000 cells. ``make synth-unit UNIT=mxu_srcrf UNIT_PARAMS='ROWS 2 A_TILE_COUNT 1 ELEMENT_W 4'`` gives 36,666 cells, with 1,266 ps of setup slack at WC, and 43,661 cells at 5-bit elements. The narrow element also shortens the select nets of the read multiplexers, so their full-width timing is the one of ``make synth``. The gate-level run of the unit (``make gls-unit-srcrf``) synthesizes the operand file at ROWS = 2 with all four tiles and full operands as a build of its own.
   * - ``mxu_spad_b2_d256``
     - ``mxu_spad``
     - BANKS = 2, ROWS_PER_BANK = 256. The crossbar connects 34 requester slots of 128 bits to 32 banks, and its size follows the product of the two. The full unit synthesizes to 381,761 cells (Synthesis above), almost all of them outside the macros. The build keeps all 34 slots with their read return pipelines, and each bank's round-robin arbiter, request multiplexer and access register, with the conflict output. The bank is the low bit of the granule address and the row the 8 bits above it, and the address bits above those are ignored. ``make synth-unit UNIT=mxu_spad UNIT_PARAMS='BANKS 2 ROWS_PER_BANK 256'`` gives 30,196 cells and two ``fakeram_256x128`` macros, with 455 ps of setup slack at WC. The same target gives 46,563 cells at four banks and 101,505 at eight. The read return multiplexers select from 2 banks instead of 32, so the full crossbar's timing is the one of ``make synth``.

Every build is checked by ``syn/pnr_report.tcl`` on the final database with the parasitics extracted from the routed wires. A build passes when every signal net with two or more pins has wires, every driver of a net with a load has extracted parasitics, the detailed router reports no violation after its last iteration, and the setup and hold slack is not negative at WC and at BC. The dummy loads that clock tree synthesis adds drive no net, and an input port that the unit does not read drives a net without loads, so neither is counted as a driver. The script writes one line of figures to ``build/pnr/<build>.summary`` and stops with an error if a figure cannot be read, a line of OpenSTA's parasitic annotation report is not understood, WC or BC is not set up, or a corner has no timed path. ``make pnr`` fails unless every build passes.

Gate-level checks
-----------------

``make gls`` runs two checks on synthesized netlists (``1_2_yosys.v`` of each build, with the macro models of ``syn/macros``).

``make gls-<build>`` checks that a unit leaves reset with its control outputs known. The testbench is written for each unit by ``syn/gls/reset_tb.py`` from the netlist's ports, and runs in Icarus Verilog (``-gno-specify``) with the kit's RVT cell models. Every input but the clock and the reset is held at zero. The run fails if all checked outputs are already known before reset, which would mean the registers did not start from X. After a reset of four cycles, the outputs below are sampled on 32 falling clock edges and must have no X or Z bit. A name with /N stands for the valid flag (top bit) of each of the port's N elements. Outputs that are qualified by a valid flag and not reset, such as the overflow and flush flags of ``mxu_combine``, are data and are not checked. The write flag ``spad_we_o`` of ``mxu_pack_wq`` is reset and checked.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Outputs checked
   * - ``mxu_csr``
     - ``pready_o``, ``pslverr_o``, ``run_o``, ``push_valid_o``, ``sem_req_valid_o``, ``irq_o``
   * - ``mxu_cmd``
     - ``push_ack_o``, ``push_refused_o``, ``sem_ack_o``, ``sem_refused_o``, ``queues_empty_o``, ``pool_free_o``, ``queue_count_o``, ``eng_cmd_valid_o``, ``eng_cmd_start_o``, ``eng_sem_wait_o``, ``eng_done_ready_o``, ``done_valid_o``
   * - ``mxu_seq``
     - ``cmd_ready_o``, ``done_valid_o``, ``busy_o``, ``srf_rd_en_o``, ``srf_release_o``, ``issue_o``/1, ``perf_o``
   * - ``mxu_dma``
     - ``cmd_ready_o``, ``done_valid_o``, ``busy_o``, ``spad_valid_o``, ``spad_we_o``, ``axi_awvalid_o``, ``axi_wvalid_o``, ``axi_bready_o``, ``axi_arvalid_o``, ``axi_rready_o``, ``err_o``/1, ``axi_idle_o``
   * - ``mxu_acc``
     - ``pack_rd_gnt_o``, ``pack_rvalid_o``
   * - ``mxu_unpack``
     - ``cmd_ready_o``, ``done_valid_o``, ``busy_o``, ``spad_valid_o``, ``srf_wr_o``/16, ``srf_step_done_o``, ``evt_o``
   * - ``mxu_pack_ctrl``
     - ``cmd_ready_o``, ``done_valid_o``, ``busy_o``, ``acc_rd_o``/1, ``lane_valid_o``, ``stage_valid_o``
   * - ``mxu_pack_ring``
     - ``land_ptr_o``, the ring's write pointer, its only reset register
   * - ``mxu_pack_wq``
     - ``pipe_en_o``, ``last_done_o``, ``sat_o``, ``spad_valid_o``, ``spad_we_o``
   * - ``mxu_lane``
     - ``valid_o``
   * - ``mxu_combine``
     - ``valid_o``
   * - ``mxu_pack_conv``
     - ``sat_o``, which is gated by the lane's reset valid register
   * - ``mxu_fwd_sel`` (``mxu_fwd_sel_row``)
     - ``ram_rd_o``, ``self_o``, ``dist_o``
   * - ``mxu_srcrf``
     - ``a_free_o``, ``b_free_o``, ``rd_ready_o``
   * - ``mxu_spad``
     - ``up_gnt_o``, ``up_rvalid_o``, ``pk_gnt_o``, ``pk_rvalid_o``, ``dma_gnt_o``, ``dma_rvalid_o``, ``conflict_o``

``make gls-units`` runs the top-level GEMM once for each unit of ``mxu_top``, with that unit's synthesized netlist in place of its RTL and every other unit as RTL, and ``make gls-unit-<unit>`` runs one. The testbench is the top-level one (``dv/tests/top/mxu_tb_top.sv``) at ROWS = 2, with ``MXU_GLS`` defined, which ties off its design probes, and the test is ``syn/gls/test_gls_top.py``. It loads a 16 x 32 x 32 BF16 GEMM through DMA, unpacks, multiplies and packs it to FP32, stores the result through DMA, and compares all of AXI memory with the reference model bit for bit. Its command stream is the one of ``test_gemm_64_bf16``, built by the same helper. The target fails if a synthesis, a check, a build or a run fails, and a run that has not finished after ``GLS_UNIT_TIMEOUT`` seconds (2,400 by default) fails. Each run prints its netlists with their cell counts, and the wall time of the simulator build and of the run.

Every netlist is synthesized at the parameters that ``mxu_top`` gives its module at ROWS = 2. A module that a unit repeats is a black box in the unit's synthesis and is synthesized once on its own, because the front end gives every instance a module of its own and the flow would map each copy again. The lanes and combiners are the netlists of their layout builds, in a run of their own, and they stay RTL in the run of the math array.

.. list-table:: Netlists of the gate-level runs
   :header-rows: 1
   :widths: 16 34 50

   * - Unit
     - Builds
     - Black boxes
   * - ``csr``
     - ``mxu_csr_r2``
     - none
   * - ``cmd``
     - ``mxu_cmd_r2``
     - none
   * - ``dma``
     - ``mxu_dma``
     - none
   * - ``spad``
     - ``mxu_spad_bb``, ``mxu_spad_bank``, ``mxu_spad_rdret``
     - the 32 banks and the 34 read return stages
   * - ``unpack``
     - ``mxu_unpack_r2_bb``, ``mxu_unpack_conv``
     - the 16 conversions
   * - ``srcrf``
     - ``mxu_srcrf_r2_bb``, ``mxu_srcrf_bank_r2``
     - the two banks
   * - ``seq``
     - ``mxu_seq_r2``
     - none
   * - ``math_array``
     - ``mxu_math_array_r2``
     - the 64 lanes and 32 combiners, which stay RTL
   * - ``lanes``
     - ``mxu_lane``, ``mxu_combine``
     - none
   * - ``acc``
     - ``mxu_acc_r2``
     - none
   * - ``pack``
     - ``mxu_pack_ctrl_r2``, ``mxu_pack_ring_r2``, ``mxu_pack_wq``, ``mxu_pack_conv``
     - none, and ``mxu_pack``, which only connects the parts and the 64 conversions, stays RTL

A build name that is also a layout build shares that build's synthesis (``make gls-synth-<build>``), and the others are built by ``make gls-part-<build>`` under ``build/gls``. The RTL file of each netlist's top module is left out of the simulator build. The submodules of a netlist are named after their place in it (``mxu_csr_perf$mxu_csr.u_perf``), so they cannot collide with RTL modules.

A netlist has no parameters. The overrides that ``mxu_top`` puts on a unit therefore find none, and ``syn/gls/netlist.vlt`` waives Verilator's PINNOTFOUND for parameters in ``mxu_top.sv`` and in ``mxu_pack.sv``, whose parts are netlists in the ``pack`` run, in the gate-level builds only. A port that is not found is still an error. Inside a netlist, yosys writes the parameter values of the synthesis on every black box, genvars included, which Verilator refuses as overrides of local parameters, so the test drops them from a copy of the netlist. Before each build ``syn/gls/param_check.py`` elaborates ``mxu_top`` at ROWS = 2 and each netlist's module alone with the parameters of its synthesis, both in slang. It fails unless every instance of the module in the engine has exactly the parameter values of the module as synthesized, and every value written on a black box equals the value of that parameter at every instance of its module in the engine. Equal parameters on the same source give ports of equal width, which the flattened ports of the netlist keep.

The library's flip-flops are replaced by ``syn/gls/mxu_asap7_seq.sv``, because Verilator cannot run their sequential primitives. Each netlist module is verilated once, as a hierarchical block (Verilator's ``--hierarchical``), and every instance in the engine shares that model. Verilator otherwise gives every instance its own copy of the logic before it orders the design, and the 96 lanes and combiners took it past 8 GB. The blocks' outputs are seen as combinational, so the path from a combiner's result back to its ``dst_i`` through the math array is reported as a loop (UNOPTFLAT), and Verilator evaluates it until it settles. The model's C++ is compiled at ``-O0``, which cut the build of the ``csr`` run from 332 s to 209 s, because the compiler takes most of the build time and the run is about 400 cycles. A run is also limited to ``GLS_UNIT_MEMORY`` KB of virtual memory (6,000,000 by default), so that it fails instead of taking the memory of the layouts beside it, and its compiler runs ``GLS_BUILD_JOBS`` jobs (2 by default).

Layout results
--------------

The first attempt at ``mxu_csr_r2`` and ``mxu_seq_r2`` stopped in clock tree synthesis, where the hold repair reached the flow's buffer limit (in ``mxu_csr``, 1,406 endpoints against 1,443 register clock pins failed hold with a 50 ps uncertainty and a 30 ps repair margin). The hold uncertainty is now 10 ps and the hold repair margin 10 ps, and both builds have passed since. ``syn/pnr_report.tcl`` was tried on the global-route database of ``mxu_seq_r2`` before detailed routing, where it read both corners and failed the build on 4,365 nets without wires.

``mxu_seq_r2``, ``mxu_csr_r2``, ``mxu_dma`` and ``mxu_cmd_r2`` passed before this release changed their RTL and were laid out again on it. The first sign-off of ``mxu_seq_r2`` on this release failed on 182 input port bits that the unit does not read (command fields and two bits of ``acc_wr_i``). Their nets have no load and therefore no wire to extract. The report no longer counts a driver whose net has no load, and run again on the same routed design it passed. Cutting the extracted wires of one net with a load out of that design's parasitics still failed it.

The layout of ``mxu_dma`` on this release's RTL passed clock tree synthesis (17 hold buffers) and global routing with no overflow, 13.9% of the routing resources used and an estimated setup slack of 763.7 ps at WC. Its detailed router grew to 9.6 GB within 8 minutes, 30% into its first iteration with 1,886 violations, while the one of ``mxu_acc_r2`` held 10.6 GB. It was stopped when less than 1 GB of the machine's memory was left, 56 minutes after the build started. Its detailed routing needs about 10 GB or more and must not overlap another router of that size, so it was started again from its global route after ``mxu_acc_r2`` ended. That run was stopped for time after 20 minutes, 10% into the first iteration with no violation found so far, and the build has no sign-off on this release's RTL. An earlier RTL of ``mxu_cmd_r2`` on this release (21,243 cells and 8 macros) was placed and routed globally, with 1,034 hold buffers, no overflow at 17.9% of the routing resources and an estimated setup slack of 21.7 ps at WC, and its detailed routing did not run. On the current RTL, with the spare stages of the registered refill decision (see Synthesis), ``make pnr-mxu_cmd_r2`` passed. It ran with three flow threads next to other layouts, a synthesis and a CI run. Clock tree synthesis added 375 hold buffers, global routing used 17.76% of the routing resources with no overflow, 70 minutes after the start, and detailed routing left 7,463, 942, 573, 9 and then no violations in 64 minutes, with a peak of 10.8 GB. The build took 2 hours 17 minutes. It signs off with 85.7 ps of setup slack at WC and 5.1 ps of hold slack at BC.

The first layout of ``mxu_combine`` failed setup at WC by 156.8 ps (TNS -4,760.7 ps) on paths from ``dst_i`` and ``dst_fwd_i`` into the accumulate loop of stage A, with the general input budget of 30% of the period. Its register-to-register paths had +69.3 ps. In the engine these ports are driven by the Dst select of ``mxu_fwd_sel`` (see the port delays above), and with their 20% budget the second layout passed.

``mxu_acc_r2`` failed hold at its macros in its first layout. After clock tree synthesis, 1,800 endpoints failed hold, all at the write data pins of the ``fakeregfile_64x64`` macros, which the unit's input ports drive without a register. The worst was -249.4 ps at BC. The hold repair inserted 4,112 buffers, reached the flow's buffer limit at -158.5 ps and stopped the build. The clock reached the macros between 222 ps and 511 ps at BC, against 234 ps to 284 ps at the registers, and one macro leaf net had a 601 ps slew.

The cause was the floorplan, not the clock tree options. Every pin of the macro sits on one side edge, and the flow cuts the rows 2 um around every macro. The macro placer spaces the macros by their halo, so with a 2 um halo the channels between them had no rows, and a clock leaf buffer was placed across the macro from its clock pins, 28 um to 92 um away. No option of the clock tree synthesis moved it there (table below). Turning each macro so that its clock pins faced open rows brought the worst hold slack before repair from -154.5 ps to -59.1 ps, but three macros inside a block of nine were still 68 um from a row. With a 3 um x halo, a strip of rows is left beside every pin edge and every clock pin is 2.2 um from a row, so the turning is not used.

The 3 um halo alone gave the macros 248 ps to 303 ps at BC, and the hold repair closed the 1,210 failing endpoints with 2,271 buffers. That layout was stopped in global routing after 22 of the 30 extra iterations with 711 congested cells left, nearly all where the ports meet macros placed against the core edge. A 30% utilization with a 5 um margin moved the macros, and the macro clock tree went back to 222 ps to 480 ps, past the repair (5,843 buffers, -151.2 ps). The build now keeps 40% utilization and adds the 5 um margin as a ring for the ports, and drops the clock tree's dummy loads, one of which the legalizer could not place in that floorplan. These settings are on the build's line in ``syn/flow.mk``.

In that floorplan the macros see 256 ps to 314 ps at BC and the registers 254 ps to 285 ps, and the worst macro clock slew is 137 ps. The write data still fail hold before repair, at 1,668 endpoints and -73.7 ps. Even with no skew they reach a macro 20 ps of input delay and an input buffer of about 20 ps after the reference register's clock, against the macro's 50 ps hold time and the 10 ps uncertainty. The hold repair closed every endpoint with 3,593 buffers (hold WNS +10.1 ps, the repair margin). With the platform's global routing settings, which derate the capacity of every routing layer by 25%, global routing with 15 extra iterations left an overflow of 15 tracks in 15 cells, one track each, beside one macro column, and the build handed them to the detailed router (``-allow_congestion``). The incremental global routing after the repair then ran for 25 minutes without finishing before the layout was stopped for time. Resumed from its clock tree database, the same build repeated the first global routing and the repair and was stopped again after 51 minutes in that incremental pass. Registering the write data in front of the macros would remove the hold buffers and the input buffers they sit behind, but it moves the accumulator write one cycle later and changes the forwarding distances, so it was left for a later release. Each layout ran with three threads next to one other layout, about 8 minutes to the end of clock tree synthesis and 13 minutes for the first global routing. Each attempt without a layout in the table is the flow's clock tree step run alone on the placed design of ``make pnr-mxu_acc_r2`` and timed before repair, 25 s to 60 s each.

.. list-table:: Floorplan and clock tree attempts for ``mxu_acc_r2``, before hold repair. Latencies are at BC, slack WC / BC in ps.
   :header-rows: 1
   :widths: 20 20 12 12 8 12 16

   * - Floorplan
     - Clock tree options
     - Macro clock latency
     - Register clock latency
     - Worst macro clock slew
     - Hold WNS
     - Outcome
   * - 40%, 2 um halo
     - the flow's
     - 222 to 511 ps
     - 234 to 284 ps
     - 601 ps
     - -188.3 / -249.4
     - First layout, repair stopped at the buffer limit
   * - 40%, 2 um halo
     - one leaf buffer per macro
     - 217 to 388 ps
     - 233 to 283 ps
     - 312 ps
     - -122.2 / -154.5
     - Second attempt, not run further
   * - 40%, 2 um halo
     - one leaf buffer per macro, a buffer every 20 um
     - 241 to 368 ps
     - 258 to 323 ps
     - 313 ps
     - -59.3 / -112.8
     -
   * - 40%, 2 um halo
     - a buffer every 20 um
     - 252 to 526 ps
     - 243 to 308 ps
     - 601 ps
     - -197.5 / -258.9
     -
   * - 40%, 2 um halo
     - macro clusters of one, or of 4 and 8 with a diameter
     -
     -
     -
     -
     - Clock tree synthesis crashed
   * - 40%, 2 um halo, macros turned
     - one leaf buffer per macro
     - 218 to 310 ps
     - 241 to 290 ps
     - 249 ps
     - -25.5 / -59.1
     -
   * - 40%, 3 um x halo
     - the flow's
     - 248 to 303 ps
     - 256 to 290 ps
     - 130 ps
     - -18.5 / -53.1
     - Layout, hold repaired, stopped in global routing
   * - 40%, 3 um x halo
     - one leaf buffer per macro
     - 220 to 286 ps
     - 251 to 285 ps
     - 239 ps
     - -22.9 / -49.5
     -
   * - 40%, 3 um x halo
     - one leaf buffer per macro, a buffer every 30 um
     - 233 to 320 ps
     - 257 to 297 ps
     - 272 ps
     - -54.0 / -74.3
     -
   * - 30%, 3 um x halo, 5 um margin
     - the flow's
     - 222 to 480 ps
     - 258 to 296 ps
     - 552 ps
     - -257.5 / -248.4
     - Layout, repair stopped at the buffer limit
   * - 40%, 3 um x halo, 5 um margin
     - the flow's
     -
     -
     -
     -
     - Layout, a dummy load could not be legalized
   * - 40%, 3 um x halo, 5 um margin
     - the flow's without dummy loads
     - 256 to 314 ps
     - 254 to 285 ps
     - 137 ps
     - -33.0 / -73.7
     - Final layout


The build now leaves out the platform's global routing script (``FASTROUTE_TCL`` empty) and derates the routing layers by 15% (``ROUTING_LAYER_ADJUSTMENT=0.15``), without ``-allow_congestion``. In ``make pnr-mxu_acc_r2`` on this release's RTL, 1,692 endpoints failed hold after clock tree synthesis and the repair closed them with 3,672 buffers, 20 minutes from the start of the build. Global routing then ended with no overflow and 23.6% of the routing resources used, and the incremental route after the repair finished and added 3 hold buffers, 13 minutes for both. The first iteration of detailed routing took 48 minutes, peaked at 10.0 GB and left 5,823 violations, and the second took 46 minutes, peaked at 10.9 GB and left 1,053. The third left 636 and the ninth none, after 140 minutes of detailed routing. The first sign-off report failed on three bits of ``math_wr_i`` that the unit does not read, as for ``mxu_seq_r2``, and the corrected report passed the build, with 529.5 ps of setup slack at WC and 19.9 ps of hold slack at BC. The build took 2 hours 57 minutes next to one other layout.

Before the packer was split, its build was one piece, ``mxu_pack_r2``, which was never laid out. The 64 conversion lanes do not depend on ROWS, so the unit has 513,487 cells at ROWS = 2, 430,070 of them in the lanes (``make gls-synth-mxu_pack_r2`` on the RTL before the split), and 83,977 without them. Its parts are each under 40,000 cells at ROWS = 2 without a reduced parameter. ``make synth-unit UNIT=<part> UNIT_PARAMS='ROWS 2'`` (no parameter for ``mxu_pack_wq``) gives the figures below, with the port delays of Constraints and no wires. ``make pnr-<build>`` has not finished on any of the three.

.. list-table:: Parts of ``mxu_pack`` at ROWS = 2, WC setup slack, no wires
   :header-rows: 1
   :widths: 18 10 10 8 10 10 10 24

   * - Part
     - Cells
     - Area (um\ :sup:`2`)
     - Ports
     - Register to register
     - Input to register
     - Register to output
     - Worst path
   * - ``mxu_pack_ctrl``
     - 17,503
     - 2,401.3
     - 4,042
     - 1,202.4 ps
     - 798.5 ps
     - 125.8 ps
     - a first stage register through one buffer to ``stage_o``. ``ring_sel_o`` has 394.0 ps, from the record pointer of the beat generator through the record multiplexer and the pair compare, 13 levels.
   * - ``mxu_pack_ring``
     - 37,530
     - 5,066.8
     - 3,086
     - 1,930.9 ps
     - 884.2 ps
     - 649.2 ps
     - ``ring_sel_i`` through the lane select to a slot register
   * - ``mxu_pack_wq``
     - 23,127
     - 3,636.8
     - 4,700
     - 1,723.7 ps
     - 516.9 ps
     - 139.3 ps
     - the tail flag to ``pipe_en_o``. ``spad_gnt_i`` reaches ``last_done_o`` with 393.8 ps, 8 levels.

The three parts have 78,160 cells together, where the unit without its lanes had 83,977 in one synthesis. The register-to-output slack of the control is under the 350 ps wire margin at 262 ports, and that of the write queue at ``pipe_en_o``, all of them driven straight from registers against a 10% share that already counts the wire. The ring is the largest part. Its flip-flops hold the block ring (4,096 bits at ROWS = 2) and the first slot registers of the lanes (2,048 bits), and the lane select of each slot register chooses among the four ring entries and the accumulator's read data. The control and the write queue have more ports than the edges of their dies have places for at 40% utilization with pins two tracks apart (about 3,200 and 4,000, estimated from their cell area), so their builds use 30% utilization and pins one track apart, as ``mxu_unpack_r2_w1_b2`` does.

The first layouts of the control and the write queue started from synthesis on the current RTL with two flow threads each, next to two other layouts, a synthesis and a CI run. ``mxu_pack_ctrl_r2`` placed 19,153 cells with its pins one track apart, added 10 hold buffers in clock tree synthesis and routed globally with no overflow, 13.47% of the resources used and an estimated setup slack of 53.4 ps at WC (hold 15.7 ps), 18 minutes after the start. Its detailed router held 4.4 GB after 8 minutes, 10% into its first iteration with no violation, when the machine had less than 1 GB left, and it was stopped. ``mxu_pack_wq`` was stopped in detailed placement for the same reason, 14 minutes after the start. ``mxu_pack_ring_r2`` has not been started. None of the three has sign-off figures.

The first layout of ``mxu_unpack_r2_w1_b2`` stopped at pin placement, because its 7,908 ports did not fit on the die edge at 40% utilization. At 25% utilization with pins one track apart it passed clock tree synthesis, but its detailed router did not finish. With four threads the router grew to 11.8 GB in its first iteration and was stopped by the kernel's out-of-memory killer while other jobs shared the machine. Run again from the same global route with two threads, its first iteration took 26 minutes, peaked at 12.7 GB and left 9,641 violations, and it was stopped in the second iteration for lack of time.

The figures below point to the router's memory and run time, not to the floorplan. The build was run again to the end of global routing, by the flow's ``grt`` target with the settings of ``make pnr-mxu_unpack_r2_w1_b2`` and two threads, in 37 minutes with no step above 1.3 GB. Global routing used 13.6% of the routing resources with no overflow on any layer (29.6% on M2, 23.3% on M3, 9.4% on M4 and 5.8% on M5) and estimated 549.8 ps of setup slack at WC. The pins fill every track of long stretches of three edges, 2,143 on 103 um of the right edge on M4 and 2,203 and 2,613 on the top and bottom on M5, and 1,313 of them have no load. No 4 um square of the placement, at the edges or inside, is denser than 0.59. The layout holds 39,372 instances: 29,959 cells of the unit's logic with their repair and hold buffers, 6,408 port buffers, 2,232 tap cells, 457 clock tree cells and 316 tie cells.

The detailed router was then run by hand, with two threads and two iterations, on copies of that target's clock tree database cut down to part of the design. Cut to 20 um of the right edge with its 417 ports and their cells, it left 70 violations after the first iteration and none after the second. Cut to the quadrant that holds the densest stretches of the right and top edges (7,356 instances, 1,965 ports), it left 1,809 violations after the first iteration, 0.25 per instance as on the whole design, and 276 after the second. Most of these are end-of-line rules on M2 among the cells, and 48 lie within 3 um of the die edge. That cut peaked at 3.7 GB and took 9 minutes per iteration. The whole design should therefore converge at the rate of the other builds, with the 13 GB and the 26 minutes per iteration measured above.

Two changes to the build were tried in the same way, and neither is kept. The flow's 40% utilization with the pins one track apart on M4 and M6 at the sides and on M5 and M7 at the top and bottom gives 15,496 pin places. With the port buffers also left out (``DONT_BUFFER_PORTS=1``), that build had 32,408 instances and 16% less wire and routed globally with 17.9% of the resources and no overflow (538.7 ps estimated). Its quadrant cut of 8,121 instances left 3,630 violations after the first iteration and 780 after the second, 242 of them within 3 um of the die edge and many at the cuts of V3 to V6, and it peaked at 3.7 GB. Leaving out only the port buffers gave 33,359 instances and 581 hold buffers instead of 143, and global routing used 13.1% of the resources with no overflow and estimated 354.0 ps of setup slack. Its quadrant cut, with the same 1,965 ports and 5,583 instances, left 1,795 violations after the first iteration and 326 after the second, took 22 minutes of processor time against the first cut's 20, and peaked at 3.8 GB against 3.7 GB. The router's memory did not follow the instance count in these cuts, so neither change is expected to bring the detailed routing much below 13 GB.

The port count cannot be reduced by a parameter of the unit, because the port widths come from the package. Each unpacker has eight write ports of 313 bits to the operand file (5,008 ports for both) and eight scratchpad read slots of 128 bits (2,048), and the commands take 512. At one write row the eight write ports of an unpacker carry the same converted row, so 4,864 output ports repeat 608 register bits, and the four idle read slots of each unpacker have no load. The beat buffer needs two beats for its pointers, and ROWS changes neither the converters nor the buffer, so no smaller size keeps every structure of the unit.

The full layout has not been run again. Its detailed routing should need about 13 GB in the first iteration and about 14 GB in the second, where the peak of ``mxu_acc_r2`` rose by a tenth, and about 1.5 to 2 hours with two threads. It needs the machine without another router of that size.

The first layout of ``mxu_spad_b2_d256`` also stopped at pin placement, because its 7,273 ports needed a die edge of 698 um where 40% utilization gave 534 um. At 22% utilization (``make pnr-mxu_spad_b2_d256``) it passed placement and clock tree synthesis and failed in global routing, where one track of overflow on M7 remained after 30 extra iterations (22.9% of the routing resources used, 39,568 nets). Its global routing used 29 minutes of processor time, and its wall time is not given, because the run was paused for part of it to keep the machine within two layouts. Its usage is far below capacity, and ``mxu_acc_r2`` routed without overflow once the platform's 25% derating of every layer was replaced by 15%, so the build line now sets the same derating. With that setting the second attempt passed placement and clock tree synthesis and routed globally with no overflow after 14 extra iterations, 19.95% of the derated resources used. It was stopped for time in the repair after global routing, before detailed routing, so the build has no sign-off figures.

The third attempt ran from synthesis on the current RTL with three flow threads, next to two other layouts. It placed 36,912 cells, added 48 hold buffers in clock tree synthesis and routed globally with no overflow, 19.95% of the derated resources used and an estimated setup slack of 91.1 ps at WC (hold 11.7 ps), 1 hour 41 minutes after the start. Its detailed router then grew to 15.8 GB in 24 minutes and was 30% into its first iteration with 3,324 violations, when less than 0.5 GB of the machine's memory was left, and it was stopped. The build needs more than 16 GB for detailed routing, and it has no sign-off figures.

The first layout of ``mxu_srcrf_r2_a1_e4`` ran at 15% utilization with its pins one track apart, because its 11,108 ports need about 14,000 pin places. It passed pin placement and global routing, with 7.94% of the routing resources used and no overflow. Its detailed router reached 9.4 GB after 6.5 minutes beside the detailed router of ``mxu_acc_r2`` and was stopped to keep the machine's memory, so the build has no sign-off figures. The second attempt ran from synthesis on the current RTL with three flow threads, next to two other layouts, and placed 37,733 cells. Global routing ended with no overflow and 7.95% of the resources used, with an estimated setup slack of 691.1 ps at WC and 21.2 ps of hold slack at BC, 1 hour 55 minutes after the start. Its detailed router was stopped after 10 minutes, at the start of its first iteration, together with the one of ``mxu_spad_b2_d256``, to free the machine's memory, so the build has no sign-off figures.

``mxu_fwd_sel_row`` times the select's side of the Dst path with the port delays above, so that its layout and the one of ``mxu_combine`` together cover the path from the launching register to the accumulate register of stage A, with the setup uncertainty counted once. The worst path at WC after routing runs from ``wr_data_i`` through the and-or level to ``dst_o`` (78.8 ps of slack, the path printed by ``make pnr-mxu_fwd_sel_row``), so the select delivers its outputs within the combiner's 500 ps. The wires between the select, the combiners and ``mxu_acc`` inside the math array, and the math array's own control copies, are not laid out.

The builds ran three or four at a time on a shared 6-core machine next to simulations and a CI run. ``mxu_pack_conv``, ``mxu_fwd_sel_row`` and the later builds ran one at a time with three or four flow threads on a shared 8-core machine, next to one or two other layouts. The layouts on this release's RTL ran with three flow threads, two at a time, next to simulations.

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Build
     - Cells after synthesis
     - State
   * - ``mxu_csr_r2``
     - 9,806
     - Passed on this release's RTL, figures below.
   * - ``mxu_seq_r2``
     - 5,051
     - Passed on this release's RTL, figures below.
   * - ``mxu_cmd_r2``
     - 28,622 (8 macros)
     - Passed on the current RTL, figures below.
   * - ``mxu_dma``
     - 40,390
     - Passed, figures below. The layout predates the scratchpad turn of this release's mxu_dma, which now passes only once the selected path's beat is granted (40,878 cells in ``make gls-mxu_dma``). Its layout on this release's RTL was stopped in detailed routing, see above.
   * - ``mxu_lane``
     - 9,000
     - Passed, figures below.
   * - ``mxu_combine``
     - 8,841
     - Passed at the second attempt, figures below.
   * - ``mxu_acc_r2``
     - 12,347 (32 macros)
     - Passed on this release's RTL with a 3 um x halo, a 5 um core margin and its routing layers derated by 15%, figures below.
   * - ``mxu_pack_ctrl_r2``
     - 17,503
     - Routed globally with no overflow at the first attempt, detailed routing stopped for memory, see above.
   * - ``mxu_pack_ring_r2``
     - 37,530
     - Not run. Synthesized with ``make synth-unit``, see above.
   * - ``mxu_pack_wq``
     - 23,127
     - Stopped in placement for memory at the first attempt, see above.
   * - ``mxu_pack_conv``
     - 6,826
     - Passed, figures below.
   * - ``mxu_fwd_sel_row``
     - 5,806
     - Passed, figures below.
   * - ``mxu_unpack_r2_w1_b2``
     - 36,449
     - Not finished. Detailed routing was stopped by the out-of-memory killer at the first attempt and for lack of time at the second, see above. Synthesized with ``make synth-unit``. Without wires, the worst register-to-register slack at WC is 1,294.6 ps and the worst hold slack at BC is 5.7 ps. The top-level testbench builds the engine with an unpack unit of these sizes when ``MXU_UNPACK_WR_ROWS=1 MXU_UNPACK_BUF_BEATS=2`` are set, and ``test_gemm_random`` and ``test_fp8_scaled_steps`` pass on it at ROWS = 2, and ``test_formats``, ``test_unpack_a_before_b``, ``test_gemm_64_bf16``, ``test_format_pass_change`` and ``test_random_forwarding`` at ROWS = 8.
   * - ``mxu_srcrf_r2_a1_e4``
     - 36,666
     - Passed pin placement and global routing at both attempts, detailed routing stopped for memory at both, see above.
   * - ``mxu_spad_b2_d256``
     - 30,196 (2 macros)
     - Failed in global routing with one track of overflow at the first attempt. The second and third attempts routed globally with no overflow. The second was stopped before detailed routing and the third in its first iteration of detailed routing at 15.8 GB, see above.

The sign-off figures of the passed builds, from ``build/pnr/<build>.summary`` of ``make pnr-<build>``, are below. The row of ``mxu_dma`` comes from its layout on the RTL before this release. Cells exclude fill, tap and decap cells. Area is that of the cells and macros. Slack and TNS are in ps.

.. list-table::
   :header-rows: 1
   :widths: 16 8 9 9 10 10 10 10 6 12

   * - Build
     - Cells
     - Area (um\ :sup:`2`)
     - Die (um\ :sup:`2`)
     - WC setup WNS / TNS
     - WC hold WNS / TNS
     - BC setup WNS / TNS
     - BC hold WNS / TNS
     - DRC
     - Unrouted nets
   * - ``mxu_csr_r2``
     - 11,229
     - 1,391.4
     - 3,446.9
     - 348.2 / 0
     - 21.5 / 0
     - 1,046.9 / 0
     - 12.0 / 0
     - 0
     - 0
   * - ``mxu_cmd_r2``
     - 30,841 (8 macros)
     - 5,978.9
     - 14,709.3
     - 85.7 / 0
     - 29.3 / 0
     - 563.2 / 0
     - 5.1 / 0
     - 0
     - 0
   * - ``mxu_dma``
     - 40,772
     - 5,802.5
     - 14,480.5
     - 694.1 / 0
     - 31.6 / 0
     - 826.6 / 0
     - 14.5 / 0
     - 0
     - 0
   * - ``mxu_seq_r2``
     - 5,966
     - 804.4
     - 2,034.6
     - 682.7 / 0
     - 9.2 / 0
     - 821.8 / 0
     - 7.8 / 0
     - 0
     - 0
   * - ``mxu_acc_r2``
     - 22,017 (32 macros)
     - 9,881.8
     - 26,001.2
     - 529.5 / 0
     - 35.0 / 0
     - 746.9 / 0
     - 19.9 / 0
     - 0
     - 0
   * - ``mxu_lane``
     - 8,871
     - 1,132.3
     - 3,026.7
     - 293.6 / 0
     - 18.2 / 0
     - 1,030.4 / 0
     - 9.7 / 0
     - 0
     - 0
   * - ``mxu_combine``
     - 8,662
     - 1,021.9
     - 2,744.9
     - 49.7 / 0
     - 58.6 / 0
     - 1,070.5 / 0
     - 20.6 / 0
     - 0
     - 0
   * - ``mxu_pack_conv``
     - 6,538
     - 743.6
     - 2,074.1
     - 104.5 / 0
     - 34.7 / 0
     - 914.1 / 0
     - 17.4 / 0
     - 0
     - 0
   * - ``mxu_fwd_sel_row``
     - 7,270
     - 979.1
     - 2,303.5
     - 78.8 / 0
     - 37.6 / 0
     - 168.0 / 0
     - 17.3 / 0
     - 0
     - 0

The wall time below is that of ``make pnr-<build>``, and the peak memory is the largest of its flow steps, which was the detailed router every time.

.. list-table:: Run time and memory of the layouts on this release's RTL
   :header-rows: 1
   :widths: 28 24 24 24

   * - Build
     - Wall time
     - Detailed routing
     - Peak memory
   * - ``mxu_seq_r2``
     - 41 min
     - 31 min
     - 2.7 GB
   * - ``mxu_csr_r2``
     - 54 min
     - 38 min
     - 4.0 GB
   * - ``mxu_acc_r2``
     - 2 h 57 min
     - 2 h 20 min
     - 10.9 GB
   * - ``mxu_cmd_r2``
     - 2 h 17 min
     - 1 h 4 min
     - 10.8 GB

Gate-level results
------------------

The reset checks below ran on netlists synthesized in a clean build folder, on a machine shared with two layouts and other simulations. Every build passed, ``mxu_pack_r2`` included with ``spad_we_o`` in its list. A reset check passed when every listed output was unknown before reset and known on all 32 sampled edges after it. Cells are those of the synthesized netlist, macros included. Synthesis is the wall time of the flow's two yosys steps, as their logs give it. Check is the wall time of ``make gls-<build>`` with its netlist already synthesized. The netlists that the gate-level GEMM also uses were synthesized once, by ``make gls-units``, and the reset checks ran on the same files.

Both checks ran before the last changes to the RTL, which move constants into the packages, rename local signals and change assertions. The netlists of ``mxu_csr_r2``, ``mxu_cmd_r2``, ``mxu_seq_r2``, ``mxu_dma``, ``mxu_acc_r2``, ``mxu_lane``, ``mxu_combine``, ``mxu_pack_conv``, ``mxu_fwd_sel_row`` and ``mxu_math_array_r2`` were synthesized again after those changes and are identical to those of the runs apart from their source line attributes, so the runs were not repeated. The sources of the other netlists changed only by the new package constants, and they were not synthesized again. Later renames of local signals leave the netlists of ``make synth-unit UNIT=mxu_dma`` and ``UNIT=mxu_combine`` (ASAP7, default parameters) unchanged, with the same cells per type and the same connections once the old names are mapped to the new ones. The netlists of ``make synth-unit UNIT=mxu_unpack`` at the sizes of ``mxu_unpack_r2_w1_b2`` and of ``mxu_unpack_r2_bb`` (conversions as black boxes) are identical before and after the later renames in the unpacker and the move of its beat and walk types out of a class, with the beat record now passed to the address generator as a type parameter, apart from source line attributes and the renamed registers. The netlists of ``make synth-unit UNIT=mxu_csr UNIT_PARAMS='ROWS 2'`` and of ``UNIT=mxu_seq`` at the same size are identical, apart from source line attributes, before and after the package gained its named tag width and the granule address width derived from the granule size.

The registered refill decision of ``mxu_cmd`` came after both runs. On its RTL, ``make gls-mxu_cmd_r2`` passed with a netlist of 28,622 cells (8 macros), all 12 listed outputs known after reset, and ``make gls-unit-cmd`` passed the gate-level GEMM with that netlist (483 s to build, 7 s to run). The DMA unit's scratchpad turn was changed after both runs as well, so that the turn follows a beat that is presented alone and waits when the other path arrives. On that RTL ``make gls-mxu_dma`` passed with a netlist of 40,867 cells, all 12 listed outputs known after reset (67 s with synthesis), and ``make gls-unit-dma`` passed the gate-level GEMM (185 s to build, 4 s to run). The packer's parts were checked after its split, as given below. The tables below keep the figures of the earlier runs.

.. list-table:: ``make gls-<build>``
   :header-rows: 1
   :widths: 24 16 12 10 38

   * - Build
     - Cells
     - Synthesis
     - Check
     - Result
   * - ``mxu_csr_r2``
     - 9,806
     - 39 s
     - 8 s
     - Passed, 6 outputs
   * - ``mxu_cmd_r2``
     - 21,243 (8 macros)
     - 128 s
     - 11 s
     - Passed, 12 outputs
   * - ``mxu_seq_r2``
     - 5,051
     - 27 s
     - 4 s
     - Passed, 7 outputs
   * - ``mxu_dma``
     - 40,878
     - 54 s
     - 18 s
     - Passed, 12 outputs
   * - ``mxu_acc_r2``
     - 12,347 (32 macros)
     - 17 s
     - 6 s
     - Passed, 2 outputs
   * - ``mxu_pack_r2``
     - 513,487
     - 3,183 s
     - 153 s
     - Passed, 7 outputs
   * - ``mxu_lane``
     - 9,000
     - 66 s
     - 4 s
     - Passed, 1 output
   * - ``mxu_combine``
     - 8,841
     - 81 s
     - 4 s
     - Passed, 1 output
   * - ``mxu_pack_conv``
     - 6,826
     - 54 s
     - 3 s
     - Passed, 1 output
   * - ``mxu_fwd_sel_row``
     - 5,806
     - 12 s
     - 3 s
     - Passed, 3 outputs
   * - ``mxu_unpack_r2_w1_b2``
     - 36,449
     - 350 s
     - 20 s
     - Passed, 22 outputs
   * - ``mxu_srcrf_r2_a1_e4``
     - 36,666
     - 57 s
     - 23 s
     - Passed, 3 outputs
   * - ``mxu_spad_b2_d256``
     - 30,196 (2 macros)
     - 65 s
     - 23 s
     - Passed, 7 outputs

``mxu_pack_r2`` is synthesized in one piece. Its synthesis peaked at 1.7 GB and its Icarus run at 5.1 GB. Its synthesis figure includes about 80 s in which the virtual machine was paused. Of the 513,487 cells, 430,070 are in the 64 conversion lanes, whose number does not depend on ROWS, and 83,417 in the rest of the unit, 23,981 of them in the write queue (``mxu_pack_wq``). An earlier run of the check, before the write flag at the head of the write queue was reset, failed on ``spad_we_o``, which was unknown on all 32 sampled edges after reset while every other listed output was known. The flag is control state, so it is now reset and ``spad_we_o`` is checked.

The parts of the packer were checked after the split. Each ``make gls-<build>`` synthesized its netlist first, next to other synthesis and simulation jobs on the shared machine, and every check passed. Target is the wall time of the whole target, synthesis included.

.. list-table:: ``make gls-<build>`` of the packer's parts
   :header-rows: 1
   :widths: 24 16 12 10 38

   * - Build
     - Cells
     - Synthesis
     - Target
     - Result
   * - ``mxu_pack_ctrl_r2``
     - 17,503
     - 75 s
     - 99 s
     - Passed, 6 outputs
   * - ``mxu_pack_ring_r2``
     - 37,530
     - 102 s
     - 136 s
     - Passed, 1 output
   * - ``mxu_pack_wq``
     - 23,127
     - 91 s
     - 118 s
     - Passed, 5 outputs

``make gls-unit-pack`` then ran the gate-level GEMM with the netlists of the three parts (17,503, 37,530 and 23,127 cells) and 64 instances of ``mxu_pack_conv`` (6,826 cells each), 515,024 cells in all, and ``mxu_pack`` as RTL. It passed, with the 4,194,304 bytes of AXI memory, the scratchpad and the accumulator equal to the model, in 254 cycles of GEMM as before the split. The build took 375 s and the run 7 s, with the netlists already synthesized. Its first attempt stopped in Verilator on the parameter overrides of ``mxu_pack`` on its parts, which ``syn/gls/netlist.vlt`` now waives as it does those of ``mxu_top``.

``make gls-units GLS_BUILD_JOBS=2`` ran as one target in the same build folder and passed. It took 6,609 s (1 h 50 min) of wall time, every synthesis included, on a machine shared with two layouts and other simulations at a load of 7 to 18 on 8 cores. For its first hour the reset checks of the reduced builds and the synthesis of ``mxu_pack_r2`` ran beside it. In every run the 4,194,304 bytes of AXI memory that the model defines, the stored result included, were equal to the model. The GEMM takes 254 cycles from the first command to the last store, and the test 424 cycles with reset and checks.

Cells are those of the unit in the engine, with every instance of a black-box module counted. Synthesis is the wall time of the flow's yosys steps for the unit's netlists. Build covers the hierarchical blocks, Verilator and the C++ compiler with two jobs, and Run is the simulation, both as printed by the run. The ``cmd`` build figure, and so the wall time of the target, includes the same 80 s pause.

.. list-table:: ``make gls-units``
   :header-rows: 1
   :widths: 13 39 10 9 7 22

   * - Unit
     - Netlists (cells)
     - Synthesis
     - Build
     - Run
     - Result
   * - ``csr``
     - ``mxu_csr_r2`` (9,806)
     - 39 s
     - 317 s
     - 10 s
     - Passed
   * - ``cmd``
     - ``mxu_cmd_r2`` (21,243, 8 macros)
     - 128 s
     - 370 s
     - 4 s
     - Passed
   * - ``dma``
     - ``mxu_dma`` (40,878)
     - 54 s
     - 187 s
     - 3 s
     - Passed
   * - ``spad``
     - ``mxu_spad_bb`` (64,844), 32 x ``mxu_spad_bank`` (1,466), 34 x ``mxu_spad_rdret`` (7,929), 381,342 in all
     - 232 s
     - 790 s
     - 10 s
     - Passed
   * - ``unpack``
     - ``mxu_unpack_r2_bb`` (104,928), 16 x ``mxu_unpack_conv`` (6,639), 211,152 in all
     - 506 s
     - 625 s
     - 8 s
     - Passed
   * - ``srcrf``
     - ``mxu_srcrf_r2_bb`` (62,311), 2 x ``mxu_srcrf_bank_r2`` (122,245), 306,801 in all
     - 230 s
     - 1,164 s
     - 8 s
     - Passed
   * - ``seq``
     - ``mxu_seq_r2`` (5,051)
     - 27 s
     - 189 s
     - 6 s
     - Passed
   * - ``math_array``
     - ``mxu_math_array_r2`` (14,464), lanes and combiners RTL
     - 30 s
     - 200 s
     - 6 s
     - Passed
   * - ``lanes``
     - 64 x ``mxu_lane`` (9,000), 32 x ``mxu_combine`` (8,841), 858,912 in all
     - 147 s
     - 196 s
     - 8 s
     - Passed
   * - ``acc``
     - ``mxu_acc_r2`` (12,347, 32 macros)
     - 17 s
     - 176 s
     - 6 s
     - Passed
   * - ``pack``
     - ``mxu_pack_r2_bb`` (83,913), 64 x ``mxu_pack_conv`` (6,826), 520,777 in all
     - 285 s
     - 403 s
     - 6 s
     - Passed

The ``srcrf`` run is the longest, and most of its build is Verilator and the compiler on the bank block. An earlier run with one compile job beside two layouts was stopped by the 1,200 s limit that ``make gls-unit-<unit>`` then had, while the bank's C++ was still compiling, so the limit is now 2,400 s (``GLS_UNIT_TIMEOUT`` in ``syn/flow.mk``).

Before the netlist modules were verilated as hierarchical blocks, the same runs built the engine flat. ``csr``, ``cmd``, ``dma``, ``seq``, ``math_array`` and ``acc`` passed that way too, in 138 s to 312 s of build. ``lanes`` and ``pack`` stopped at the 6 GB limit after 100 s and 400 s (``lanes`` reached 8.9 GB after 160 s of processor time without the limit), and ``srcrf`` was still in Verilator at 4.2 GB when the 1,200 s limit stopped it. Keeping the netlist modules from being inlined (``no_inline``) did not help, because Verilator still copies their logic per instance: a test top with four lanes took 45 s and 0.50 GB to verilate, against 15 s and 0.22 GB for one, and 13 s and 0.22 GB for four as hierarchical blocks.

A fault put into a netlist is found by the run. With one AOI21 cell of ``mxu_acc_r2``, in the logic of bit 5 of the packer's read data, changed to an OAI21, the ``acc`` run (flat build) failed with 10 mismatching words of the result, each with bit 5 set where the model has it clear. With one XOR2 cell of ``mxu_lane`` changed to an XNOR2, the ``lanes`` run with its hierarchical blocks failed with 362 mismatching words. Both faulty netlists were copies run by hand with ``syn/gls/test_gls_top.py``, and the target runs none of them.
