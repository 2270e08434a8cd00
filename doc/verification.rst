Verification
============

Sombor-MXU is verified against a transaction-level Python reference model written from this specification (dv/model). The cocotb testbenches drive the RTL in Verilator, compare every result with the model or with an independent implementation (NumPy, ml-dtypes), and run with the RTL's concurrent assertions enabled (``--assert``). SymbiYosys proves the invariants that simulation reaches least easily, and Verilator measures line and branch coverage of the RTL.

Testbenches
-----------

Each testbench is a pytest entry point that builds one Verilator model through dv/mxu_runner.py and runs its cocotb tests. ``make test`` runs all of them, and ``pytest dv/tests/unit/cmd`` runs one.

The top-level tests are built at ROWS = 8 unless MXU_TOP_ROWS names another size. A test that fixes its own size (test_corners.py, test_datamove.py and the cases of the tests parametrized at ROWS = 2 and 8) is built at that size whatever the variable holds. The runner sets MXU_TOP_ROWS in each simulation to the ROWS of the model that runs, over the caller's value, and MxuEnv fails a test at its start when its model or its command streams have another ROWS than the build. The model tests of dv/tests/unit/model size their command streams for their own model of ROWS = 8, whatever the variable holds.

The reference model keeps its scratchpad and accumulator images through a reset, as the Clock and reset section keeps the RAMs. It runs the pushed commands only when a test waits for idle, so a reset may have cut any command pushed since, and everything that such a command writes in the scratchpad, the accumulator or AXI memory becomes undefined in the model. An undefined byte or block is not compared. MxuEnv compares the accumulator by packing a whole half into the scratchpad and storing it, and it compares every block that this pack reads and the model holds. A half is packed again at a check only if the model has changed it, if a reset came since its last dump, or at the final check of a test.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Testbench
     - Design under test
     - What the tests cover
   * - dv/tests/unit/model
     - reference model only
     - Command layouts, input and output conversions against ml-dtypes, and the arithmetic model against mxu_arith_scalar and against mxu_arith_exact, a checker that applies each rounding step of the Numerics chapter to exact rational values. The stimulus of the second comparison must meet a tie in every rounding step, a lane underflow, an empty lane, a cancellation, an overflow and a flush. A reset must keep the model's RAM images and clear its operand file, semaphores and status, and it must make undefined exactly what the commands pushed since the last run write, as a copy of the model that runs them shows.
   * - dv/tests/unit/cmd
     - mxu_cmd
     - Push order in every list, pool reservation and full pool, every refusal reason and a fuzz of illegal fields, back-to-back starts (also when an engine drops ready in the middle of a stream), math and another list (or all four others) starting a command every cycle together, semaphore posts and waits from every engine and the host in one cycle at values 0, 1, max - 1 and max, host writes racing engine requests, and random traffic checked against the model each cycle.
   * - dv/tests/unit/csr
     - mxu_csr
     - The clearing of OVF_COUNT and FLUSH_COUNT by a register write, with results counted in the setup cycle of that write, in the setup cycle of another register's write and after the write. The rule can only be tested at the register block, because at the top level no stimulus places a result in one chosen cycle of an APB transfer. command_path_requests sends 60 random DOORBELL, SEM and SEM_POST writes between restagings of random CMD words to a command path that answers after one to three cycles and refuses 30% of the requests. Each write must send exactly one request, whose command or semaphore fields must equal the staged words or the written fields at the request and at the answer, must answer PSLVERR exactly when refused, and a refused push must leave its reason in PUSH_STATUS. dma_error_log sends bursts of up to 11 DMA error records and pops and clears the log, some pops with a record in their setup cycle, and compares DMA_ERR_STATUS and the oldest record with a model of the log after every step.
   * - dv/tests/unit/spad
     - mxu_spad
     - Read latency, bank conflicts, round-robin fairness, write then read, address wrap past the configured depth, random traffic from all four requesters that presents every ungranted granule again unchanged until it is granted, and a reset in mid-traffic, each with the full 32 banks and again with the two banks of the layout build.
   * - dv/tests/unit/srcrf
     - mxu_srcrf (ROWS = 2)
     - Both operand regions written by rows, columns and B rows, then read and refilled in turn, with the free, next-free and ready flags compared every cycle and every read operand compared with the written one. It runs at the default element width and at the layout build's (one A tile, 4-bit elements, whose upper operand bits read as zero).
   * - dv/tests/unit/math
     - mxu_math_array (ROWS = 8)
     - Reset with an idle and with a busy pipeline, directed arithmetic corners, single rounding into a BF16 accumulator, random instructions over every operation, format pair and phase into shared blocks, back-to-back chains into one block that exercise forwarding at distances 1 to 9 with special values fed forward, and the error bound over 10,000 random blocks at one to four passes (run in four shards).
   * - dv/tests/unit/math/test_math_bound16.py
     - mxu_math_array (ROWS = 8)
     - The error bound of BF16 and FP16 accumulators (Numerics chapter, section Error bound), to nearest and stochastically, after each of passes 1 to 4 of a four-pass command, against float64 NumPy. Its 10,000 random blocks are split evenly between the four cases and run in four shards, and MXU_BOUND16_BLOCKS sets another count. The stochastic instructions of a shard follow one reseed. EXP8 blocks alternate between BF16 and TF32 significands, with exponent windows of random width up to 40. FP16 operand exponents lie between 14 and 20 and FP16 Dst values below 2^15, which keeps every lane exponent at 1 or more in phase 3 and every sum below the clamp. Every rounding step rounds to a power of two, so all terms and results of a datum are multiples of the finest grid of its products and Dst value, and a datum whose grid is at least the flush limit never flushes, as no EXP8 datum does. Any other datum is left out from the first pass after which it could flush, that is, whose exact sum of the Dst value and the partial products so far lies within the rounding bound of the pass's unrounded sum from the flush limit of 2^-14. The left-out datums are counted. Every result is also compared with the model, with R from the bench's copy of the generators, and the worst ratio of error to bound is printed per case and pass count.
   * - dv/tests/top
     - mxu_top in mxu_tb_top
     - End-to-end GEMM and element-wise streams, the utilization target, unpack ordering, resets in mid-traffic and after drain, DMA errors, the register map and the format conversions.
   * - dv/tests/top/test_datamove.py
     - mxu_top in mxu_tb_top
     - DMA round trips of random 2-D shapes and strides with random stalls on every AXI channel, the burst split of every request (INCR, 32-byte beats, at most 16 beats, 4 KiB splits, WSTRB and WLAST) checked by a monitor at the ports, exactly 16 bursts outstanding per direction with responses held, loads and stores in flight together, errors on concurrent loads and stores up to a log overflow, and pack outcomes at the format edges (NaN, infinity, FP16 exponent 31, a BF16 slot with a nonzero low half) against ml-dtypes.
   * - dv/tests/top/test_datamove_spec.py
     - mxu_top in mxu_tb_top, ROWS = 2 and 8
     - Rules of the DMA, AXI manager and Scratchpad banks sections, each checked against the Interface chapter or the model. A monitor checks in every cycle that a VALID on AR, AW or W that waits for READY stays high with its payload unchanged. test_axi_handshake_rules pushes stores while AWREADY is held low, which must not keep W beats back, and while WREADY is held low, which must not keep AW requests back, and then holds each channel in turn for 300 cycles amid random stalls. test_directions_independent holds R while a store follows a load, and B while a load follows a store. The later command must answer all its bursts while the earlier one keeps exactly 16 outstanding, and it must not post, set LAST_TAG or raise done before the earlier one completes. Four stores behind a held load that fails, two of them failing too, must post, set LAST_TAG and log nothing until the load completes, and the records must then follow in queue order. With R and B held together, both directions must reach 16, and with run cleared STATUS must not read quiet until every burst is answered. test_load_store_granules runs a load and a store of the same granules in twelve rounds without a semaphore, one of them slowed and the store walking upwards or downwards. Every stored granule must hold its old value or the loaded one, and at least four rounds must store both. test_unpack_stride_rates runs each unpacker alone in FP32, BF16 and INT8 at every value of (row_stride / 16) mod 32, some of them transposed, and unpacker A in E4M3 at every value of the full-rate table, with a scale_addr that keeps the scale granules of each group of four rows clear of the banks of the group, for 1 and 5 steps. The four extra steps must take no more busy cycles than the full-rate table allows, or one row per cycle at the other strides, and PERF[12] must stay 0. The table itself is checked against the bank rule. test_requester_alone runs loads, stores, both together, unpacker B and packs alone at row strides that share banks, which must count no conflict, and two requesters on the same banks, which must count some. A long load and a long store started together without AXI stalls must then move about one beat per cycle between them, at least 0.48 beats per cycle each, as the DMA's requester serves them in turns. test_dma_wrap_records runs loads and stores whose rows pass 2^48 within a row or through the stride, with errors after the wrap, and every record must hold the wrapped AxADDR. test_dma_random_stream queues four batches of 24 loads and stores of random shapes, alignments and strides with run clear, each on bytes of its own, under random stalls per channel. About a sixth of them answer SLVERR or DECERR on one beat. Every burst, every byte and every error record is compared with the model, and PERF[11] must grow by the bytes of each batch, failed commands included. test_unpack_random_layouts fills the scratchpad with bytes that read as finite values in every format, and then runs twelve rounds of both unpackers in every input format with random addresses, row, slot and step strides (0, multiples of 512 bytes and any other), slots, one or two steps and transposition, each step read back element by element through ELWADD into an accumulator half of its own and compared with the model.
   * - dv/tests/top/test_soak.py
     - mxu_top in mxu_tb_top
     - A double-buffered tile program of random MATMUL and element-wise jobs on all four engines at once, in four shards with their own seeds and stall rates per AXI channel. DMA loads K chunks of A and B into one of two scratchpad buffers while the unpackers read the other, math accumulates the chunks in alternating accumulator halves, and pack and a DMA store drain each job while the next one computes. Every dependency is carried by a semaphore. Formats, passes, accumulator formats (changed between the chunks of some jobs), output formats, transposition, slots, row groups, strides and shapes are random. The lists are first filled with run clear up to the first refused push, which the pool rule must predict together with every QUEUE and POOL reading. Every later push must be accepted whenever QUEUE.room read at least 1 just before it. Semaphore maxima are random (1, 2 or 15), so completions also wait for their posts. Run is also cleared every sixteen pushes, and the list counts must then stay still. STATUS.quiet must follow unless a DMA post may find its semaphore at max, which a consumer could only relieve after run is set again. LAST_TAG of every list is sampled throughout and must move forwards in list order. Results, STICKY and the overflow and flush counts are compared with the model, and STATUS, every SEM, LAST_TAG, IRQ_STATUS, irq, PERF[0], PERF[2], PERF[11] and the order of the busy counters are checked after the program. test_compute_0 and test_compute_1 run the same checks on a program that unpacks straight from preloaded operand images, so that math issues back to back. Each job has one to four math commands into the same blocks, each with its own operand format, accumulator format and pass count, and DMA loads and stores run beside them on scratchpad areas of their own. The first fifteen loads each wait on a semaphore that the host posts at random times. test_register_rules checks writes refused for their strobes (DOORBELL, SEM_POST, STICKY, IRQ_STATUS, PERF_CLEAR and DMA_ERR_POP), which must have no effect, and unaligned reads, which must return 0. It pushes illegal commands to full lists and to a full pool, and 400 fuzzed commands whose reasons must match the model's checks, with the capture rule of ILLEGAL, PUSH_STATUS and the illegal interrupt checked after each. It also raises the numeric interrupt again while its STICKY bit is set, and checks PERF_CLEAR. test_perf_dma_bytes checks PERF[11] after loads and stores with half-used beats and 4 KiB splits.
   * - dv/tests/top/test_corners.py
     - mxu_top in mxu_tb_top
     - Numeric corners through the whole engine, every accumulator slot compared bit for bit with the model: ties in lane, combiner and Dst alignment, BF16 sums one ulp off the correctly rounded sum (ELWADD and MATMUL), lane exponents at 0 and wrapped past 512, FP16 results at exponent 31 and clamped, read back at distances 1 to 4 and from the RAM, changes of pass count and of slot format between two accumulations at distances 1 to 5, an infinity, a flush and an INT32 saturation read at distance 1, pack reads held while math rewrites the same block, one instruction per cycle into one block with no hazard stall, and a random stream of small commands that takes every Dst distance from 0 to 4. Each stream is replayed datum by datum with mxu_arith_scalar, which must agree with the model and must show that the stream reaches its corners, and the probes of mxu_tb_top must show the intended Dst distances.
   * - dv/tests/top/test_spec.py, test_reserved_bits
     - mxu_top in mxu_tb_top
     - A GEMM from AXI memory and back, with an extra pack, whose every command is pushed with all reserved bits set, PPROT at 7 and a DOORBELL value of all ones. Results and LAST_TAG must equal those of the clean commands in the model.
   * - dv/tests/top/test_spec.py, test_address_wrap
     - mxu_top in mxu_tb_top
     - Loads and stores across 2^48 and with an AXI stride above 2^31, rows across the end of the scratchpad, and a BF16 and an FP8 GEMM whose tiles and output rows run across that end. A monitor checks every AxADDR and AxLEN against the burst rules.
   * - dv/tests/top/test_spec.py, test_irq_every_list
     - mxu_top in mxu_tb_top
     - A command with irq on each of the five lists, IRQ_STATUS.done and LAST_TAG of every list, irq_o for each enable bit alone, W1C of one bit at a time, STATUS with commands queued and run clear, CMD after a push, and commands without irq.
   * - dv/tests/top/test_spec.py, test_irq_latency
     - mxu_top in mxu_tb_top
     - The cycle in which irq_o follows ten writes of IRQ_ENABLE and IRQ_STATUS.
   * - dv/tests/top/test_spec.py, test_elementwise_formats
     - mxu_top in mxu_tb_top
     - ELWMUL, ELWADD and ELWSUB into BF16, FP16 and INT32 accumulators with random row groups, strides and passes, accumulating over several commands.
   * - dv/tests/top/test_spec.py, test_pack_reinterpreted
     - mxu_top in mxu_tb_top
     - FP32 slots of exponents 1 to 254 read as every slot format and packed to every output with and without relu, INT32 to INT8 with multipliers at their limits and every shift from 0 to 63, against an independent reference. Outputs that cannot saturate, FP16 infinities among them, must raise neither pack_sat nor the numeric interrupt.
   * - dv/tests/top/test_spec.py, test_numeric_events
     - mxu_top in mxu_tb_top
     - Each event of STICKY bits 0, 1, 2, 6, 7 and 8 alone and twice, which must set only its own STICKY bit and raise IRQ_STATUS.numeric and irq_o each time.
   * - dv/tests/top/test_spec.py, test_push_limits
     - mxu_top in mxu_tb_top
     - 121 pushes at the limits of every checked field and with several faults at once, each reason taken from the push validation table and compared with the model, with ILLEGAL and PUSH_STATUS read after every refusal.
   * - dv/tests/top/test_spec.py, test_dma_error_beats
     - mxu_top in mxu_tb_top
     - Error responses on the last beat of a row's last burst, after a 4 KiB split, on two beats of one burst, in two bursts with different responses, on stores and at addresses above 2^32. Every record is checked, and pops of an empty log must leave it empty.
   * - dv/tests/top/test_spec.py, test_error_drain
     - mxu_top in mxu_tb_top
     - A load and a store that fail on their first burst, with R beats and B responses slowed, must keep STATUS.idle low until every burst is answered.
   * - dv/tests/top/test_spec.py, test_dma_exokay
     - mxu_top in mxu_tb_top
     - EXOKAY on first, middle and last R beats and on B responses, which must count as success beside one SLVERR.
   * - dv/tests/top/test_spec.py, test_semaphore_limits
     - mxu_top in mxu_tb_top
     - Posts held at a max of 2 and of 15, released by the wait of another engine and by host writes of SEM with and without room, refused host posts, a wait on a semaphore at 0, and PERF[6] counting while a post is held.
   * - dv/tests/top/test_spec.py, test_semaphore_priority
     - mxu_top in mxu_tb_top
     - Waits of all five engines on one semaphore, granted in the order DMA, unpacker A, unpacker B, math and pack as a host write and then host posts make room.
   * - dv/tests/top/test_spec.py, test_perf_program
     - mxu_top in mxu_tb_top
     - PERF[0] to PERF[13] after short programs with a semaphore wait of math (with run clear and set), a bank wait, an accumulator format change with and without clear, changes of operand format and pass count, five MATH commands back to back from a valid bank, and a load alone. PERF[1] must equal PERF[2] + PERF[3] + PERF[5] + PERF[13] after every program, and the back-to-back commands must give the PERF[1], PERF[2] and PERF[13] counts that the Interface chapter derives.
   * - dv/tests/top/test_spec.py, test_dma_limits
     - mxu_top in mxu_tb_top
     - The largest row (65,520 bytes), an AXI stride of 0 and a scratchpad stride that wraps downwards, for loads and stores, with PERF[11] and every burst checked.
   * - dv/tests/top/test_spec.py, test_stride_conflicts
     - mxu_top in mxu_tb_top
     - Unpacks in every input format, some transposed, with row strides that put rows into the same banks, overlap them or repeat one row, and packs of two column blocks with dense, bank-sharing and wrapping row strides.
   * - dv/tests/top/test_spec.py, test_field_limits
     - mxu_top in mxu_tb_top
     - Operand slots filled by two unpack commands each, MATMUL and element-wise tile, block and accumulator indices that wrap, the largest pack (32 x 32 blocks) and an INT8 pack of four column blocks whose scale words run across the end of the scratchpad.
   * - dv/tests/top/test_spec.py, test_reset_state
     - mxu_top in mxu_tb_top
     - Every register's reset value after a reset that follows activity, the scratchpad and accumulator contents kept across it, the operand file at bank 0 with no valid region after it, and PREADY in the first access cycle of every ordinary access.
   * - dv/tests/top/test_spec.py, test_run_clear
     - mxu_top in mxu_tb_top
     - Run cleared while a load runs and math waits for operands. The load finishes, the queued loads and a waiting unpacker do not start, STATUS reads quiet without idle, and setting run again completes the stream.
   * - dv/tests/top/test_spec.py, test_reset_async
     - mxu_top in mxu_tb_top
     - Every valid, ready and irq output low 200 ps after rst_ni falls, before any clock edge, with a store and a load held on W and AR.
   * - dv/tests/top/test_spec.py, test_dma_completion_order
     - mxu_top in mxu_tb_top
     - A store that finishes during a long earlier load must not post, set LAST_TAG, raise done or log its error before the load.
   * - dv/tests/top/test_spec.py, test_fp32_unpack_top
     - mxu_top in mxu_tb_top
     - FP32 inputs of exponents 254 and 255 (ties, carries into exponent 255, truncation) seen through ELWSUB, against the unpack rules computed apart from the model.
   * - dv/tests/top/test_numerics_rules.py
     - mxu_top in mxu_tb_top, ROWS = 2 and 8
     - Rules of the Numerics chapter and the conversions of the Interface chapter, each checked against a reference of its own, written in integer and rational arithmetic, which the model must match as well. test_input_decode takes every E4M3 and E5M2 code with scale bytes on both sides of the flush and saturation limits and 0xFF, through both unpackers, and zero, subnormal, exponent-max, infinity and NaN inputs of BF16, FP16 and FP32, each through ELWADD into an FP32 slot. An operand of exponent 255 is added to -2^128 of its sign, so that its mantissa shows. Four E4M3 tiles then take their 32 scale bytes from across the end of the scratchpad. test_input_events reads STICKY after each of 25 unpacks of elements on either side of the limits of nan_inf, scale_sat and fp8_flush. test_operand_style reads FP16 operands as EXP8, BF16 operands as FP16 and INT8, and INT8 operands as EXP8. test_empty_lane_dst rounds FP32 Dst data of up to 22 fraction bits below exponent 97 with FP16 lanes that have no product, over one to four passes, and checks that EXP8 lanes and an FP16 slot keep them. test_rounding_edges makes BF16 and FP32 results round into and out of the flush and overflow limits (the lane sum (1 - 2^-9) x 2^-126 is 2^-126 in a BF16 slot and a flush in an FP32 slot), and exact cancellations, which must give +0, and compares OVF_COUNT and FLUSH_COUNT with the reference's counts. test_pack_edges packs FP8 outputs on both sides of 448 and 57344 and INT8 outputs on both sides of -128 and 127, one block per pack with STICKY.pack_sat read after each, and packs INT32 slots as every slot format, which gives FP32 subnormals, -0, NaNs and INT32 values whose rounding to FP32 is a tie. test_model_input_conversions and test_model_pack_conversions compare the model's conversions with the same references without simulation, over every BF16, FP16 and FP8 code (FP8 with every scale byte) and 16,000 FP32 patterns, and test_model_bf16_single_rounding_example checks the worked example of the Numerics chapter (0x3F81).
   * - dv/tests/top/test_numerics_spec.py
     - mxu_top in mxu_tb_top, ROWS = 2 and 8
     - Rules of the Numerics chapter whose results round, and the FP8 scale addressing, each checked against dv/model/mxu_arith_exact.py or the unpack rules, which share no code with the model. The model must match them as well. test_matmul_rounding and test_elementwise_rounding unpack BF16, FP16 and FP32 inputs with sparse and all-ones mantissas, and INT8 inputs, into both operand banks, in nine rounds, and run random MATH commands of one to four passes and one or two K steps into blocks whose accumulator format changes between commands. The streams must meet ties in lane alignment, in the alignment of positive and negative lane sums, in the Dst alignment and in the final rounding, every fidelity phase, an overflow and a flush, and they must read FP32 slots as INT32 and the other way round. test_matmul_rounding must also read FP32 slots as BF16 and FP16 and the other way round. test_limits_counted runs the FP16 cases of the Status counts section (0x7BFF plus 2^16, which rounds into the clamp and is counted, and 0x7FFE plus one unit, which is 0x7FFF and is not), the sum (1 - 2^-9) x 2^-126, which is 2^-126 in a BF16 slot and a flush in an FP32 slot, and random commands whose sums, products and lanes cross the flush and overflow limits of every slot format. OVF_COUNT, FLUSH_COUNT and STICKY must equal the checker's counts after every command. test_fp8_scale_steps unpacks E4M3 and E5M2 elements over two steps of every tile or block, transposed, with gaps between rows and across the end of the scratchpad, each 32 bytes with its own scale byte, and reads every operand back through ELWADD into FP32 slots.
   * - dv/tests/top/test_stochastic_stats.py
     - mxu_top in mxu_tb_top
     - Statistics of stochastic rounding, against exact and float64 references. The test pushes its commands through the registers without the model and never compares with it. Each bound takes R as independent and uniform, and the probability stated with it is that of such a generator failing the check, below 10^-6 for the whole test. Eight BF16 blocks of 1.0 take 2^-9 and eight FP16 blocks of 1.0 take 2^-12 in 2,048 ELWADD K steps. Each sum is exact and the step is a quarter, an eighth or a sixteenth of a unit, so F / 2^16 equals f, and the slot moves up one unit with that probability. The final value therefore follows a chain of binomial steps, whose distribution is computed in float64 and whose mean is the exact sum (for FP16 it is 1 + 2^-10 Bin(2048, 1/4)). Every slot must lie within the central interval that leaves 5 x 10^-11 in each tail, and the sum of the 1,024 slots of a format within Bernstein's bound for the distribution clipped to that interval at 10^-8. The same walks to nearest must leave every slot at 1.0. For the pack, 32 values of F, each in 16 FP32 slots built as the exact sum of two operands, are packed to BF16 128 times. The round-ups of each value must lie within the central interval of Bin(2048, F / 2^16) that leaves 5 x 10^-10 in each tail, F = 0 must never round up, and the total must lie within Bernstein's bound at 10^-8. Slots of 1 + 2^-8 show the top bit of R in every conversion, over 256 steps of the 128 math generators (ELWADD with clear into BF16 slots) and 512 beats of the 64 pack lanes. No 64-step window may occur twice among all lanes and positions, which excludes equal sequences and shifted copies that overlap by 64 steps or more, and a false match has probability below 10^-10. The ones of each lane must lie within the central interval of Bin(T, 1/2) at 10^-9.
   * - dv/tests/top/test_rates.py, test_dma_outstanding
     - mxu_top in mxu_tb_top
     - An AXI memory that answers every burst 100 cycles after its address (after its last W beat for a store) and never drops a ready. Loads and then stores of twelve commands of four one-beat bursts must reach exactly 16 bursts outstanding per direction, never more. A 32 KiB load, a 32 KiB store and both together in 16-beat bursts must stay within 16, the store's bursts must overlap the load's, and PERF[11] and the data must match the model. The beat rates are printed.
   * - dv/tests/top/test_rates.py, test_math_short_commands
     - mxu_top in mxu_tb_top
     - 48 one-instruction MATH commands from a bank left valid, some accumulating into the block of the command before, must issue in 48 consecutive cycles with no bank wait or hazard, and PERF[1] and PERF[13] must count exactly the 10 cycles without an instruction that the Interface chapter gives for math starting from idle.
   * - dv/tests/top/test_rates.py, test_math_short_commands_beside_dma
     - mxu_top in mxu_tb_top
     - 32 one-instruction MATH commands from a bank left valid, with 16 DMA loads of 64 bytes started beside them, must issue in 32 consecutive cycles with the same counter checks.
   * - dv/tests/top/test_rates.py, test_math_one_block
     - mxu_top in mxu_tb_top
     - A MATMUL into one block over 32 K steps and 4 passes must issue its 128 instructions in 128 consecutive cycles, with the same checks of PERF[1] and PERF[13].
   * - dv/tests/top/test_rates.py, test_unpack_a_rate, test_unpack_b_rate
     - mxu_top in mxu_tb_top
     - BF16 unpacks of 2 and of 10 steps, A and B on banks no other requester uses. The eight extra steps must add no more busy cycles (PERF[7] or PERF[8]) than 128 bytes per cycle allows, with no scratchpad conflict. Unpacker B is measured at ROWS = 8 only, since a smaller block is read as fast as math issues.
   * - dv/tests/top/test_rates.py, test_pack_rate
     - mxu_top in mxu_tb_top
     - Packs of 32 and of 128 blocks into a dense output 64 columns wide. The extra FP32 blocks must take at most two busy cycles each (PERF[10]) at ROWS = 8. The figures of the BF16, FP16, E4M3 and E5M2 outputs are printed.
   * - dv/tests/top/test_rates.py, test_short_command_streams
     - mxu_top in mxu_tb_top
     - 32 commands of the shortest kind on each list (one tile, one block, one instruction, one block, one 32-byte row) back to back. The busy cycles per command are printed, and the results must match the model.
   * - dv/tests/top/test_rates.py, test_engine_overlap
     - mxu_top in mxu_tb_top
     - Four GEMMs of 4 x ROWS by 64 by 64 from AXI memory and back, every dependency carried by a semaphore, with the store of the first job queued between the loads of later jobs. An R beat must fall between the first and the last math issue, and the first W beat must come before the last issue.
   * - dv/tests/top/test_math_stream.py, test_math_stream
     - mxu_top in mxu_tb_top, ROWS = 2 and 8
     - Every A tile and B block of one operand bank is loaded and left valid. Random MATH commands of MATMUL, ELWMUL, ELWADD and ELWSUB then follow in eight bursts of 48, each pushed with run clear before run is set. A command has one to three instructions per pass and one to four passes, and about a third of them are a single instruction. The commands write six blocks of each half at random bases and strides, so one block is often hit again and neighbouring blocks alternate, and the clear bit is random once a block has been written. The first six bursts keep the FP32 accumulator format, and from the first issue to the last they must issue one instruction per cycle (PERF[2] and the issue cycles of mxu_cover) with no bank, semaphore or hazard wait. The last two mix every legal format pair, and there every cycle without issue must be a hazard wait (PERF[5]), at most 9 per read after a change of acc_fmt and at least one when such a read follows its write directly. PERF[1] must cover the span of issue. Every accumulator datum is compared with the model after each burst, and the probes must show Dst reads from the RAM and at distances 1 to 4. A rate miss or a datum that differs fails the test.
   * - dv/tests/top/test_pack_stress.py, test_pack_strides
     - mxu_top in mxu_tb_top
     - Twenty packs of 64 output rows, covering every pair of slot and output format with and without relu and INT8 with per-column scale words, read from blocks of all four accumulator formats. The row strides put every row in the same banks (512, 1024 and 2048 bytes), move each row by one to three banks (0x1F0, 0x210, 0x230, 0x410 and 0x1010 bytes), leave the rows dense, overlap them (16 to 64 bytes) or repeat one row (0), and one dense pack runs across the end of the scratchpad. The packs run back to back in rounds, each on granules that no other pack of its round touches. The scratchpad is filled with random bytes first, and all of it is compared with the model. A granule that one pack writes more than once with different values may hold any of them, because the Interface chapter leaves the order of one command's writes free.
   * - dv/tests/top/test_pack_stress.py, test_pack_contention
     - mxu_top in mxu_tb_top
     - Six rounds in which a pack, a DMA load, a DMA store, unpacker A, unpacker B and a MATMUL that consumes their operands start together on the same eight banks, at row strides that are multiples of 512 bytes or move by one bank, with AXI stall probabilities of 0, 0.2, 0.5 or 0.8 drawn per channel and round. Every round must count scratchpad conflicts (PERF[12]), and the scratchpad, the accumulator and the stored AXI bytes are compared with the model after every round.
   * - dv/tests/top/test_pack_stress.py, test_pack_boundaries
     - mxu_top in mxu_tb_top
     - Seven packs back to back whose rows all fall in the same banks: four on alternating accumulator halves, each waiting on the math of its half, whose next math waits in turn for the store after that pack, then three on one half. After each post of a pack, a DMA store reads its last two rows and a DMA load overwrites the two rows before them, both starting from the row written last (a scratchpad stride that wraps downwards), so that a pack that completes before its last write is granted is caught. Two INT8 packs follow each other with scale tables of their own, the second in the banks of the first one's writes, and the last pack overwrites half of the one before it after waiting on its post. Data, SEM and LAST_TAG are compared with the model, and the cycles of each pack start and the idle cycles of pack before it are printed.
   * - dv/tests/top/test_pack_stress.py, test_pack_reset
     - mxu_top in mxu_tb_top
     - Two long packs (E4M3 and FP32 outputs, every row in the same four or eight banks) beside a DMA store, both unpackers and math on those banks, with AXI stalls. The time of the pack is measured uncut, and the same stream is then cut by rst_ni for four cycles at 35% and at 70% of that time, after a scratchpad conflict and before the pack's LAST_TAG appears. The push of a pack of the same blocks to another area starts in the first cycle after rst_ni rises and must be exact. Every granule of the cut pack must hold its old or its new value, except at most 48 (the writes of three cycles at 16 granules per cycle), both values must occur, and the rest of the scratchpad and accumulator half 0 must keep their contents. Accumulator half 1, where math was cut, and the AXI bytes of the cut store are not compared.
   * - dv/tests/top/test_pack_random.py, test_pack_corners
     - mxu_top in mxu_tb_top, ROWS = 2 and 8
     - Slots built at the edges of every pack conversion. Three ELWADD commands of TF32 parts write 512 FP32 slots into each half, listed values and random ones of chosen ranges, among them ties of BF16, FP16, E4M3 and E5M2 with the values one unit of the FP32 slot to either side, FP16 and FP8 subnormal results, 448 and 57344 with the FP32 and BF16 values just above them, FP16 overflow to infinity, infinities and tiny values of both signs, and INT32 values whose product with the multiplier of their INT8 column lies at 126.5, 127.5 or -128.5 units of the shift or next to them. ELWADD of FP16 inputs writes 256 FP16 slots, many of exponent 31, among them slots whose FP32 reading is an infinity or a NaN with a payload and slots at the FP16 and FP8 edges, and 8,257 K steps of INT8 MATMUL into one block reach both INT32 limits, the FP32 patterns of NaN and of -0. The slots are checked against the model before any pack. 120 packs, among them every slot and output pair with and without relu and packs over groups of slots that must saturate or must not, each run alone, and STICKY.pack_sat, IRQ_STATUS.numeric and done[4], irq_o and LAST_TAG[4] must follow rules computed by the test. Every pair of slot format and FP8 or INT8 output must occur with and without saturation, and NaN, infinity, -0, relu of -0, BF16 ties, subnormal outputs, INT8 ties, FP16 overflow and rounded INT32 must all be met. Half of the same packs, drawn at random, then run back to back in another order beside a DMA load and store in their banks. Every output datum is compared with ml-dtypes and NumPy from the Interface chapter's rules, and the scratchpad, filled with random bytes, and the accumulator with the model.
   * - dv/tests/top/test_pack_random.py, test_pack_traffic
     - mxu_top in mxu_tb_top, ROWS = 2 and 8
     - Five rounds of three to five random packs of one half pushed with run clear: random slot and output pairs of those the Interface chapter allows, relu, M and N from 1 to 32 (one pack of 32 x 32 blocks), random acc_base and block strides, row strides that leave rows dense, move them a bank or put them in the same banks, and one pack across the end of the scratchpad. The packs wait for a first short MATH command and then run back to back beside two MATMULs, one on the other half and one on eight blocks of their own half that they do not read, so that pack reads are held (probe_pack_hold). Meanwhile the unpackers read the next step from rows in the same banks, a DMA load writes rows in the same banks and a DMA store reads the output of the round before, with AXI stalls drawn per channel. After each round STICKY.pack_sat and IRQ_STATUS.done[4] must follow rules computed by the test, every output datum must equal the reference conversion, and the scratchpad, the accumulator, the AXI bytes and STICKY are compared with the model.
   * - dv/tests/top/test_pack_random.py, test_pack_pipeline
     - mxu_top in mxu_tb_top, ROWS = 2 and 8
     - Fourteen jobs on alternating halves, each a short MATMUL, a random pack of its half that waits on it and a store of the pack's first rows that waits on the pack, which the next math of the same half waits on in turn, with AXI stalls. Each pack runs beside the math of the other half, and at least one pack must start with no idle cycle of pack before it. The whole scratchpad, the accumulator, the AXI bytes, SEM, LAST_TAG[4] and IRQ_STATUS.done[4] are compared with the model.
   * - dv/tests/top/test_pack_spec.py, test_scale_words_at_start
     - mxu_top in mxu_tb_top
     - Six INT8 packs of INT32 slots from an INT8 MATMUL, each with its scale table where its own outputs land: under the first rows, under the last rows, across the gaps between rows and under the middle rows of packs of one to four column blocks. Multipliers have both signs, shifts lie near the slots' magnitude, and bits 31:22 of every word are random. Every output must equal the INT8 rule of the PACK section, computed in Python integers with the words as they were when the pack started, with and without relu, and STICKY.pack_sat must be set after exactly the packs that saturate. The words that the outputs leave must change some expected outputs, and relu must keep negative outputs of negative multipliers.
   * - dv/tests/top/test_pack_spec.py, test_scale_words_after_wait
     - mxu_top in mxu_tb_top
     - Four INT8 packs that wait on the post of an FP32 copy pack, whose last four rows overwrite a stale table with their 64 scale words. Every output must follow the copied words, which are the FP32 slots, so a scale read made while the waiting pack sits in its decode register is caught. The stale and the copied words must give different outputs.
   * - dv/tests/top/test_pack_spec.py, test_row_strides_wrap
     - mxu_top in mxu_tb_top
     - The scratchpad is filled with random bytes, and eleven packs run one at a time, one for each pair of slot and output format, from INT32 slots and from FP32 slots read as FP32, BF16 and FP16. Their row strides are 2^18 bytes or more, among them 2^19 minus the row width and minus 512, which walk downwards, with random block strides and 16 to 64 output rows, so that their rows pass the end of the scratchpad about fifty times per pack. Each output word is read at the address that the PACK section gives, taken modulo 2^19, and compared with the model's conversion of the model's slot, and the whole scratchpad is compared with the model after every pack.
   * - dv/tests/top/test_pack_spec.py, test_whole_block_reads
     - mxu_top in mxu_tb_top
     - ELWADD of INT8 operands adds 300 K steps into two INT32 blocks of half 0 from a bank left valid, one instruction per cycle, while twelve packs without a semaphore copy each of the two blocks 64 / ROWS times. Some packs read the same blocks of half 1 instead, or two blocks of half 0 that math does not write. The operands give every slot a nonzero sum per instruction, so every copy of a watched block must equal one whole number of sums, the same in all of its slots and between the preset 7 and 307, and every other copy must equal its block before the command. At least three copies must fall inside the command.
   * - dv/tests/top/test_spad_fairness.py, test_dma_store_fairness, test_dma_load_fairness
     - mxu_top in mxu_tb_top
     - Unpackers A and B read INT8 rows at a row stride of 512 bytes, so that both keep presenting a granule to bank 0 for 40 steps, while math consumes the steps. A long DMA transfer of 512 rows of 32 bytes at a scratchpad stride of 512 bytes moves data through banks 4 and 5, and a short transfer of the other direction, 8 such rows, moves a beat through banks 0 and 1 in each row. In test_dma_store_fairness the long transfer is a load and the short one a store, which starts when the host posts its semaphore. In test_dma_load_fairness the long transfer is a store and the short one a load, whose R beats the memory holds back until the same moment. That moment is shifted by one cycle over four runs, and the short transfer must arrive on cycles of both parities. Its time runs from its start to its last B response (store) or from its first R beat to irq_o (load). It must stay within the time of the same transfer alone on idle banks plus five cycles per beat, which allows one turn of the other direction (the DMA serves its load and its store in alternate cycles) and four cycles for bank 0 (a requester that keeps presenting a granule is granted within four cycles). The unpackers and the long transfer must still be at work when it ends. The scratchpad, the accumulator and the AXI bytes are compared with the model after every run.
   * - dv/tests/top/test_spad_fairness.py, test_dma_fairness_with_pack
     - mxu_top in mxu_tb_top
     - The runs of the two tests above, two shifts for each direction of the short transfer, with six packs of BF16 output rows at a row stride of 512 bytes writing to banks 0 and 1 as a fourth requester.
   * - dv/tests/top/test_spad_fairness.py, test_dma_turn_held
     - mxu_top in mxu_tb_top
     - The runs of test_dma_store_fairness with a long load of 256 rows in banks 0 and 1, where both unpackers hold its beats back, so that the short store's beats arrive while a load beat that the DMA presented alone waits for bank 0. mxu_cover asserts in every top-level test that a DMA granule that is not granted is presented again in the next cycle with the same address and direction. The bound allows four cycles of the load's turn per beat instead of one.
   * - dv/tests/top/test_spad_fairness.py, test_fp8_unpack_rate
     - mxu_top in mxu_tb_top
     - Unpacker A reads four E4M3 tiles per step at a row stride of 0x210 for 2 and for 10 steps, beside a BF16 block whose rows lie in banks 24 and 25. The scale addresses that meet the bank rule of the Interface chapter are derived from its addressing, which gives a scale granule a bank offset of 4 to 28 from its row. At the first of them that stays clear of the B rows (scale_addr 0x4040), the eight extra steps must take at most one busy cycle (PERF[7]) per 64 bytes. At scale_addr 0x4000, which puts each scale granule in its own row's bank, they must take at most one per 32 bytes. No scratchpad conflict may be counted, and the accumulator is compared with the model after both.
   * - dv/tests/top/test_control_rules.py, test_register_errors
     - mxu_top in mxu_tb_top
     - Unaligned writes and writes with partial strobes to OVF_COUNT, FLUSH_COUNT, CTRL, CMD, DOORBELL, SEM, SEM_POST, STICKY, IRQ_ENABLE, IRQ_STATUS, DMA_ERR_POP and PERF_CLEAR, a host post to a semaphore at its max and a SEM write with its value above max. Each must answer PSLVERR and leave every register as it was, while the counts, sticky bits, interrupts, error log, a semaphore and a staged command are away from their reset values. Unmapped and unaligned reads must return 0 with PSLVERR, reads with PSTRB and PPROT set must return the register without PSLVERR, and STICKY writes of 0 or of bits that are clear must change nothing.
   * - dv/tests/top/test_control_rules.py, test_halt_rules
     - mxu_top in mxu_tb_top
     - With halt_on_error set, a refusal for list room, a refusal for a full pool, overflowed and flushed results and accesses answered with PSLVERR must leave run set. An illegal push and a DMA error must halt and leave CTRL reading halt_on_error alone, and writes of CTRL answered with PSLVERR must leave STATUS.halted set.
   * - dv/tests/top/test_control_rules.py, test_post_order
     - mxu_top in mxu_tb_top
     - A DMA load, both unpackers, a MATMUL and a pack each post a semaphore whose max is 0, so every completion waits. Host writes of SEM must then grant max - value posts at a time in the order DMA, unpacker A, unpacker B, math and pack, as the new value and LAST_TAG show. Each busy counter (PERF[6] to PERF[10]) must count every cycle while its post is held and stop once it is granted, measured between reads set up at known edges. PERF[1], PERF[2], PERF[3], PERF[5] and PERF[13] must hold the counts of one instruction from idle (11, 1, 0, 0 and 10) while the math post is held, PERF[11] must include the bytes of the load held on its post, IRQ_STATUS.done must follow the grants, and with run clear STATUS.quiet must stay low until the DMA post is granted.
   * - dv/tests/top/test_control_rules.py, test_lists_independent
     - mxu_top in mxu_tb_top
     - The first command of each list waits on a semaphore of its own, with a second command behind it (a store behind a load on the DMA list). Each host post must release its own list and no other, in the order pack, unpacker B, DMA, unpacker A and math.
   * - dv/tests/top/test_control_rules.py, test_wait_at_start
     - mxu_top in mxu_tb_top
     - A load that waits on a semaphore at 1 must not take it while run is clear. An unpack that waits on a semaphore behind an unpack held at its third step by a region that math has not released must have taken the semaphore exactly when QUEUE shows it started.
   * - dv/tests/top/test_control_rules.py, test_perf_stream
     - mxu_top in mxu_tb_top
     - Eight random jobs of two MATMUL commands each, the second in another accumulator format, every other job waiting on a semaphore that the host posts at random times. PERF[1] must equal PERF[2] + PERF[3] + PERF[5] + PERF[13], PERF[2] must equal the model's instruction count, busy math must lie between PERF[1] and PERF[0], and bank, semaphore and hazard waits must all occur.
   * - dv/tests/top/test_control_rules.py, test_store_completion
     - mxu_top in mxu_tb_top
     - A store of four bursts with every B response held sends all its W beats, but must not complete, post, set LAST_TAG or raise done, and a load that waits on its post must send no AR before the last B response. The load must then read the stored data.
   * - dv/tests/top/test_control_rules.py, test_error_log_full
     - mxu_top in mxu_tb_top
     - With eight records in the log, a dropped record must set STICKY.dma_error and IRQ_STATUS.dma_error again after they were cleared, beside err_overflow, and must halt with halt_on_error. PERF[11] must count the bytes of the failed loads, and DMA_ERR_POP of 3 must pop the oldest record and clear the overflow flag and dropped count together, leaving the other seven records in order.
   * - dv/tests/top/test_control_rules.py, test_reset_in_operation
     - mxu_top in mxu_tb_top
     - A reset while a load waits for its R beats, math and pack wait on a semaphore, loads are queued and an error record, sticky bits, interrupts and irq are set. The outputs must stay low until the second rising edge with rst_ni high, a write of CMD[5] set up in the first cycle after rst_ni rises must take effect, every register must read its reset value, and in the 500 cycles after the reset nothing cut by it may complete, post, count, request on AXI or raise irq. A GEMM then runs and is compared with the model.
   * - dv/tests/top/test_control_rules.py, test_reset_cuts_access
     - mxu_top in mxu_tb_top
     - rst_ni is asserted one, two and three falling edges into the access phase of a write of DOORBELL (with a load staged), of SEM[2] and of SEM_POST, most of them while PREADY is still low. With run set again after each reset, no AXI request may follow, and POOL, QUEUE, LAST_TAG, every SEM, PUSH_STATUS, STICKY, IRQ_STATUS, CMD and irq must keep their reset values.
   * - dv/tests/top/test_control_rules.py, test_load_repeated_rows
     - mxu_top in mxu_tb_top
     - Loads of eight different rows at scratchpad strides of 0, 16 and 32 bytes, so that rows repeat or overlap. Every granule must hold the granule of one of the rows that wrote it.
   * - dv/tests/top/test_control_rules.py, test_clear_race
     - mxu_top in mxu_tb_top
     - The cycle in which a load with irq sets IRQ_STATUS.done[0] is measured through irq_o, and W1C writes of done[0] are then set up to end two and one cycles before that cycle, in it (twice) and one and two cycles after it. The bit must be set again, stay set and stay clear, in that order, and the measured latency must be the same at the end.
   * - dv/tests/top/test_races.py, test_halt_race
     - mxu_top in mxu_tb_top, ROWS = 2 and 8
     - With run and halt_on_error set, a load whose only R beat answers SLVERR is followed by a CTRL write set up 0 to 12 cycles after the edge that accepts that beat. One sweep writes run and halt_on_error and another writes run alone. The cycle of the halt is not known beforehand, so exactly one halt cycle must explain all 26 outcomes, and it must lie inside the sweep. With that cycle the first write must leave the engine halted up to the halt and running after it, and the second write must leave it halted only when it falls in the halt's cycle, where the halt takes effect and CTRL reads 0. Each failing load must complete with LAST_TAG and an error record as the model gives them.
   * - dv/tests/top/test_races.py, test_semaphore_race
     - mxu_top in mxu_tb_top, ROWS = 2 and 8
     - An unpack with irq posts semaphore 3, on which a queued load waits, so the post falls in the cycle before irq_o rises and the wait is granted in the next cycle. Host writes of SEM[3] (value 2 with max 15, and value 1 with max 1, from value 0) and host posts (from value 0 with max 1 and with max 2) are set up from three cycles before to three cycles after the post. The PSLVERR answer, the cycle of the post, the cycle of the load's first AR request against a run without a host request, and the final SEM[3] are compared with the semaphore rules of the Interface chapter, applied cycle by cycle in the test. A host write or post holds PREADY low while it is decided, and the chapter does not give the cycle in which it meets the engines. Exactly one delay after the setup cycle must therefore explain all 14 outcomes of each kind of request, and with it one request of each sweep must fall in the post's cycle and one in the wait's.
   * - dv/tests/top/test_races.py, test_sticky_race
     - mxu_top in mxu_tb_top, ROWS = 2 and 8
     - STICKY.dma_error (a failing load), nan_inf (an unpack of one BF16 NaN) and pack_sat (an E4M3 pack of one slot of 1000) are each cleared by a W1C set up from three cycles before to three cycles after the event that sets the bit. The event's cycle is the one before irq_o rises, because the same event sets the IRQ_STATUS bit and irq_o follows IRQ_STATUS by one cycle. The bit must read 1 after a W1C in the event's cycle or before it and 0 after a later one, and every event must fall in the cycle of its first run.
   * - dv/tests/top/test_control_spec.py, test_address_decode
     - mxu_top in mxu_tb_top
     - Every byte address from 0x000 to 0xFFF is read, and every unmapped word and every unaligned address of a register is written with all ones or random data, while the counts, sticky bits, interrupts, an error record, semaphores, CTRL and a staged command are away from their reset values. Only the 60 mapped words may answer without PSLVERR, each with its value, refused reads must return 0, and no refused write may change a register.
   * - dv/tests/top/test_control_spec.py, test_register_fields
     - mxu_top in mxu_tb_top
     - Writes of CTRL, SEM, SEM_POST and IRQ_ENABLE with random bits outside their fields must be served without PSLVERR and act on the fields alone, a SEM value above max still being refused, with STATUS.run, every SEM and irq compared. STICKY and IRQ_STATUS writes of bits above 8 must clear nothing. With eight records held and three dropped, DMA_ERR_POP of bit 1 alone must keep every record, and of 0 or of upper bits alone must change nothing. Writes of PERF[1] to PERF[13] must change no counter, and PERF_CLEAR of a random value must clear them all.
   * - dv/tests/top/test_control_spec.py, test_halt_events
     - mxu_top in mxu_tb_top
     - With halt_on_error set, an illegal push must halt while run is clear, a second illegal push and a failing store must halt while their STICKY bits are already set, and a load that fails after the host cleared run must set STATUS.halted and keep the load queued behind it from starting. Setting halt_on_error over set STICKY bits must not halt, and without it neither event halts. CTRL and the whole of STATUS are compared in every state.
   * - dv/tests/top/test_control_spec.py, test_irq_matrix
     - mxu_top in mxu_tb_top
     - All nine IRQ_STATUS bits are raised by their own events and cleared one at a time in random order, each W1C with random bits that are already clear or above bit 8. After each clear irq must follow every IRQ_ENABLE bit alone and random enables, and STICKY must not change.
   * - dv/tests/top/test_control_spec.py, test_refusal_effects
     - mxu_top in mxu_tb_top
     - With run set and the head of every list waiting on a semaphore, random pushes of legal commands and of commands refused for each reason fill the DMA list, the reservations and then the pool, until every reason has occurred three times. After each push every register must hold the value that the Interface chapter gives, POOL and QUEUE by the pool rule, PUSH_STATUS, STICKY, IRQ_STATUS, ILLEGAL and irq by the reason, and CMD as staged, while the host clears STICKY.illegal and IRQ_STATUS.illegal at random. Once the semaphore is released exactly the accepted commands must complete, with LAST_TAG naming each list's last.
   * - dv/tests/top/test_control_spec.py, test_held_completions
     - mxu_top in mxu_tb_top
     - Three stores, two of them failing, receive their B responses while an earlier failing load waits for its R beats, and all four post a semaphore with max 2. No store may complete, post, set LAST_TAG, STICKY or IRQ_STATUS, or log its error before the load. The load and the first store must then complete, the second store must wait on its post, and a host write of SEM must release the rest, with the three error records in queue order. Each store is pushed by rewriting only the staging words that differ from the command before.
   * - dv/tests/top/test_control_spec.py, test_clear_races
     - mxu_top in mxu_tb_top
     - As test_sticky_race, for STICKY.overflow, flush, scale_sat and fp8_flush and IRQ_STATUS.numeric, and, with the error log full, for the log's overflow flag (DMA_ERR_POP[1]) and IRQ_STATUS.err_overflow and dma_error at the drop of a record. The dropped count must read 1 after a clear before the drop and 0 after a later one.
   * - dv/tests/top/test_control_spec.py, test_refused_host_race
     - mxu_top in mxu_tb_top
     - Host writes of SEM[3] and SEM_POST refused for a value above max, for their strobes or for their address are set up from three cycles before to four after the post of semaphore 3 by an unpack, on which a queued load waits. Each must answer PSLVERR, and the post, the load's first AR request and SEM[3] must be those of a run without a host request.
   * - dv/tests/top/test_control_spec.py, test_halt_before_waiter
     - mxu_top in mxu_tb_top
     - With halt_on_error set and run clear, a load whose second beat answers SLVERR and posts SEM[4] is pushed with a command that waits on SEM[4], once an unpack A and once a store behind the load in the DMA list. After run is set, the engine must halt with LAST_TAG[0] holding the load, SEM[4] at 1 and the waiter still queued and not complete. Once run is set again the waiter must complete and take the post.
   * - dv/tests/top/test_reset_spec.py, test_reset_keeps_rams
     - mxu_top in mxu_tb_top
     - Every accumulator block of both halves is written, and a load and a MATMUL into a random block then complete. The next load, slowed on R, and a MATMUL of 3,000 instructions into another random block of half 1 are cut by rst_ni after 10% to 60% of the load's beats. Every other scratchpad granule and accumulator block must keep its contents, those of the completed load and MATMUL included, and each granule of the cut load must hold its old or its new value, except at most the six granules that the DMA writes in three cycles.
   * - dv/tests/top/test_reset_spec.py, test_reset_whole_halves
     - mxu_top in mxu_tb_top
     - A MATMUL writes blocks 0 to 7 of half 0, as test_unpack_b_rate does, and the seed gives that test's power-up state. Whole halves are packed and compared before a reset, after it, and after a second reset that follows a MATMUL accumulating into the kept blocks and another writing blocks 20 to 27 of half 1. The same packs read blocks that no command has written since power-up. The dump area is cleared before each check, exactly the written blocks must be dumped and compared, and each must match the model.
   * - dv/tests/top/test_reset_spec.py, test_reset_cuts_engines
     - mxu_top in mxu_tb_top
     - rst_ni cuts a load and a store with 16 bursts each outstanding (R and B held), unpacker B and math waiting halfway through their commands for an operand region, and unpacker A and pack holding their completions at a semaphore whose max is 0. With run set for 400 cycles after the reset no AXI request, completion, post, interrupt, instruction or busy cycle may follow, and STATUS, POOL, QUEUE, SEM, LAST_TAG and the counters must keep their reset values. A new load and store must again reach exactly 16 bursts outstanding per direction, a store must read the scratchpad as it was before the reset, and a MATH command after the reset must wait for its A region until an unpack after the reset writes it.
   * - dv/tests/top/test_reset_spec.py, test_reset_operand_file
     - mxu_top in mxu_tb_top
     - rst_ni is asserted while both regions of operand bank 0 are valid and the unpackers write next into bank 1. A MATH command pushed alone after the reset must not issue in 300 cycles, and must count bank waits (PERF[3]), and unpacks of new operands pushed after it must reach it through bank 0, so the accumulator matches the model.
   * - dv/tests/top/test_reset_spec.py, test_reset_releases_access
     - mxu_top in mxu_tb_top
     - Reads of ID and writes of CMD[3], CTRL, SEM[2], SEM_POST and DOORBELL are set up while rst_ni is low, and rst_ni is released one, two or three cycles into their access phase. PREADY must stay low until the second rising edge with rst_ni high, and each access must then be served as usual: the read returns ID, each write takes effect, and the DOORBELL write pushes the cleared staging words and is refused as illegal with PSLVERR, PUSH_STATUS, ILLEGAL and STICKY set.
   * - dv/tests/top/test_reset_spec.py, test_reset_short_pulse
     - mxu_top in mxu_tb_top
     - rst_ni is pulsed low for 40% of a clock period between two rising edges, while a load with post and irq waits for its R beats, a second load is queued and CTRL, SEM, STICKY, ILLEGAL, IRQ_ENABLE, IRQ_STATUS and CMD are away from their reset values. Every valid, ready and irq output must be low within the pulse and after each of the two rising edges that follow it, every register must then read its reset value, and with run set for 400 cycles no AXI request, completion, post or interrupt may follow.
   * - dv/tests/top/test_reset_spec.py, test_halt_while_running
     - mxu_top in mxu_tb_top
     - Random lists of independent commands on all five engines are queued with run clear and run with halt_on_error set, until an illegal push halts them. STATUS must read halted without run at once, and quiet and halted later. QUEUE.count of every list must then stay still, LAST_TAG must name the last command that the count leaves started, PERF[11] must hold the bytes of exactly the started DMA commands, and no busy counter may move. Setting run again must complete every list, and the results are compared with the model.
   * - dv/tests/top/test_reset_spec.py, test_status_against_axi
     - mxu_top in mxu_tb_top
     - Six rounds of random loads and stores, some answering SLVERR or DECERR on one beat, under AXI stalls of 0.5, with run cleared soon after the pushes. STATUS is read back to back and a monitor counts the bursts outstanding in the cycle of each read. A read that shows quiet must find none outstanding and run clear, and then QUEUE[0], LAST_TAG[0] and PERF[11] must show every started DMA command complete, no AXI request may follow, and quiet must come within 64 cycles of the last response. With run set again, quiet must never read 1, and the read that shows idle must find no burst outstanding, the DMA list empty and every command counted. The data are compared with the model after each round.
   * - dv/tests/top/test_cmd_flow.py, every test
     - mxu_top in mxu_tb_top
     - A monitor samples the outputs of the command unit in every cycle (below). Every start must carry the next pushed command of its list and come while run is set. A semaphore may fall by no more than the waits of the commands that start in that cycle, and the rest of its change counts as posts, which must stay within the room below max and within the started commands and accepted host posts that still owe one. At idle every command must have started and every post must have been made. QUEUE.count read while the engines run must equal the list's commands not yet started in one of the ten cycles before the read, and a push may be refused for room only when QUEUE.room read 0 just before it. An engine busy for 30,000 cycles without a new start, or 30,000 cycles without any start while a pushed command waits and run is set, fails the test. After the program POOL and every QUEUE must read their idle values, LAST_TAG must name each list's last command, and SEM, the scratchpad, the accumulator and the AXI memory are compared with the model.
   * - dv/tests/top/test_cmd_flow.py, test_pool_lists
     - mxu_top in mxu_tb_top
     - With run clear the DMA list alone must take 49 loads and refuse the next one for list room, and the four other lists must then fill their reservations until a push is refused for a full pool, with QUEUE, POOL and every reason as the pool rule gives them. A program of loads, stores, unpack and math steps and packs whose stores wait on their posts then runs under AXI stalls, in segments that favour different lists. Run is cleared six times in mid-program. Each time, once the decode registers have refilled, every QUEUE count must equal the list's commands not yet started, POOL and every room must follow from the counts by the pool rule, and the rule must then predict every push up to the first refusal.
   * - dv/tests/top/test_cmd_flow.py, test_semaphore_values
     - mxu_top in mxu_tb_top
     - One command of each list waits on one semaphore when run is set, at value 1, 3 and 0. The first lists in the order DMA, unpack A, unpack B, math and pack, as many as the value, must start, all in one cycle, and each host post from 0 must then start the next list and no other. Four lists then post a semaphore at max - 1 with max 3. One post must be granted and three held, a SEM write that leaves room for one must grant the first held post in list order, each math command that waits at max must let the next held post in, and a host post from max - 1 must be accepted and the next one refused.
   * - dv/tests/top/test_cmd_flow.py, test_math_every_cycle
     - mxu_top in mxu_tb_top
     - 36 one-instruction MATH commands from a valid bank are queued with run clear behind 12 DMA commands, 6 commands of each unpacker (writing the other bank without releasing it) and 6 packs. Half of them wait on and post a semaphore at value and max 15, and three post a semaphore on which DMA loads wait. When run is set the five lists must start in one cycle, the 36 instructions must issue in 36 consecutive cycles with no bank, semaphore or hazard wait and with the PERF[1] and PERF[13] counts of math starting from idle, and at least eight cycles must start commands of several lists. A stream of 24 such commands follows whose tenth command releases the bank, while the unpacks that fill the other bank wait on the posts of the ninth and tenth. Every cycle without an issue between the first issue and the last must then be a bank wait (PERF[3]), and PERF[13] must still count only the 10 cycles of math starting from idle.
   * - dv/tests/top/test_cmd_flow.py, test_chain_full_queues, test_random_mix_0, test_random_mix_1
     - mxu_top in mxu_tb_top
     - Jobs load A and B into one of two scratchpad buffers, unpack them, compute with one MATH command per K step, pack and store, and every step waits on the semaphore that the step before posts. Background loads and stores at 512-byte strides share the banks of the buffers, and some loads wait on host posts. The lists are filled with run clear up to the first refused push, which the pool rule must predict, and the rest is pushed as room appears, with run cleared every 24 pushes. test_chain_full_queues keeps the semaphore maxima at the buffer depth or at 1, so that posts wait at max, under fixed AXI stalls. The random mixes draw one or two buffers, the maxima (1, 2, 3, 14 or 15), the stall probability of each AXI channel (0 to 0.8), the strides, the host posts and the pause interval from their seeds, which MXU_SEED replaces.
   * - dv/tests/top/test_perf_split.py
     - mxu_top in mxu_tb_top, ROWS = 2 and 8
     - Each part of PERF[1] is predicted from the command stream and the Interface chapter alone, compared exactly or within bounds, and PERF[1] must equal PERF[2] + PERF[3] + PERF[5] + PERF[13]. test_perf_hazard runs MATH commands from a resident operand bank that accumulate into one block in alternating acc_fmt, read a block 1 to 10 instructions after a write of another acc_fmt, clear over such a write, read behind an older write of another format and a newer one of their own, change operand style or passes, use the other half, or wait inside a command. A read is due 10 cycles after the newest write of another acc_fmt to its block, so every issue cycle and the hazard count follow, and the same streams in FP32 alone must count no hazard. test_perf_bank_wait holds the R beats of the load that feeds unpacker A for 48, 49, 96 and 240 cycles after run is set, while math waits for that bank at its first K step, at its second and at the start of the next command. The chapter gives neither the delay from run to a start nor the one from the last R beat to the issue, so PERF[3] must equal the delay of math's irq_o against a run whose bank is already valid, must move cycle for cycle with the last R beat, and must lie within bounds taken from the last R beat and irq_o. test_perf_empty expects 10 empty cycles for one instruction, for one command and for twelve commands back to back, 30 for three commands with math idle between them and 20 when math waits on its own post. test_perf_mix_0 and test_perf_mix_1 fill eight banks through loads under AXI stalls of 0.3 and 0.6 for random MATH commands of every format pair. PERF[2] must equal the model's instruction count and PERF[13] must be 10. Every instruction inside a K step must issue in the cycle that the acc_fmt rule gives, seen through the issue count of mxu_cover, which makes its hazard cycles exact, and PERF[3] and PERF[5] must lie within the bounds that the issue cycles leave after each release.
   * - dv/tests/top/test_math_spec.py
     - mxu_top in mxu_tb_top, ROWS = 2 and 8
     - Rules of the MATH section and the math counters of the Status section, with expected values from the model or from the chapter. test_math_random_fields draws every field of up to 14 MATH commands per burst over its whole width and keeps those that push validation accepts and whose operand slots hold the command's own operand style. Eight bursts run with run clear beside the unpacks that refill and release both operand banks, four commands per unpacker and bank, the first three without release_step. The bursts must reach A tile, B block, row group and accumulator block indices that wrap, two clearing instructions of one command into one block, every op and format pair, both halves, and K steps with and without release. Every accumulator datum, LAST_TAG of both unpackers and math, IRQ_STATUS.done[3], PERF[2], PERF[13] and the PERF[1] partition are compared after each burst. test_math_loop_order runs five MATMUL, ELWMUL and ELWADD commands whose m and n indices meet in shared blocks, and the test computes each result with the loops of the chapter and with six other nestings. At least one other nesting must give another image, and the design must give the chapter's. test_math_forward_gaps reads a block 2 to 10 cycles after its last write at a distance of two instructions, the cycles set by a format wait on another block, and 1 to 10 instructions after its last write with no wait. Every issue cycle must follow the acc_fmt rule, and every datum is compared with the model. test_math_completion_places pushes 20 one-instruction commands that post a semaphore at max 0, the seventeenth also waiting on a semaphore at 0. Exactly 16 must start, with PERF[4] at 0 and QUEUE[3].count at 4. Each host write of value 0 and max 1 must then accept the oldest completion (LAST_TAG[3] and done[3]) and let one more command start, adding 10 to PERF[13], and PERF[4] must count every cycle in which the seventeenth could start but for its wait. test_math_semaphore_wait holds a command that waits on a semaphore behind a command of 320 instructions and two started commands, where PERF[4] must stay 0, and PERF[4] must then count every cycle until the host posts. test_math_wait_split makes a read behind a write of another acc_fmt the first instruction of a K step on the next bank. With that bank valid it must wait 9 hazard cycles and no bank cycle, and with the bank filled only after a host post it must count bank wait alone, PERF[5] staying 0.
   * - dv/tests/top/test_stochastic.py
     - mxu_top in mxu_tb_top, ROWS = 2 and 8
     - The Stochastic rounding sections of the Interface and Numerics chapters. Every datum is compared with the model, and the stochastic ones also with a replay written in the test from the two chapters, which the model must match too. The replay steps its own generators per instruction and per data beat, forms each MATH result in exact rational arithmetic (the lanes of mxu_arith_exact, every term aligned to 23 fractional bits) and rounds it and each pack conversion by the F + R rule. test_sr_random_streams runs six bursts of ten MATH commands of every operation and format pair and five packs of every pair, the flags set and clear, with reseeds to random seeds, 0, all ones and a lane constant, queued back to back. test_sr_accumulate runs stochastic MATMULs into one block over 12 K steps and 3 passes, then into two, three and sixteen blocks, and ten commands that switch between nearest and stochastic into the same blocks, for BF16 and FP16, and the probes must show Dst reads at distances 1, 2 and 3 and from the RAM. test_sr_reseed_order queues C1 stochastic with reseed A, C2 nearest with reseed B, C3 stochastic without reseed and a reseed right behind C3, for MATH and PACK, and skipping C2's reseed or letting C2 step the generators must change C3. test_sr_math_corners reads at distance 1 an all-ones significand at the largest exponent (BF16 overflow, FP16 clamp) or an ordinary value, plus addends that put F + R at 2^16 and at 2^16 - 1 under a seed chosen for it, and covers the BF16 underflow edge, exact results and a value minus itself (+0), with OVF_COUNT and FLUSH_COUNT against the replay. test_sr_pack_corners packs NaN, infinity, signed-zero, INT32-limit and range-edge slots with every stochastic pair, with and without relu, and FP32 slots whose F + R lies on the thresholds of BF16, E4M3, E5M2 and FP16 outputs in pairs and last blocks. test_sr_refused pushes every refused combination, also beside count and alignment faults, and checks PSLVERR, PUSH_STATUS, ILLEGAL, STICKY, IRQ_STATUS, QUEUE and POOL. test_sr_release_words pushes release 1.0 MATH and PACK commands that write words 0 to 4 (0 to 5) while a DMA, an UNPACK and a reseeding command have left words 5 to 7 nonzero, and the stochastic commands after them must continue the earlier sequences. test_sr_reset cuts a stochastic MATMUL and a stochastic pack of 1,024 blocks with rst_ni, and the stochastic commands after it must use seed 0. test_sr_switch_forwarding queues MATMULs that alternate between stochastic and nearest into one to three blocks, so that the first instruction of each command reads the other mode's result at distance 1, 2 or 3, with reseeds of both modes among them. Each probe read is matched with the instruction that makes it, every switch must be forwarded in both directions at each distance, and every reseed must issue while instructions issued in the 9 cycles before it are still in the pipeline (the condition of cov_sr_reseed_in_flight). test_sr_refused_reseed pushes reseeding MATH and PACK commands refused for their format, count or alignment between a stochastic command with reseed and one without, and the later commands must continue the accepted seeds, which the refused seeds would change.
   * - dv/tests/top/test_ordering_spec.py, test_load_completion_seen
     - mxu_top in mxu_tb_top
     - Six rounds in which a load writes an A tile and a load writes a copy area, both at a scratchpad stride that wraps downwards, so that each load's last row is the first row read by the command that waits on its post, unpacker A and a store. The R beats are held back for 20 to 300 cycles, and most rounds run a pack of rows in the same banks beside them. The accumulator, the scratchpad and the stored bytes are compared with the model.
   * - dv/tests/top/test_ordering_spec.py, test_held_posts_in_order
     - mxu_top in mxu_tb_top
     - Five rounds of three to six stores, about a third of them failing, that receive their B responses while an earlier load waits for its R beats, followed by a second load, each command posting a semaphore of its own. The semaphore values, sampled every cycle at the command unit (mxu_cover), must not move before the load completes, and then each post must come in a later cycle than the one before it, in queue order. LAST_TAG[0], done[0], dma_error and the error records are compared after each round.
   * - dv/tests/top/test_ordering_spec.py, test_math_places
     - mxu_top in mxu_tb_top
     - One-instruction MATH commands from a bank left valid, the first, a middle or a late one posting a semaphore whose max is 0. Math must start the commands before it and exactly 16 from it on, which QUEUE[3], PERF[2] and LAST_TAG[3] must show 300 and 500 cycles after run is set, with the model's LAST_TAG[3] agreeing. A SEM write with room must then complete the rest.
   * - dv/tests/top/test_ordering_spec.py, test_unpack_completion_valid
     - mxu_top in mxu_tb_top
     - Eight rounds in which one unpacker fills its region of one or both banks, the other waits on its post and fills its own, and a MATMUL waits on the post of the second. Some rounds fill a region with two commands, the first without release_step. Math must count no bank wait, PERF[13] must be 10 and PERF[1] must be PERF[2] + 10, as for one command from idle.
   * - dv/tests/top/test_ordering_spec.py, test_chain_single_buffer
     - mxu_top in mxu_tb_top
     - Two programs of jobs (load A and B, unpack, MATMUL, pack, store) on one set of buffers and accumulator blocks, so that every job overwrites what the job before it read. Each of the seven edges, four of them write after read, has its own semaphore drawn at random with a random max, and independent loads fill the DMA list. The lists are filled with run clear up to the first refused push, which the pool rule must predict, and again now and then while the chains run, under random AXI stalls per channel. A push refused for room after QUEUE.room read at least 1, or for a full pool after POOL read at least 1, fails the test. The data, the tokens left on the semaphores and LAST_TAG of every list are compared with the model.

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

The monitor of test_cmd_flow.py reads the inputs of mxu_cover, which is bound into mxu_top, at every falling clock edge, so each sample holds the values of its own cycle. It uses eng_cmd_start_i and eng_cmd_i (each engine's start and the command it starts), eng_busy_i, run_i, sem_value_i and sem_max_i. eng_sem_wait_i (a wait that is not granted) is counted for the log only.

Port checks
-----------

Most concurrent assertions of the RTL check a unit's own invariants. The assertions below check instead what a unit promises at its ports, each against a small model kept in its check block, which synthesis does not read. They are active in every unit and top-level test that contains their module. Each was shown to fail on a fault planted in a copy of the RTL, in the test named in the table, and to pass on the shipped RTL.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Assertion
     - Promise
     - Planted fault and test
   * - cmd_start_in_order (mxu_cmd)
     - A start carries the oldest command that was pushed to the engine's list and has not started. The model takes each command from push_cmd_i at its request and keeps it from the cycle of push_ack_o.
     - The math copy of the command RAM stores the top command bit inverted. test_cmd_flow.py, test_pool_lists.
   * - cmd_start_needs_run (mxu_cmd)
     - A command starts only while run_i and the engine's ready input are high.
     - A start ignores run_i. test_pool_lists.
   * - cmd_queue_count (mxu_cmd)
     - queue_count_o of each list equals its accepted pushes, including one answered in the same cycle, minus its starts before the cycle.
     - The count drops in the cycle of a start. test_pool_lists.
   * - cmd_sem_value_follows (mxu_cmd)
     - Each semaphore value equals the value of the cycle before, or the value of a host write answered by sem_ack_o, plus the completions with a post at done_valid_o and an answered host post, minus the starts with a wait. The max changes only by an answered host write.
     - A completion is accepted without its post being granted, and in a second fault a held completion is reported at done_valid_o in every cycle. test_semaphore_values.
   * - cmd_sem_wait_at_value (mxu_cmd)
     - eng_sem_wait_o is raised only for a command with a wait that could otherwise start, and only when the waits started in the same cycle ahead of it in priority order use up the semaphore's value, or when the host writes that semaphore.
     - mxu_sem refuses the last wait that the value allows, which its own sem_waits_refused_at_value also finds in the same cycle. test_semaphore_values.
   * - csr_one_request (mxu_csr)
     - push_valid_o and sem_req_valid_o are never raised together, and never while an earlier request is unanswered.
     - The setup decision ignores busy_q. dv/tests/unit/csr, command_path_requests.
   * - csr_push_cmd_staged (mxu_csr)
     - From a push request to its answer, push_cmd_o holds the CMD words of the last APB writes that completed without PSLVERR.
     - The staging registers clear after a push request. command_path_requests.
   * - dma_err_log_order (mxu_dma_err_log)
     - The count and the oldest record follow a log of eight records kept in arrival order.
     - A record is written at the read pointer. dv/tests/unit/csr, dma_error_log.
   * - dma_err_log_drop_at_full (mxu_dma_err_log)
     - drop_o is raised exactly for a record that finds the log full, unless a pop in its cycle makes room.
     - A pop makes no room for a record of its cycle. dma_error_log.
   * - pack_write_queue_kept (mxu_pack_wq)
     - Every granted scratchpad granule belongs to the oldest beat accepted at the stage port that still owes it, with its address and write flag, at most four beats are between the ports, and last_done_o follows the last granule of a last write beat.
     - The pipeline advances when the head leaves while the tail is full, which overwrites the tail. test_pack_random.py, test_pack_traffic.
   * - unpack_conv_evt_in_row (mxu_unpack_conv)
     - An event follows the load of a floating-point row. NaN or infinity and scale saturation need an element of row_o with the largest exponent of its format (31 for FP16, 255 otherwise), and an FP8 flush needs a zero element.
     - BF16 infinities and NaNs become zero operands. test_numerics_rules.py, test_input_events at ROWS = 2.

The faults of the mxu_cmd rows were shown at the top level at ROWS = 2, because dv/tests/unit/cmd compares the ports of mxu_cmd with its model in every cycle and stops on each of these faults before the assertions see it.

Formal proofs
-------------

``make formal`` runs formal/run.sh, which runs every .sby file in formal/ with ``sby -f`` and fails unless every task of every file ends in PASS. FAIL, ERROR, UNKNOWN and a time-out are failures. A prove task uses k-induction with the stated depth, so a pass holds for every trace length. Each cover task reaches the situations that its properties are written for, which shows that the assumptions do not exclude them. The times below are wall-clock times on a shared machine, of ``make formal`` or of the job's own ``sby`` run.

.. list-table::
   :header-rows: 1
   :widths: 18 30 22 30

   * - Job
     - Property
     - Size
     - Method and result
   * - formal/sem.sby
     - No semaphore post is lost or counted twice, and every value stays within 0..max (table below), with the concurrent assertions of mxu_cmd and mxu_sem.
     - mxu_cmd (ROWS = 1) with its eight semaphores and five engines. The pool and the push checker are cut, so the decode registers are free inputs.
     - k-induction, depth 6 (the step closes at 2): PASS, 23 s. Cover, depth 6: 34 of 34 reached, 12 s.
   * - formal/srcrf.sby
     - An operand bank is never written while math owns it, with the concurrent assertions of mxu_srcrf.
     - mxu_srcrf, ROWS = 1, two banks
     - k-induction, depth 3: PASS, 6 s. Cover, depth 8: 2 of 2 reached, 5 s.
   * - formal/seq_hazard.sby
     - Math never reads a stale accumulator block while a newer value is in flight. Every Dst operand is the newest earlier write to its block, taken from the RAM or from the right forwarding distance, forwarding never crosses a change of accumulator format, no RAM row is read in the cycle in which it is written, and a hazard stall only holds a Dst read behind a newest write of another format. The concurrent assertions of mxu_seq, mxu_seq_loop and mxu_seq_hazard hold as well, apart from the X check.
     - mxu_seq (ROWS = 1, two operand banks seen through the bank handshake) with the shipped forwarding selection (mxu_fwd_sel) and the math pipeline's control stages. Data are replaced by write tags, and one freely chosen block is watched.
     - k-induction, depth 2: PASS, 54 s. Cover, depth 20: 10 of 10 reached, 113 s.

In the forwarding proof the commands, the bank handshake and the completion handshake are free inputs, so every instruction stream that mxu_seq can issue is covered. The commands are only assumed to pass the count rules of push validation (Interface chapter, Push validation), which seq_cmd_legal checks. Each write into the watched block carries the number of writes to that block before it, and the RAM model returns these tags with the read latency of mxu_acc. Because the watched block is any block, the result holds for every block. The cover task reaches a Dst read from the RAM and from each of the distances 1 to 4, an issue after a format-change wait, a clear issued over a write of another format, a read at distance 1 behind a clear, and a hazard stall while the loops hold three commands. The concurrent assertions array_dst_newest, array_read_not_stale and array_self_same_format state the same property in mxu_math_array for every top-level test.

The proof reads the sequencer's sources without SYNTHESIS, so their check blocks and concurrent assertions are part of it. The formal front end reads only boolean properties, so these checks use ``->``, ``$past`` and ``$countones`` in place of ``|->``, ``|=>``, ``$stable`` and ``$onehot0``. formal/seq_hazard.sby gives the sources its own mxu_assert.svh, whose macros leave out the guard at time 0 and the X check (seq_ctrl_known), because the front end reads neither ``$time`` nor ``$isunknown`` and the proof starts in reset with two-valued signals. The checks of mxu_fwd_sel use ``|->`` and ``$onehot0`` and are left to simulation. The harness adds the invariants that close the induction at depth 2. The sequencer's records of started commands follow its loop registers, its counts of open and unaccepted commands follow the pipeline stages, and the writes in flight of every block in the hazard table and in seq_perf_hazard's own record equal those of the stages.

The semaphore and operand file proofs read the RTL with ``FORMAL`` defined and ``SYNTHESIS`` not, so the concurrent assertions, assumptions and cover points of the modules they read are part of the proof. read_slang takes a property only as an expression, with ``$past`` but without implication, ``$stable`` or ``$isunknown``. A check in these modules is therefore written as an expression, and a next-cycle condition is kept in a check register. In this form rtl/common/mxu_assert.svh drops the guard at time 0, and a known check is empty because the formal model has no X. A check on clk_i is evaluated at the clock edge, one step after an immediate assertion of a harness sees the same fault.

In the semaphore proof the engines and the host are free inputs. The only assumptions are their protocols: an engine holds a completion and its payload until it is accepted, and the host leaves at least one idle cycle after each request. cmd_done_held and sem_host_one_at_a_time restate them as assumptions in the RTL. cmd_push_one_at_a_time and cmd_push_cmd_held constrain only the push inputs, which reach nothing but the cut modules. The harness's properties are immediate assertions in formal/mxu_sem_fv.sv, checked every cycle after reset, and the table gives the concurrent assertions of mxu_cmd and mxu_sem that are proved with them. The script removes two of them with ``chformal``, cmd_decode_held and cmd_push_answered, because they describe the pool's decode registers and the push checker's latency, and the proof cuts both modules out. Simulation checks these two with the real modules in every test of mxu_cmd and mxu_top.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Property
     - Concurrent assertion in the RTL
   * - A completion with a post is accepted exactly when its post is granted, and an ungranted post is still presented in the next cycle.
     - cmd_sem_value_follows (mxu_cmd), sem_post_gnt_has_req (mxu_sem)
   * - The value after a cycle is the value at its start, or the value written by the host, plus granted posts minus granted waits.
     - sem_value_promised and sem_max_promised (mxu_sem), cmd_sem_value_follows (mxu_cmd), from the ports of each
   * - The value never leaves 0..max.
     - sem_value_in_range, sem_next_in_range
   * - Waits granted on a semaphore never exceed its value at the start of the cycle, and none is granted on a semaphore that the host writes in that cycle.
     - sem_waits_within_value, sem_no_wait_on_write
   * - Posts granted never exceed the room below max, and a post or wait is refused only when the room or the value is used up.
     - sem_posts_refused_at_room, sem_waits_refused_at_value, cmd_sem_wait_at_value (the bound on the posts has none)
   * - Grants follow the fixed priority DMA, unpack A, unpack B, math, pack.
     - sem_wait_priority, sem_post_priority
   * - Every host request is answered once, a write with value above max is refused, and a host post is refused only when the engine posts of its cycle filled the room.
     - sem_host_answer
   * - After reset every value is 0 and every max is 15.
     - sem_value_promised, sem_max_promised (their check registers reset to these values)
   * - A start needs a valid decode register, a ready engine and CTRL.run, and the semaphore-wait flag is raised exactly for a requested wait that is not granted.
     - cmd_start_needs_run, cmd_start_in_order (the started command was pushed and not yet started), cmd_sem_wait_at_value (the flag only without a start)

In the operand file proof the unpackers and math are free inputs that keep only their handshakes and the rules of the write ports. These assumptions restate the port rules that mxu_srcrf asserts (srcrf_a_write_owned, srcrf_a_step_free, srcrf_a_write_port, srcrf_a_write_range, srcrf_a_write_once, srcrf_a_write_one_kind, their B counterparts, srcrf_read_ready and srcrf_release_ready), so these assertions pass by assumption and show only that the harness stays within the rules. srcrf_owned_a_kept and srcrf_owned_b_kept state the proof's property inside the module. At ROWS = 1 srcrf_elementwise_row_aligned holds for every row, and srcrf_read_tile_range is not built because the proof has all four A tiles.

Coverage
--------

Coverage is measured on the same testbenches. With ``MXU_COVERAGE=1`` the runner builds each model apart (folder name ending in -coverage) with ``--coverage-line --coverage-user`` and without toggle coverage, and each run writes build/coverage/<build>-<test module>[-<test cases>].dat. dv/coverage_report.py then merges the runs with ``verilator_coverage --write``, writes annotated sources with ``verilator_coverage --annotate`` into build/coverage/annotated, and prints the figures per RTL unit (a folder under rtl/) and for the whole RTL. It also writes summary.txt, uncovered.txt, excluded.txt and covers.txt (the hit count of every cover point) into build/coverage. Both scripts place build/ at MXU_BUILD_DIR when it is set.

``make coverage`` runs every test with coverage (``make coverage-tests``) and then the report (``make coverage-report``). CI runs the same two steps, so a figure below the target or a cover point that was never hit fails CI.

The lanes and combiners (rtl/math) are measured by the math array testbench at ROWS = 2 (test_math_array_r2), which runs the same six tests as the ROWS = 8 set on a quarter of the lanes. Verilator instruments every lane and combiner instance apart, and at ROWS = 8 there are 384 of them, so the ROWS = 8 math array build and the error-bound shards are built without coverage. The top-level build leaves rtl/math uninstrumented for the same reason, and its other units are measured there. The merged report counts every file of the shipped file list.

The figures count coverage points. A point is one source location, and it counts as hit when any instance in any run reached it.

* Line coverage is the share of points hit among every point of Verilator's line coverage, that is every block and every branch arm.
* Branch coverage is the share of branch arms hit. These are the points that Verilator files as branch: both arms of an if outside an else-if chain, and both arms of a conditional operator. Case items and the arms of an else-if chain are filed as blocks, so they count in line coverage only.
* The report also gives the blocks alone, which is the figure that ``verilator_coverage --report summary`` calls line.
* Cover properties are counted apart and do not enter these figures.

The report fails below 90% line or 90% branch coverage for any unit or for the whole RTL, and when a cover property has a count of 0 after all runs or a cover point of dv/tests/top/mxu_cover.sv is in no run. It also fails when a file of the shipped file list (rtl/mxu.f) with procedural code has no point in any run, because the total is then incomplete, and when an exclusion no longer matches any point of a measured file.

Exclusions are kept in dv/coverage_exclusions.txt, one a line: a path glob from the repository root, optionally followed by ``:line``, ``:first-last`` or ``:/regex/`` on the source line, then the reason. An entry without a reason is rejected. Every exclusion is listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Points excluded
     - Reason
   * - rtl/math/mxu_combine_accum.sv, the branches of capped_shift, minor_index and at_least
     - Every branch ends in a return (see below).
   * - rtl/pack/mxu_pack_conv.sv, the case items of man_bits and min_normal
     - Every case item is a return.
   * - rtl/unpack/mxu_unpack_pkg.sv, the case items of granule_log
     - Every case item is a return.
   * - rtl/csr/mxu_csr_regs.sv and rtl/csr/mxu_csr_status.sv, the defaults of the read data cases
     - Each case lists all 26 values of csr_reg_e.
   * - rtl/pack/mxu_pack_conv.sv, the defaults of the two cases on the conversion kind
     - The cases list all four values of pack_conv_kind_e.
   * - rtl/pack/mxu_pack_ctrl.sv, the default of the case on out_fmt that sets out_log
     - Code 7 of out_fmt names no format, and mxu_cmd_check refuses a pack command that carries it.
   * - rtl/cmd/mxu_sem.sv, the two if statements that clear wait_order_kept and post_order_kept
     - These signals feed only the assertions sem_wait_priority and sem_post_priority, and the if statements are taken only when a grant breaks the priority order.
   * - rtl/pack/mxu_pack_wq.sv and rtl/unpack/mxu_unpacker.sv, the if statement that sets bank_clash
     - bank_clash feeds only the assertions pack_bank_unique and unpacker_bank_unique, and is set only when two requests of one beat fall in the same bank.

Verilator puts the counter of a branch that ends in a return statement after the return, so the counter never runs. A small module with the same function written both ways was run to confirm this: the branches that return counted 0 while the function was called, and the same branches assigning a variable counted. The function's own entry point still counts, so every such function is known to run.

Cover points
------------

The test plan's cover points are cover properties in dv/tests/top/mxu_cover.sv, a module bound into mxu_top by the top-level testbench build, so they are counted by every top-level test and only there. Each counts the cycles in which its condition holds, with the reset low excluded except for the two reset points. Verilator counts them with ``--coverage-user``. The hit counts below are the merged counts of the last ``make coverage`` run. The points from cov_rn_matmul_fp32 to cov_sr_pack_int32_fp32 were added with the stochastic rounding tests, and their counts are those of a coverage run of test_stochastic.py alone at ROWS = 8.

.. list-table::
   :header-rows: 1
   :widths: 26 58 16

   * - Cover point
     - Condition
     - Hits
   * - cov_in_bf16
     - An unpacker starts a command with input format BF16.
     - 48
   * - cov_in_fp16
     - An unpacker starts a command with input format FP16.
     - 20
   * - cov_in_fp32
     - An unpacker starts a command with input format FP32 (TF32 operands).
     - 2
   * - cov_in_fp8_e4m3
     - An unpacker starts a command with input format FP8 E4M3.
     - 2
   * - cov_in_fp8_e5m2
     - An unpacker starts a command with input format FP8 E5M2.
     - 2
   * - cov_in_int8
     - An unpacker starts a command with input format INT8.
     - 2
   * - cov_passes_1
     - Math starts a command with 1 pass.
     - 34
   * - cov_passes_2
     - Math starts a command with 2 passes.
     - 17
   * - cov_passes_3
     - Math starts a command with 3 passes.
     - 9
   * - cov_passes_4
     - Math starts a command with 4 passes.
     - 7
   * - cov_op_matmul
     - Math starts a matrix multiply.
     - 47
   * - cov_op_elwmul
     - Math starts an element-wise multiply.
     - 11
   * - cov_op_elwadd
     - Math starts an element-wise add.
     - 3
   * - cov_op_elwsub
     - Math starts an element-wise subtract.
     - 6
   * - cov_acc_fp32
     - Math starts a command into an FP32 accumulator.
     - 55
   * - cov_acc_bf16
     - Math starts a command into a BF16 accumulator.
     - 4
   * - cov_acc_fp16
     - Math starts a command into an FP16 accumulator.
     - 7
   * - cov_acc_int32
     - Math starts a command into an INT32 accumulator.
     - 1
   * - cov_fwd_distance_1
     - An instruction at stage A takes its Dst from the instruction issued 1 cycle before it into the same block.
     - 122
   * - cov_fwd_distance_2
     - As above, from the instruction issued 2 cycles before it, with none nearer.
     - 152
   * - cov_fwd_distance_3
     - As above, 3 cycles before it, with none nearer.
     - 176
   * - cov_fwd_distance_4
     - As above, 4 cycles before it, with none nearer.
     - 164
   * - cov_fwd_ram
     - An instruction reads its Dst from the accumulator RAM.
     - 1567
   * - cov_rn_matmul_fp32
     - A MATMUL instruction into an FP32 accumulator issues with the stochastic flag clear.
     - 540
   * - cov_rn_matmul_bf16
     - A MATMUL instruction into a BF16 accumulator issues with the stochastic flag clear.
     - 32
   * - cov_rn_matmul_fp16
     - A MATMUL instruction into an FP16 accumulator issues with the stochastic flag clear.
     - 57
   * - cov_rn_matmul_int32
     - A MATMUL instruction into an INT32 accumulator issues with the stochastic flag clear.
     - 46
   * - cov_rn_elwmul_fp32
     - An ELWMUL instruction into an FP32 accumulator issues with the stochastic flag clear.
     - 5
   * - cov_rn_elwmul_bf16
     - An ELWMUL instruction into a BF16 accumulator issues with the stochastic flag clear.
     - 16
   * - cov_rn_elwmul_fp16
     - An ELWMUL instruction into an FP16 accumulator issues with the stochastic flag clear.
     - 24
   * - cov_rn_elwmul_int32
     - An ELWMUL instruction into an INT32 accumulator issues with the stochastic flag clear.
     - 16
   * - cov_rn_elwadd_fp32
     - An ELWADD instruction into an FP32 accumulator issues with the stochastic flag clear.
     - 101
   * - cov_rn_elwadd_bf16
     - An ELWADD instruction into a BF16 accumulator issues with the stochastic flag clear.
     - 8
   * - cov_rn_elwadd_fp16
     - An ELWADD instruction into an FP16 accumulator issues with the stochastic flag clear.
     - 12
   * - cov_rn_elwadd_int32
     - An ELWADD instruction into an INT32 accumulator issues with the stochastic flag clear.
     - 4
   * - cov_rn_elwsub_fp32
     - An ELWSUB instruction into an FP32 accumulator issues with the stochastic flag clear.
     - 15
   * - cov_rn_elwsub_bf16
     - An ELWSUB instruction into a BF16 accumulator issues with the stochastic flag clear.
     - 4
   * - cov_rn_elwsub_fp16
     - An ELWSUB instruction into an FP16 accumulator issues with the stochastic flag clear.
     - 7
   * - cov_rn_elwsub_int32
     - An ELWSUB instruction into an INT32 accumulator issues with the stochastic flag clear.
     - 17
   * - cov_sr_matmul_bf16
     - A MATMUL instruction into a BF16 accumulator issues with the stochastic flag set.
     - 563
   * - cov_sr_matmul_fp16
     - A MATMUL instruction into an FP16 accumulator issues with the stochastic flag set.
     - 214
   * - cov_sr_elwmul_bf16
     - An ELWMUL instruction into a BF16 accumulator issues with the stochastic flag set.
     - 50
   * - cov_sr_elwmul_fp16
     - An ELWMUL instruction into an FP16 accumulator issues with the stochastic flag set.
     - 35
   * - cov_sr_elwadd_bf16
     - An ELWADD instruction into a BF16 accumulator issues with the stochastic flag set.
     - 15
   * - cov_sr_elwadd_fp16
     - An ELWADD instruction into an FP16 accumulator issues with the stochastic flag set.
     - 26
   * - cov_sr_elwsub_bf16
     - An ELWSUB instruction into a BF16 accumulator issues with the stochastic flag set.
     - 8
   * - cov_sr_elwsub_fp16
     - An ELWSUB instruction into an FP16 accumulator issues with the stochastic flag set.
     - 7
   * - cov_sr_reseed_in_flight
     - An instruction that reseeds math's generators issues while an instruction issued in the 9 cycles before it is still in the pipeline.
     - 25
   * - cov_sr_reseed_nearest
     - An instruction that reseeds math's generators issues for a command without the stochastic flag.
     - 12
   * - cov_sr_pack_fp32_fp32
     - A stochastic PACK command starts with slot_fmt FP32 and out_fmt FP32.
     - 4
   * - cov_sr_pack_fp32_bf16
     - A stochastic PACK command starts with slot_fmt FP32 and out_fmt BF16.
     - 10
   * - cov_sr_pack_fp32_fp16
     - A stochastic PACK command starts with slot_fmt FP32 and out_fmt FP16.
     - 8
   * - cov_sr_pack_fp32_e4m3
     - A stochastic PACK command starts with slot_fmt FP32 and out_fmt E4M3.
     - 6
   * - cov_sr_pack_fp32_e5m2
     - A stochastic PACK command starts with slot_fmt FP32 and out_fmt E5M2.
     - 6
   * - cov_sr_pack_bf16_bf16
     - A stochastic PACK command starts with slot_fmt BF16 and out_fmt BF16.
     - 3
   * - cov_sr_pack_bf16_fp32
     - A stochastic PACK command starts with slot_fmt BF16 and out_fmt FP32.
     - 3
   * - cov_sr_pack_bf16_fp16
     - A stochastic PACK command starts with slot_fmt BF16 and out_fmt FP16.
     - 3
   * - cov_sr_pack_bf16_e4m3
     - A stochastic PACK command starts with slot_fmt BF16 and out_fmt E4M3.
     - 3
   * - cov_sr_pack_bf16_e5m2
     - A stochastic PACK command starts with slot_fmt BF16 and out_fmt E5M2.
     - 5
   * - cov_sr_pack_fp16_fp16
     - A stochastic PACK command starts with slot_fmt FP16 and out_fmt FP16.
     - 3
   * - cov_sr_pack_fp16_fp32
     - A stochastic PACK command starts with slot_fmt FP16 and out_fmt FP32.
     - 3
   * - cov_sr_pack_fp16_bf16
     - A stochastic PACK command starts with slot_fmt FP16 and out_fmt BF16.
     - 5
   * - cov_sr_pack_fp16_e4m3
     - A stochastic PACK command starts with slot_fmt FP16 and out_fmt E4M3.
     - 3
   * - cov_sr_pack_fp16_e5m2
     - A stochastic PACK command starts with slot_fmt FP16 and out_fmt E5M2.
     - 3
   * - cov_sr_pack_int32_fp32
     - A stochastic PACK command starts with slot_fmt INT32 and out_fmt FP32.
     - 5
   * - cov_pool_full
     - A push is refused because the command pool is full (REFUSE_FULL).
     - 2
   * - cov_list_reserve
     - A push is refused because the free entries are held in reserve for other lists (REFUSE_LIST_FULL).
     - 8
   * - cov_sem_wait_at_zero
     - An engine waits on a semaphore whose value is 0.
     - 4976
   * - cov_sem_at_max
     - A semaphore with a nonzero max holds its max.
     - 10
   * - cov_spad_bank_conflict
     - Two scratchpad requests meet in one bank.
     - 742
   * - cov_dma_page_split
     - The DMA ends a burst at a 4 KiB page boundary within a row and continues the row in the next page.
     - 50
   * - cov_dma_rd_slverr
     - A read beat is accepted with SLVERR.
     - 56
   * - cov_dma_rd_decerr
     - A read beat is accepted with DECERR.
     - 48
   * - cov_dma_wr_slverr
     - A write response is accepted with SLVERR.
     - 2
   * - cov_dma_wr_decerr
     - A write response is accepted with DECERR.
     - 3
   * - cov_reset_mid_traffic
     - rst_ni falls while an engine is busy or an AXI transaction is outstanding.
     - 2
   * - cov_reset_after_drain
     - rst_ni falls while the engine is quiet (run 0, no DMA command in progress, no AXI transaction outstanding), after a command has started since the previous reset.
     - 1

Whether a stochastic result was rounded up is not seen at the boundaries between the units of mxu_top, so the stochastic points count the issue of instructions and the start of packs. The replay of test_stochastic.py records rounding up and truncation instead, and its corner tests require both at every edge they build.

The forwarding points are sampled at stage A, where an instruction that reads its block takes its Dst from the nearest instruction ahead of it into the same block, or from the RAM. Distance 3 is reached at the top level by the random stream of test_corners.py and at the array's ports by the forwarding_chains test of the math array testbench.

The RTL has four cover properties of its own (pool_list_takes_all, pool_back_to_back in mxu_cmd_pool, sem_posts_held_at_max and sem_waits_partly_granted in mxu_sem), which the report counts and checks in the same way.

CI run time
-----------

``.ci/run`` installs the system packages and the Python environment and runs ``make ci``. Its five stages do not depend on one another, so make runs them side by side, and each appends its wall-clock and processor seconds to build/ci-times.txt. The tests stage ends with the coverage report, which thus runs while the longer stages are still going. The targets are ten minutes for lint, tests and elab and thirty minutes for the whole of ``.ci/run`` on the 8-core machine. A machine with 2 cores must finish well inside 120 minutes, because a run past that never lands. On two cores the processor seconds of all stages, divided by two, set the least wall-clock time.

Every job count follows from ``nproc``, which counts only the cores that ``taskset`` leaves to the run. ``make ci`` has one job slot per stage and one per core, and the C++ compiles of every model build take their slots from it, so parallel builds never start more compilers than that. Formal and mutants, which have the longer budget, run under ``nice``. Their processes stay in the session of make, because the kernel's autogroup scheduling gives each session an equal share of the machine whatever its nice value.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - What keeps it short
   * - lint
     - The format check, Verilator and slang at ROWS = 8 and 2, and the checks of the unpack unit and the Dst select at the sizes of their layout builds are seven make targets that run in parallel.
   * - elab
     - One Yosys run reads the full design at ROWS = 8 and runs ``proc``, the latch check and ``check -assert``. It needs about three minutes of processor time and 5 GB of memory, so it stays at ROWS = 8.
   * - formal
     - The SymbiYosys jobs run side by side, at most one per core.
   * - tests
     - dv/mxu_runner.py runs every simulated test in a pytest process of its own, one process per core. The first test of each testbench runs alone and builds the models, which the other tests of the testbench then share, one build per configuration. The top-level tests thus share the ROWS = 8 coverage build, except the ROWS = 2 cases of test_math_stream, test_numerics_rules and test_numerics_spec, which share an uninstrumented build, because the coverage figures are those of the ROWS = 8 build. A lock on each build folder keeps two processes from building the same model. The model tests run one process per file. Each test's wall-clock and processor seconds go to build/test-times.txt. The runner takes the outcome of each process from its exit code and its JUnit report and prints it as PASS, XFAIL or FAIL. XFAIL is a test marked as an expected failure that failed, and the closing line counts these apart from the passes. Every such mark runs as strict, so an unexpected pass fails, and so do a skipped test and a report that is missing, unreadable or empty.
   * - mutants
     - One job per core, each keeping one copy of the tree (``make mutants`` runs three). The models are built from source paths relative to the build folder, so the generated C++ is the same in every copy, and ccache serves every object that a fault leaves unchanged to all jobs. The baselines and rows are ordered so that no job compiles a model that the cache is about to hold or waits while another item is ready (:doc:`mutants`). Every top-level row uses the ROWS = 2 build (:doc:`mutants`), so the mutant stage builds no top-level model at ROWS = 8. The proofs of the four equivalent rows run with the mutants and take about 26 s of one job.

Every model is compiled at ``-O1`` (MXU_OPT_FAST in dv/mxu_runner.py) instead of Verilator's default ``-Os``. On the largest file of the top-level ROWS = 8 coverage build (4.5 MB of C++), gcc took 33 s of processor time at ``-Os``, 12 s at ``-O1`` and 8 s at ``-O0``. The unit cmd test simulated in 21 s at both ``-Os`` and ``-O1``.

The whole of ``.ci/run`` is timed on a clean clone with an empty HOME. From the top of the clone::

   rm -rf build && HOME=$(mktemp -d) /usr/bin/time -f "ci %e s wall" .ci/run > ci.log 2>&1; tail -n 1 ci.log; cat build/ci-times.txt build/test-times.txt

A run pinned to two cores puts ``taskset -c 6,7`` in front of ``.ci/run``.

.. list-table::
   :header-rows: 1
   :widths: 14 15 15 14 14 14 14

   * - Stage
     - 8 cores, current RTL (commit af9bc30)
     - 8 cores, this release (commit 18900e9)
     - 8 cores, this release (commit 565a570)
     - 8 cores, this release (commit 4bd0c9b)
     - 8 cores, this release (commit c5e9054)
     - 2 cores, previous release (commit 3f7330c)
   * - lint
     - 120 s (129 s)
     - 58 s (55 s)
     - 56 s (61 s)
     - 97 s (102 s)
     - 648 s (113 s)
     - 158 s (83 s)
   * - elab
     - 166 s (132 s)
     - 95 s (65 s)
     - 99 s (79 s)
     - 170 s (136 s)
     - 909 s (142 s)
     - 337 s (116 s)
   * - formal
     - 799 s (384 s)
     - 418 s (199 s)
     - 302 s (134 s)
     - 569 s (258 s)
     - 2039 s (272 s)
     - 1454 s (243 s)
   * - tests
     - 815 s (5176 s), coverage report passed
     - 421 s (2603 s), coverage report passed
     - 579 s (2910 s), coverage report passed
     - 544 s (3430 s), coverage report passed
     - 1864 s (3677 s), coverage report passed
     - 1387 s (2204 s), coverage report passed
   * - mutants
     - 1282 s (4143 s), 30 killed, 4 proved equivalent, none surviving
     - 631 s (1562 s)
     - 637 s (1765 s)
     - 870 s (2786 s)
     - 2493 s (3069 s)
     - 2663 s (2547 s)
   * - .ci/run
     - 1295 s, passed
     - 641 s, passed
     - 648 s, passed
     - 885 s, passed
     - 2784 s, passed
     - 2681 s, passed

Each figure is wall-clock time with processor time in parentheses. The processor time of formal counts only the make and sby processes, not the solvers they start. The runs of commits af9bc30, 18900e9, 565a570 and 4bd0c9b had the machine to itself. In the run of commit af9bc30 the mutant stage fails on any surviving row, and it passed with none surviving. An earlier run of this release's RTL (commit b6029ec) passed in 1,253 s beside a layout on seven flow threads. The run of commit c5e9054 shared the machine with two layouts, the engine synthesis and other simulations at a load average of 20 to 35. The tests stage of commit af9bc30 holds 171 top-level tests, 32 of them also at ROWS = 2. Commits after the run of commit af9bc30 change only documents and syn/gls/reset_tb.py, which CI does not run. An earlier run of this release, pinned to four cores beside two layouts, passed every stage but the coverage report, which failed on an exclusion that the unpacker's split had left without a point, and the exclusion was dropped.

Results
-------

The unit testbenches and the model tests were run with the assertions on, and the unit testbenches also with coverage. Every test passed.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Testbench
     - Result
   * - dv/tests/unit/model
     - 268 tests passed (no RTL, so no coverage). The model agreed with mxu_arith_exact on all 112,640 datums of their comparison, flags included. A copy of the checker with each of seven misread rules (lane products or lane sums rounded with the other tie, the Dst term rounded towards positive infinity, phases 1 and 2 with their adjustments swapped, A's bits 4 to 0 taken for bits 5 to 1, a lane exponent of 512 or more kept, and a BF16 result rounded to ten bits and then cut to seven) made the comparison fail.
   * - dv/tests/unit/cmd
     - 11 tests passed in the 8-core CI run of this release, with coverage
   * - dv/tests/unit/csr
     - counter_clear_cycle passed in the 8-core CI run of this release, with coverage. command_path_requests and dma_error_log were added after that run and passed without coverage.
   * - dv/tests/unit/spad
     - test_spad (random traffic at three seeds) and test_spad_layout_banks (the same tests at two banks) passed in the 8-core CI run of this release
   * - dv/tests/unit/srcrf
     - test_srcrf and test_srcrf_layout_build (4-bit elements) passed in the 8-core CI run of this release
   * - dv/tests/unit/math
     - 10 tests passed (five in the ROWS = 8 set, and the error bound as a reset check and four shards). The six tests of test_math_array_r2 passed at ROWS = 2 with coverage.
   * - dv/tests/top
     - In the 8-core CI run of commit af9bc30 the 203 top-level test runs (171 tests, with test_math_stream, six tests of test_numerics_rules, the five of test_perf_split, the four of test_numerics_spec, the six of test_math_spec and ten of test_stochastic also run at ROWS = 2, uninstrumented) ran in the ROWS = 8 coverage build, and all passed, none of them marked as an expected failure. test_utilization and test_utilization_strict check the 90% target in every run and passed.
   * - dv/tests/top/test_perf_split.py
     - The five tests passed at both sizes in the CI run of commit 565a570, and before it with MXU_SEED 1 to 4. The counters agreed with the Interface chapter in every stream. test_perf_hazard counted 81, 45, 35 and 29 hazard cycles in its four streams, 9 down to 0 for reads 1 to 10 instructions behind a write of another accumulator format, and none with every command in FP32. test_perf_bank_wait counted 77, 78, 125 and 269 bank-wait cycles for the first K step with the load's R beats held 48, 49, 96 and 240 cycles, each equal to the delay of math's interrupt against a run whose bank was already valid. Four deliberate errors in the expected values, one run each at ROWS = 2, made the tests fail: the hazard rule one cycle short, the bank wait one cycle long, ten instead of thirty empty cycles for three commands with math idle between them, and the lower bound of PERF[5] in the mix one higher.
   * - dv/tests/top/test_spec.py
     - All 22 tests passed in the 8-core CI run of this release. In their first run, in an earlier release, test_irq_latency expected a write to take effect at the end of its access cycle, which the Interface chapter did not state, while test_registers and test_irq_every_list expected it at the end of the setup cycle, as the design does. The chapter now states the setup-cycle rule, and test_irq_latency checks irq_o against it.
   * - dv/tests/top/test_rates.py
     - All nine tests passed in the 8-core CI run of this release. In the previous release test_math_short_commands and test_pack_rate failed and were marked as expected failures: 48 one-instruction MATH commands took 73 cycles from the first issue to the last at ROWS = 2, because the sequencer's completion queue held eight commands, and pack took 2.25 busy cycles per dense FP32 block, because a pair of blocks waited for its second block to be written into the ring. With a completion queue of 16 entries the 48 commands issue in 48 cycles at ROWS = 2 and 8, with PERF[13] at 10, and pack takes 2.00 cycles per block for every output format at ROWS = 8. test_math_short_commands_beside_dma failed on the first read port of the command pool (32 commands in 46 cycles beside 16 DMA loads) and passes with math's own read port.
   * - dv/tests/top/test_math_stream.py
     - Both cases passed in the 8-core CI run of this release. Before the completion queue was enlarged, with seed 6101, the six bursts of one accumulator format lost 1 to 6 cycles each between the first issue and the last, at command boundaries after runs of one- and two-instruction commands, with no wait counted, while every accumulator datum matched the model.
   * - dv/tests/top/test_pack_stress.py
     - The four tests passed in the 8-core CI run of this release, and before it at ROWS = 2 (MXU_TOP_ROWS=2) on the packer before and after its change. In test_pack_strides, the FP32 to FP16 pack of three column blocks at a row stride of 32 bytes left 64 of the 128 granules that it writes with several values (16 of 128 at ROWS = 8) holding a value other than the one written last in command order, which the Interface chapter allows. In test_pack_reset the cut packs held 88 and 368 new granules (ROWS = 2) of 256 and 512, and none outside their old and new values.
   * - dv/tests/top/test_pack_random.py
     - The three tests passed in the CI run of commit 4bd0c9b. Before it, run by dv/mxu_runner.py with two jobs on the builds without coverage, on a shared and loaded machine, all three passed at ROWS = 8 (test_pack_corners in 54 s, test_pack_traffic in 60 s and test_pack_pipeline in 42 s of processor time, 157 s together) and at ROWS = 2 (28, 29 and 23 s, 80 s together). Every output datum matched the reference conversion and the model. In test_pack_corners every pair of slot format and FP8 or INT8 output was packed with and without saturation, and pack_sat, numeric, done[4] and irq_o followed the rules after each of the 120 packs. In test_pack_traffic math held pack reads for 552 cycles at ROWS = 8 and 742 at ROWS = 2, and 17 packs started with no idle cycle of pack before them at each size. Two deliberate errors put into the test's reference conversion for one run each (the FP16 NaN pattern 0x7E01, and INT8 ties rounded downwards) made test_pack_corners fail at ROWS = 2.
   * - dv/tests/top/test_pack_spec.py
     - The four tests passed at ROWS = 2 (MXU_TOP_ROWS=2) and at ROWS = 8, run by dv/mxu_runner.py with two jobs on the builds without coverage, in 36 s and 57 s of processor time, the longest being test_row_strides_wrap with 22 s and 37 s. They also passed with MXU_SEED set to 1 to 4 at ROWS = 2 and to 1 and 2 at ROWS = 8. They found no fault of the design, and a reading of the model's pack against the PACK section found no disagreement. In test_whole_block_reads the packed copies held 142 different counts of sums from inside the math command at ROWS = 2 and 64 at ROWS = 8, every copy a whole block. In test_row_strides_wrap the last rows of the eleven packs passed the end of the scratchpad 592 times at ROWS = 2 and 560 times at ROWS = 8. Four deliberate errors in a copy of the file, each run once at ROWS = 2, made their tests fail: one bit flipped in the first expected INT8 output of every pack (test_scale_words_at_start), the outputs expected from the stale scale words (test_scale_words_after_wait), bit 7 flipped in the last expected word of every pack (test_row_strides_wrap) and one slot of the expected sum off by one (test_whole_block_reads).
   * - dv/tests/top/test_numerics_rules.py
     - Its 15 tests passed in the 8-core CI run of this release, the six simulated ones at both sizes. Their first run found the model, not the design, wrong: an FP32 input with exponent field 0 whose rounding to ten mantissa bits carries (0x007FFFFF) became the operand 2^-126 in the model, while the unpack rules make every input of exponent field 0 zero, and the design does. The model is corrected, and its unit test of the FP32 conversion holds two such inputs.
   * - dv/tests/top/test_numerics_spec.py
     - The four tests passed at ROWS = 2 (MXU_TOP_ROWS=2) and ROWS = 8, run by dv/mxu_runner.py with two jobs on the builds without coverage, in 30 s and 65 s of processor time, the longest being test_matmul_rounding with 11 s and 27 s. They also passed with MXU_SEED set to each of 1 to 8 at ROWS = 2 and 1 to 3 at ROWS = 8. They have not yet been part of a CI run. Every slot, count and operand equalled the checker or the unpack rules, in the design and in the model. The first seed runs failed on the checks of what the stream reaches, not on any result, until the reread in another format and the command of four passes were placed in every round by rule. Four deliberate errors made the tests fail at ROWS = 2, one run each: a bit of one expected slot flipped (test_matmul_rounding), the scale byte of the neighbouring 32 bytes (test_fp8_scale_steps), one overflow too many (test_limits_counted), and lane sums aligned with ties away from zero in a copy of the checker (test_matmul_rounding and test_elementwise_rounding).
   * - dv/tests/top/test_spad_fairness.py
     - The four tests passed in the 8-core CI run of this release. At both sizes the short transfers of 8 beats took 32 to 34 cycles (store, bound 58) and 27 to 28 cycles (load, bound 52) beside the other traffic. On the DMA before its turn was kept until a beat is granted, test_dma_store_fairness took 652 to 657 cycles and test_dma_load_fairness 648 to 654 and both failed, while test_dma_fairness_with_pack passed, because only three requesters on bank 0 catch that fault. test_fp8_unpack_rate measured 64.0 bytes per cycle with scale_addr 0x4040 and 32.0 with 0x4000. test_dma_turn_held was added later and passed at ROWS = 2 (MXU_TOP_ROWS=2) and in the CI run of commit 4bd0c9b at ROWS = 8. On the DMA that gave the requester to the other path while a beat presented alone waited, it failed on the assertion of mxu_cover when the short store's first beat arrived.
   * - dv/tests/top/test_control_rules.py
     - The twelve tests passed at ROWS = 8 and at ROWS = 2 (MXU_TOP_ROWS=2), run by dv/mxu_runner.py with two jobs on the builds without coverage, in 74 s of wall-clock and 97 s of processor time at ROWS = 8 on a loaded machine, and they passed in the 8-core CI run of this release. Three rows of the mutant table, run against these tests instead of their own (M001 against test_post_order, M004 against test_wait_at_start and M030 against test_error_log_full, at ROWS = 2), were killed. At ROWS = 8 test_clear_race measured done[0] set 15 cycles after the edge that ends the doorbell's setup cycle, and in test_wait_at_start the unpack behind the held one had started and taken its semaphore.
   * - dv/tests/top/test_races.py
     - The three tests passed in the 8-core CI run of this release, and before it at ROWS = 8 and at ROWS = 2 (MXU_TOP_ROWS=2) on the builds without coverage. The figures were the same at both sizes. Before the run bit followed a halt in its own cycle, the halt took effect 4 cycles after the edge that accepted the failing R beat, and no other halt cycle explained more than 23 of the 26 outcomes. Host writes of SEM and host posts both met the engines in the cycle after the edge that ends their setup cycle, and every other delay from -1 to 4 left at least 5 of the 14 outcomes of its kind unexplained. Outcomes predicted by four altered rules (a wait granted in the cycle of a host write, an engine post lost by that write, a wait that makes room for a host post, and a host post served ahead of an engine post) were fitted in the same way outside the test, and none left a delay that explains every outcome of the kind of request it alters. The dma_error, nan_inf and pack_sat events came 11, 10 and 9 cycles after the CTRL write that set run. The first run of test_semaphore_race placed the host request at the edge that ends its setup cycle, as for an ordinary write, and failed on 17 of its 28 outcomes, all of which a delay of one cycle explains.
   * - dv/tests/top/test_reset_spec.py
     - The seven tests before test_reset_whole_halves passed in the CI run of commit cfebf62, and before it at ROWS = 2 (MXU_TOP_ROWS=2) and at ROWS = 8, run by dv/mxu_runner.py with two jobs on the builds without coverage, in 34 s and 35 s of processor time, the longest being test_halt_while_running with 8 s at ROWS = 8. They also passed with MXU_SEED set to 1 to 24 at ROWS = 2 and 1 to 4 at ROWS = 8. No design fault was found. In test_reset_keeps_rams the reset came after 88 of the 512 beats of the cut load, which left 178 granules new, 846 old and none of other values, and every other granule and block kept its contents at both sizes. In test_reset_cuts_engines 16 AR and 16 AW requests were accepted before the reset and again after it. In test_status_against_axi STATUS read quiet 5 to 8 cycles after the last AXI response in all six rounds, and test_halt_while_running halted with 11 of its 46 commands still queued at ROWS = 2. An ordinary access set up in reset was answered at the third falling edge after rst_ni rose, and a DOORBELL, SEM or SEM_POST write two or three edges later. Four deliberate errors put into the expected values of a copy, each run once at ROWS = 2, made their tests fail: one bit flipped in a kept accumulator slot (test_reset_keeps_rams), PERF[11] expected 16 bytes higher at quiet (test_status_against_axi), LAST_TAG expected to name the command before the last one started (test_halt_while_running) and 15 read bursts expected after the reset (test_reset_cuts_engines). test_reset_whole_halves was added when the model came to keep its images through a reset, and the eight tests then passed at ROWS = 8 and at ROWS = 2 (MXU_TOP_ROWS=2), run by dv/mxu_runner.py with two jobs on the builds without coverage, in 73 s and 63 s of processor time. They have not yet been part of a CI run. test_reset_whole_halves compared 8, 8 and 16 blocks in its three checks at both sizes, and it failed on the model that forgets its images at a reset, which compared no block after it, and with one bit of a kept slot flipped in the model after the first reset. The read check of mxu_acc (acc_pack_rd_data) with its record of written blocks kept from power-up, as a withdrawn change had it, failed at ROWS = 8 in test_unpack_b_rate at 14,383.75 ns, when its dump read block 29 of half 0, in test_elementwise at 4,466.25 ns, when its first dump read block 26 of half 1, and in test_reset_whole_halves at 1,186.25 ns, on block 29 of half 0 again. No command writes these blocks. Verilator's first evaluation at time 0 sees a rising edge of clk, because the clock input and the testbench's clock net start at different random values (``--x-initial unique``), and in these runs the reset synchronizer's random state was out of reset. The check's register of a pending write held a write of that block at random, so its record took the block as written, and the first reset, which clears only the pending write, kept it. The check was wrong and the design was not, since the accumulator is undefined from power-up until written.
   * - dv/tests/top/test_control_spec.py
     - The first eight tests passed at ROWS = 2 (MXU_TOP_ROWS=2) and at ROWS = 8, run by dv/mxu_runner.py with two jobs on the builds without coverage, in 35 s and 45 s of processor time on the shared machine. They found no fault of the design, but a probe written beside them found that a command waiting on the post of a failing load started although halt_on_error was set, which test_halt_before_waiter now checks. It failed on the RTL before the fix and passed after it, and all nine passed in the CI run of commit cfebf62. Five deliberate errors put into the expected values of a copy, for one run each at ROWS = 2, made their tests fail: STATUS.halted expected clear after an illegal push with run clear (test_halt_events), ILLEGAL taken from every illegal push (test_refusal_effects), a clear in the event's cycle expected to clear the bit (test_clear_races), the error records expected newest first (test_held_completions) and the first AR request expected one cycle later (test_refused_host_race). No bit outside a field read back as 1. In test_clear_races the numeric events came 9 to 33 cycles after run was set and the dropped record 12, and a DMA_ERR_POP[1] in the cycle of the drop left the overflow flag set and the dropped count at 1. In test_refusal_effects the pushes reached every reason at least three times, with 64 accepted. test_address_decode, test_register_fields, test_irq_matrix and test_refusal_effects also passed with MXU_SEED set to each of 1 to 8 at ROWS = 2.
   * - dv/tests/top/test_cmd_flow.py
     - The six tests passed at ROWS = 8 and at ROWS = 2 (MXU_TOP_ROWS=2) on this release's RTL, run by dv/mxu_runner.py with one job on the builds without coverage. At ROWS = 8 they took 150 s of processor time, the longest being test_chain_full_queues with 47 s, and at ROWS = 2 they took 73 s. Other work kept the load average of the 8-core machine near 25, so the wall-clock times (308 s and 93 s) are upper bounds. test_random_mix_0 also passed with MXU_SEED set to each of 1 to 16 at ROWS = 2 and 1 to 4 at ROWS = 8. In test_math_every_cycle the 36 instructions issued in 36 cycles with PERF[1] at 46 and PERF[13] at 10, the five lists started in one cycle, and 21 cycles started commands of two to five lists (ROWS = 8), and the stream with a bank stall issued its 24 instructions in 46 cycles with 22 bank wait cycles (ROWS = 2). In test_semaphore_values the three lists that a value of 3 admits started in one cycle, and at max - 1 the post of pack was granted first. At ROWS = 2 test_chain_full_queues queued 69 of its 160 commands with run clear before the pool was full, and 276 later pushes were refused for room while the engines ran. The six tests passed in the CI run of commit 4bd0c9b.
   * - dv/tests/top/test_datamove_spec.py
     - The eight tests passed at ROWS = 2 (MXU_TOP_ROWS=2) and at ROWS = 8, run by dv/mxu_runner.py with two jobs on the builds without coverage, on a loaded machine, in 75 s of processor time at ROWS = 2 and 114 s at ROWS = 8, the longest being test_unpack_stride_rates with 31 s at ROWS = 8. At ROWS = 2 they also passed with MXU_SEED set to 1 to 4, and test_dma_random_stream with 1 to 8. No design fault was found. With AWREADY held low the DMA sent its first W beat within 9 cycles of the push of every store, and up to 20 beats of several bursts before any AW request was accepted. Every unpack case at a full-rate stride or a multiple of 512 bytes took exactly the cycles of its bound, 128 bytes per cycle (64 for E4M3, at all 30 values) or one row per cycle, and the other strides took cycles in between, for example 128 busy cycles for four BF16 steps of unpacker B at a row stride of 0xB0 (ROWS = 8) against 64 at full rate. All twelve rounds of test_load_store_granules stored old and new granules together, and the load and the store of test_requester_alone moved half a beat per cycle each (998 R and 998 W beats in 1,996 cycles at ROWS = 8). A trace of the same transfers at ROWS = 2 showed them alternating cycle by cycle. A reading of the model against the DMA section found the model, not the design, wrong. It did not take AXI addresses modulo 2^48, and it indexed its memory image with the whole address, so a row past the top of the AXI space or above the image failed in the model. test_address_wrap and test_dma_error_beats therefore push equivalent commands to the model. The model now wraps row and burst addresses modulo 2^48 and repeats its memory image as the testbench memory does, and test_dma_wrap_records pushes such rows to both. Four deliberate errors in the expected values, each run once at ROWS = 2 in a copy of the file, made their tests fail: one bit flipped in the first byte of every loaded granule, 15 instead of 16 outstanding bursts, one bit flipped in each expected record address, and every unpack bound one cycle lower, which failed 240 of the 252 cases. The other twelve are unpacker B cases at ROWS = 2 outside the table, where a block of two rows is read faster than one row per cycle.
   * - dv/tests/top/test_math_spec.py
     - The six tests passed at ROWS = 2 (MXU_TOP_ROWS=2) and at ROWS = 8, run by dv/mxu_runner.py with two jobs on the builds without coverage, in 29 s and 44 s of processor time, the longest being test_math_random_fields with 11 s and 19 s. At ROWS = 2 they also passed with MXU_SEED set to each of 1 to 4. They have not yet been part of a CI run. They found no fault of the design, and the model gave the image of the chapter's loop order in every case of test_math_loop_order. With 20 commands held on their posts exactly 16 started, PERF[1] read 26 with 10 empty cycles, and each accepted completion let one more command start and added 11 to PERF[1]. PERF[4] stayed 0 while 16 completions were held and behind the long command. A read behind a write of another format at the start of a K step waited 9 hazard cycles with the next bank valid, and with that bank filled 200 cycles after run it counted 224 bank wait cycles and no hazard. Four deliberate errors put into the expected values of a copy, for one run each at ROWS = 2, made their tests fail: one bit of an expected accumulator datum flipped (test_math_random_fields), 15 completion places instead of 16 (test_math_completion_places), format waits one cycle shorter (test_math_forward_gaps) and the expected image taken from another loop nesting (test_math_loop_order). A wait whose bank becomes valid inside its hazard window, which the Status section splits between PERF[3] and PERF[5], is not tested, because no stimulus places that cycle.
   * - dv/tests/top/test_stochastic.py
     - The eight tests passed at ROWS = 2 (MXU_TOP_ROWS=2) and at ROWS = 8, run by dv/mxu_runner.py with two jobs on the builds without coverage, in about 80 s and 165 s of processor time, the longest being test_sr_accumulate with 33 s at ROWS = 8. They also passed with MXU_SEED set to each of 1 to 4 at ROWS = 2 and to 1 and 2 at ROWS = 8, and with coverage at ROWS = 8. They have not yet been part of a CI run. No design fault was found, and the model agreed with the test's replay on every datum that the replay computed. The tests were written before the design rounded stochastically, and on the RTL without it each of them failed, test_sr_refused on the pushes that the design accepted and the others on their stochastic results. test_sr_pack_corners passed once the packer rounded stochastically, and the others once the combiner did. test_sr_switch_forwarding and test_sr_refused_reseed were added later and passed at both sizes on the current RTL, with the other eight, in 332 s of processor time for the ten. Every switch between the modes was forwarded at distances 1 to 3 with no read from the RAM, and all twelve reseeds issued with instructions in the pipeline.
   * - dv/tests/top/test_ordering_spec.py
     - The five tests passed at ROWS = 2 (MXU_TOP_ROWS=2) and at ROWS = 8, run by dv/mxu_runner.py on the builds without coverage, in 37 s and 59 s of processor time, the longest being test_chain_single_buffer with 20 s and 35 s. At ROWS = 2 they also passed with MXU_SEED set to each of 1 to 8. No design fault was found. After each held load every later DMA command posted in the next cycle after the one before it, so a round of four stores and a load posted in the five cycles after the load's post. Math started exactly 16 commands from the one whose post was held, and every unpack round counted no bank wait. test_chain_single_buffer queued 69 commands with run clear before the first refusal in every program, 64 in the pool and 5 in the decode registers. A reading of the model against the Completion section found the model wrong. It set LAST_TAG and done when a command finished, before its post was granted, which no test saw because the model was compared at idle only. It now sets them when the post is granted, and test_math_places compares its LAST_TAG[3] while a post is held. Five deliberate errors in the expected values, each run once at ROWS = 2 in a copy of the file, made their tests fail: the first two posts expected in swapped order, 15 completion places instead of 16, PERF[13] expected one lower, one bit flipped in the first stored byte of each copy, and a token expected on the pack's semaphore.
   * - dv/tests/unit/math/test_math_bound16.py
     - Passed on the merged RTL of the math array, the sequencer and the packer, run by dv/mxu_runner.py with two jobs on two cores, its shards two at a time, in 123 s of wall-clock and 137 s of processor time. No datum lay outside its bound, and every result and status count matched the model. Of the 320,000 FP16 datums of each case and pass count, 1,035 to 4,150 were left out to nearest and 239 to 1,864 stochastically, and the three results that the design flushed were among them. The worst ratios are given in the table below. With 40,000 blocks (MXU_BOUND16_BLOCKS=40000, 10,000 per case) the test passed in 482 s of wall-clock time, with worst ratios at one pass of 0.862 and 0.983 for BF16 to nearest and stochastically and 0.644 and 0.681 for FP16. A copy whose stochastic bound took half a unit for the final rounding, as to nearest, failed with 1,289 datums outside it, all of them BF16 stochastic results and the worst at 1.96 times that bound, so the full unit of the chapter is needed.
   * - dv/tests/top/test_stochastic_stats.py
     - Passed at ROWS = 8 on the merged RTL, run in the same way, in 91 s of wall-clock and 71 s of processor time (59,213 cycles). The BF16 walks ended between 4.375 and 5.875 with a mean of 4.9905 against the exact 5 (interval 3.703 to 6.875), and the FP16 walks between 1.4385 and 1.5615 with a mean of 1.49957 against 1.5 (interval 1.3799 to 1.6270). Their sums were 9.7 and 0.45 off, of 62.8 and 4.68 allowed, and both walks to nearest stayed at 1.0. The round-up counts of the pack were at most 2.83 standard deviations from their means, 30,573 in all against 30,726.6 (bound 620). No 64-step window repeated in either unit, and the lanes rounded up 109 to 151 times in 256 steps (math) and 232 to 282 times in 512 beats (pack). Before the math array was merged the test failed as it should, with every walk at 1.0 and every math lane rounding its tie up.

The worst ratios of error to bound of test_math_bound16.py with its 10,000 blocks:

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Case
     - 1 pass
     - 2 passes
     - 3 passes
     - 4 passes
   * - BF16, to nearest
     - 0.849
     - 0.645
     - 0.660
     - 0.514
   * - BF16, stochastic
     - 0.981
     - 0.801
     - 0.725
     - 0.602
   * - FP16, to nearest
     - 0.580
     - 0.603
     - 0.253
     - 0.207
   * - FP16, stochastic
     - 0.644
     - 0.589
     - 0.538
     - 0.440

Coverage per RTL unit, merged over the unit testbenches (cmd, csr, spad and srcrf at both of their sizes, and math at ROWS = 2) and the 171 instrumented top-level test runs (176 runs merged by the report), after the exclusions above, as printed by dv/coverage_report.py (``make coverage-report``) on the data of the CI run of commit af9bc30 timed above:

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Unit
     - Line
     - Branch
     - Blocks alone
   * - acc
     - 100.00% (44/44)
     - 100.00% (32/32)
     - 100.00% (12/12)
   * - cmd
     - 100.00% (235/235)
     - 100.00% (136/136)
     - 100.00% (99/99)
   * - common
     - 100.00% (27/27)
     - 100.00% (20/20)
     - 100.00% (7/7)
   * - csr
     - 98.77% (161/163)
     - 97.37% (74/76)
     - 100.00% (87/87)
   * - dma
     - 100.00% (171/171)
     - 100.00% (108/108)
     - 100.00% (63/63)
   * - math
     - 100.00% (285/285)
     - 100.00% (172/172)
     - 100.00% (113/113)
   * - pack
     - 100.00% (262/262)
     - 100.00% (146/146)
     - 100.00% (116/116)
   * - seq
     - 100.00% (128/128)
     - 100.00% (96/96)
     - 100.00% (32/32)
   * - spad
     - 100.00% (89/89)
     - 100.00% (38/38)
     - 100.00% (51/51)
   * - srcrf
     - 100.00% (52/52)
     - 100.00% (22/22)
     - 100.00% (30/30)
   * - unpack
     - 98.31% (174/177)
     - 98.94% (93/94)
     - 97.59% (81/83)
   * - total
     - 99.69% (1628/1633)
     - 99.68% (937/940)
     - 99.71% (691/693)

Every unit meets the 90% line and branch target. The points still missed are the saturation of OVF_COUNT and FLUSH_COUNT at 2^32 - 1 in mxu_csr, and four in the unpacker at the sizes of the engine: the rate cap in beat_rate of mxu_unpack_addr, the clearing of beat rows above the tile height in mxu_unpacker, which no unpacker of ROWS = 8 has, and two blocks of mxu_unpack_pkg, the slot count function and the class of the sized types, which are evaluated at elaboration only. The class has since been replaced by typedefs in the modules that use its two structs, and coverage has not been run again on that RTL. All 39 cover properties were hit. The hit counts in the Cover points table come from the coverage run of the twelve tests of test_top.py, except cov_fwd_distance_3, which is the count of an earlier CI run. The 2-core CI run of this release hit all 39.

Seed probe
----------

Every random top-level test runs with a fixed seed of its own in CI. When MXU_SEED is set, MxuEnv, the simulator and the seed lists of test_gemm_random and test_dma_round_trip take their seeds from it, and ``dv/mxu_runner.py --seeds 1-40`` runs every selected test once per seed of the list (for example ``MXU_TOP_ROWS=2 python dv/mxu_runner.py --jobs 2 --seeds 1-40 dv/tests/top/test_soak.py::test_soak_0``). The seed changes the programs, data and random timing of a test, while each soak shard keeps its own AXI stall probabilities.

The probe of this release ran the tests below on the builds without coverage, two at a time beside two layouts. These are 376 runs at ROWS = 2 in 75 minutes of wall-clock time and 67 runs at ROWS = 8 in 32 minutes, the ROWS = 8 build included, and every run passed. test_gemm_64_bf16, test_utilization, test_utilization_strict and test_unpack_a_before_b size their commands for ROWS = 8, and at ROWS = 2 their block counts do not fit the command fields, so they fail when their first such command is encoded, with any seed and with their fixed seeds alike. They were run at ROWS = 8 only.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Tests
     - Seeds at ROWS = 2
     - Seeds at ROWS = 8
   * - test_soak.py, test_soak_0
     - 1 to 31
     - 1001, 1004, 1005
   * - test_soak.py, test_soak_1
     - 1, 101 to 130
     - 1002 to 1005
   * - test_soak.py, test_soak_2
     - 1, 201 to 230
     - 1002 to 1005
   * - test_soak.py, test_soak_3
     - 1, 301 to 330
     - 1002 to 1005
   * - test_soak.py, test_compute_0
     - 1, 401 to 437
     - 1002 to 1005
   * - test_soak.py, test_compute_1
     - 1, 501 to 537
     - 1002 to 1005
   * - test_soak.py, test_register_rules and test_perf_dma_bytes
     - 1 to 12
     - none
   * - test_top.py, test_gemm_random, test_elementwise, test_reset_mid_traffic, test_reset_after_drain, test_dma_errors, test_push_flood, test_registers and test_formats
     - 1 to 12
     - 11, 12
   * - test_top.py, test_gemm_64_bf16, test_utilization, test_utilization_strict and test_unpack_a_before_b
     - none
     - 11, 12
   * - test_pack_stress.py, all four tests
     - 1 to 7
     - 11
   * - test_spad_fairness.py, all four tests
     - 1 to 7
     - 11
   * - test_datamove.py, all six tests (always built at ROWS = 8)
     - none
     - 2, 3

test_random_mix_0 of test_cmd_flow.py was probed apart, with seeds 1 to 16 at ROWS = 2 and 1 to 4 at ROWS = 8, and every run passed.

test_pack_random.py was added after this probe. Its three tests were run with MXU_SEED set to 1 to 4 at ROWS = 2 and to 1 and 2 at ROWS = 8, on the state before the corner test's back-to-back phase was halved and the traffic test cut from six rounds to five, and all 18 runs passed. They took 15 to 32 s of processor time each at ROWS = 2 and 37 to 72 s at ROWS = 8.

Not run
-------

CI runs every test in the coverage build only, so the build of ``make test`` without coverage was not part of the timed runs. In the 8-core run the mutant flow killed 24 rows and left M007, M012, M017 and M021 as proved equivalent and M013 and M018 as waived, without running the proofs, which ``make mutants`` runs. The proofs of M007 and M017 were run again alone on the packer of this release and passed. The 2-core run of this release (``taskset -c 6,7``, commit 7122d9b, documents only after the 8-core one) passed in 3308 s with the same results, beside the layouts.

Four tests of test_top.py (test_gemm_64_bf16, test_utilization, test_utilization_strict and test_unpack_a_before_b) are sized for ROWS = 8 and do not run at ROWS = 2, where their M of 32 or 64 rows needs more row blocks than the 4-bit count field of an UNPACK or MATH command holds. The model's encoder refuses the command before the simulation starts, so the tests fail at ROWS = 2 instead of passing without a check. make ci runs test_top.py at ROWS = 8 only.

Some rules of the Interface chapter have no top-level test. The dropped count of DMA_ERR_STATUS saturates at 65535 only after 65,543 failed DMA commands, and OVF_COUNT, FLUSH_COUNT and the PERF counters reach 2^32 only after billions of events, which no simulation run reaches. The same-cycle rules of the halt, the semaphores and the STICKY bits are timed at the top level by test_races.py. It races the host against the post of unpacker A and the wait of the DMA only, so host requests against the waits and posts of several engines in one cycle are tested only at the ports of mxu_cmd by the cmd testbench. Every STICKY bit that hardware sets outside a push is raced with its W1C, dma_error, nan_inf and pack_sat by test_races.py and the others by test_clear_races of test_control_spec.py. The bits refused and illegal are set by a push, which the host cannot overlap with a W1C of its own. test_halt_before_waiter of test_control_spec.py checks that, with halt_on_error set, a command that waits on the post of a failing load does not start, in the unpacker's list and behind the load in the DMA list, and that it starts once run is set again.

test_cmd_flow.py observes each start where the command unit hands it to its engine, and it checks no latency from a start to the engine's first request, except through the issue rate of test_math_every_cycle. Four cmd rows of the mutant table were run against the whole file at ROWS = 2, with run.py and a copy of the table that named the file instead of each row's own test. M004 stopped every test on the RTL assertion top_start_needs_valid, M023 had every push refused with reason 2, and with M024 the DMA list never started, so the first wait for idle timed out. M029 changes a rule of the push check that only illegal commands reach, and all six tests passed with it. run.py reported all four rows as survived, which the test logs contradict for three of them, and the cause was not looked into. M001 reached the time limit of 900 s while its model was still being built, and M002 was not run.

test_pack_random.py checks no pack timing beyond packs that start with no idle cycle of pack before them and packs that run beside math. The rate of two cycles per dense FP32 block is checked by test_pack_rate alone, and rows that overlap or repeat, and resets during a pack, by test_pack_stress.py. test_pack_pipeline compares its outputs with the model only, not with the reference conversion of the other two tests.

The INT8 rule of the Numerics chapter that every pass adds its products again has no test, because a push of an INT8 math command with passes other than 1 is refused, so no command reaches it. The error bound is checked at the math array's ports only (DR11).

The error bound of 16-bit accumulators is checked at the math array's ports only, at ROWS = 8, and its FP16 blocks stay below the clamp. The statistical tests cannot tell a rule whose round-up probability differs by 2^-16, for example one that rounds up when F + R exceeds 2^16 instead of when it reaches 2^16, from the specified one, and that is left to the bit-exact comparisons with the model. The bound on the sum of the BF16 walk slots allows a bias of about two units at their final exponent, so a rule that rounds up slightly too often would pass it.
