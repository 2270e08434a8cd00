Sombor-MXU interface
====================

Design
------

Sombor-MXU is the matrix engine of one accelerator tile. A host programs it through an APB4 completer. Commands move data between system memory and a 512 KiB scratchpad through an AXI4 manager, convert scratchpad data into 19-bit operands, multiply operand tiles into a 32 KiB accumulator, and convert accumulator blocks back into the scratchpad. One instruction computes an 8x16 output block over a 16-deep reduction with 2,048 multipliers.

The host writes a command into eight staging registers and rings a doorbell. The command is checked and linked into one of five command lists held in a shared 64-entry pool. Each list feeds one engine: DMA, unpacker A, unpacker B, math and pack. Eight hardware semaphores let commands of different engines wait for each other, so loading, computing and draining overlap.

::

   APB4 ──> mxu_csr <──> mxu_cmd (pool, 5 lists, 8 semaphores) ──> starts all engines
   irq_o <──┘

   AXI4 <──> mxu_dma <──> mxu_spad (32 banks) ──> mxu_unpack (A, B) ──> mxu_srcrf (2 banks)
                              ^                                                │
                              │                                            mxu_seq
                              │                                                v
                              │                          mxu_lane x 256, mxu_combine x 128
                              │                                                v
                           mxu_pack <─────────────────────────────── mxu_acc (2 halves)

The arithmetic of one output datum is defined in the Numerics chapter of this specification. This chapter defines everything seen at the ports and registers.

.. list-table:: Parameters
   :header-rows: 1
   :widths: 15 10 75

   * - Parameter
     - Default
     - Meaning
   * - ROWS
     - 8
     - Output rows per block, the rows of a B block and of an accumulator block. The layout build uses 2 and the formal build 1.
   * - SPAD_ROWS
     - 1024
     - Rows per scratchpad bank, a power of two up to 1024. The scratchpad holds 32 x SPAD_ROWS granules of 16 bytes.
   * - AXI_ID_W
     - 4
     - Width of the AXI ID signals.

.. list-table:: Storage
   :header-rows: 1
   :widths: 25 75

   * - Storage
     - Organization
   * - Scratchpad
     - 32 banks of SPAD_ROWS rows of one 16-byte granule, byte addressed, little-endian.
   * - Operand file
     - Two banks. Each bank has an A region of four 16x16 tiles and a B region of eight ROWS x 16 blocks of 19-bit operands, each region with its own valid bit.
   * - Accumulator
     - Two halves of 32 blocks. A block is ROWS x 16 slots of 32 bits, slot (i, j) for row i and column j.
   * - Command pool
     - 64 entries of one 256-bit command.

Ports
~~~~~

Every port except rst_ni is synchronous to the rising edge of clk_i.

.. list-table:: Ports
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Width
     - Description
   * - clk_i
     - in
     - 1
     - Clock, 400 MHz target.
   * - rst_ni
     - in
     - 1
     - Asynchronous reset, active low.
   * - psel_i, penable_i, pwrite_i
     - in
     - 1 each
     - APB4 select, enable and direction.
   * - pprot_i
     - in
     - 3
     - APB4 protection, ignored.
   * - paddr_i
     - in
     - 12
     - APB4 byte address.
   * - pwdata_i
     - in
     - 32
     - APB4 write data.
   * - pstrb_i
     - in
     - 4
     - APB4 write strobes.
   * - pready_o, pslverr_o
     - out
     - 1 each
     - APB4 ready and error.
   * - prdata_o
     - out
     - 32
     - APB4 read data.
   * - m_axi_aw*_o, m_axi_awready_i
     - out, in
     -
     - AXI4 write address channel: awid (AXI_ID_W), awaddr (48), awlen (8), awsize (3), awburst (2), awlock (1), awcache (4), awprot (3), awqos (4), awvalid, awready.
   * - m_axi_w*_o, m_axi_wready_i
     - out, in
     -
     - AXI4 write data channel: wdata (256), wstrb (32), wlast, wvalid, wready.
   * - m_axi_b*_i, m_axi_bready_o
     - in, out
     -
     - AXI4 write response channel: bid (AXI_ID_W), bresp (2), bvalid, bready.
   * - m_axi_ar*_o, m_axi_arready_i
     - out, in
     -
     - AXI4 read address channel, with the same fields as the write address channel.
   * - m_axi_r*_i, m_axi_rready_o
     - in, out
     -
     - AXI4 read data channel: rid (AXI_ID_W), rdata (256), rresp (2), rlast, rvalid, rready.
   * - irq_o
     - out
     - 1
     - Interrupt, active high, level.

Clock and reset
---------------

The block has one clock, clk_i, and one reset, rst_ni. Asserting rst_ni resets the block at once. Its release is synchronized inside the block, so the logic leaves reset on the second rising edge of clk_i at which rst_ni is high and acts first at the third. In this text "in reset" covers that extension.

No port accepts a transfer while the block is in reset. PREADY, AWVALID, WVALID, ARVALID, BREADY, RREADY and irq_o are low. An APB access that is in progress when the block leaves reset, one held across a reset included, is taken as a new access, so an access may start in the first cycle after rst_ni rises and a write acts on the reset state. An ordinary access of this kind completes in the cycle after the third rising edge at which rst_ni is high.

Reset clears every control register, pointer, counter and valid bit to the reset values given in this chapter. In particular the pool is emptied, every semaphore is set to value 0 and maximum 15, CTRL is 0, the DMA error log is empty and the performance counters are 0. Every stochastic rounding generator of math and pack is loaded as by a reseed with seed 0.

Reset writes no RAM. After power-up the scratchpad, the accumulator and the command pool are undefined until written. A later reset keeps their contents, with these exceptions:

* A scratchpad granule written by an access granted in the three cycles before rst_ni is asserted is undefined.
* An accumulator block with a math write in flight is undefined.
* The operand file's valid bits are cleared and its read and write pointers return to bank 0, so data unpacked before the reset is never read.

AXI4 requires a manager and its subordinates to leave reset together. The system must therefore reset the AXI interconnect with rst_ni whenever AXI transactions may be outstanding. A reset that must leave the interconnect running is preceded by a drain:

#. Write CTRL.run to 0. Engines then start no new command, and commands already started carry on.
#. Poll STATUS until quiet reads 1. Quiet means run is 0, the DMA engine has no command in progress and no AXI transaction is outstanding. It does not wait for the other engines or the lists, which may hold commands that can never start while run is 0. A DMA command stays in progress until its post is granted, so a drain also needs room in the semaphore of every started DMA command that posts. The host can make room by writing SEM[i] or by waiting for commands already started to take from it.
#. Assert rst_ni.

Work of the unpackers, math and pack that is cut by the reset is lost, with the effect on the RAMs stated above.

APB port and registers
----------------------

The APB4 completer has 32-bit data and a 12-bit byte address. An ordinary access completes with PREADY high in its first access cycle. A write takes effect at the clock edge that ends its setup cycle, because a transfer, once selected, cannot be withdrawn. Writes to DOORBELL, SEM[i] and SEM_POST hold PREADY low until the push or semaphore operation has been decided, which takes a few cycles.

An access is answered with PSLVERR in these cases:

* The offset names no register, or paddr[1:0] is not 0.
* A write to a read-only register.
* A write with PSTRB other than 4'hF.
* A refused push, semaphore write or semaphore post.

A write answered with PSLVERR changes no register, except the status that records a refused push. A read answered with PSLVERR returns 0. Reads of write-only registers return 0 without an error. PSTRB is ignored on reads and PPROT always. The C header mxu_regs.h gives the offsets and fields to software.

.. list-table:: Register map
   :header-rows: 1
   :widths: 12 18 8 14 48

   * - Offset
     - Register
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4D58_5530
     - Identification.
   * - 0x004
     - CONFIG
     - RO
     - parameters
     - [7:0] ROWS, [15:8] log2(SPAD_ROWS), [23:16] AXI_ID_W. The default build reads 0x0004_0A08.
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] run, [1] halt_on_error. Any write clears STATUS.halted.
   * - 0x00C
     - STATUS
     - RO
     - 0x3
     - See the STATUS table.
   * - 0x010
     - POOL
     - RO
     - 64
     - [6:0] free pool entries.
   * - 0x020 + 4L
     - QUEUE[L]
     - RO
     - 0x0030_0000
     - [6:0] count, [22:16] room of list L (0 DMA, 1 unpack A, 2 unpack B, 3 math, 4 pack).
   * - 0x040 + 4w
     - CMD[w]
     - RW
     - 0
     - Staging word w of the next command, w = 0 to 7. A push leaves it unchanged.
   * - 0x060
     - DOORBELL
     - WO
     -
     - Any write pushes CMD[0] to CMD[7].
   * - 0x064
     - PUSH_STATUS
     - RO
     - 0
     - [3:0] reason of the last refused push.
   * - 0x068
     - ILLEGAL
     - RO
     - 0
     - First illegal push since STICKY.illegal was last 0: [3:0] reason, [11:8] opcode, [23:16] tag.
   * - 0x080 + 4i
     - SEM[i]
     - RW
     - 0x0F00
     - [3:0] value, [11:8] max of semaphore i, i = 0 to 7.
   * - 0x0A0
     - SEM_POST
     - WO
     -
     - [2:0] semaphore to increment.
   * - 0x100
     - STICKY
     - W1C
     - 0
     - See the STICKY table.
   * - 0x104
     - OVF_COUNT
     - RW
     - 0
     - Saturating count of overflowed results. Any write clears it.
   * - 0x108
     - FLUSH_COUNT
     - RW
     - 0
     - Saturating count of flushed results. Any write clears it.
   * - 0x120 + 4L
     - LAST_TAG[L]
     - RO
     - 0
     - [7:0] tag of the last completed command of list L, [31] valid.
   * - 0x140
     - IRQ_ENABLE
     - RW
     - 0
     - Same bits as IRQ_STATUS.
   * - 0x144
     - IRQ_STATUS
     - W1C
     - 0
     - See the IRQ_STATUS table.
   * - 0x180
     - DMA_ERR_STATUS
     - RO
     - 0
     - [3:0] records held (0 to 8), [8] overflow, [31:16] dropped records, saturating.
   * - 0x184
     - DMA_ERR_INFO
     - RO
     - 0
     - Oldest record: [7:0] tag, [9:8] response.
   * - 0x188
     - DMA_ERR_ADDR_LO
     - RO
     - 0
     - Oldest record: address bits [31:0].
   * - 0x18C
     - DMA_ERR_ADDR_HI
     - RO
     - 0
     - Oldest record: [15:0] address bits [47:32].
   * - 0x190
     - DMA_ERR_POP
     - WO
     -
     - [0] removes the oldest record, [1] clears the overflow flag and the dropped count.
   * - 0x1FC
     - PERF_CLEAR
     - WO
     -
     - Any write clears every PERF counter. Events of the write's setup cycle are counted after the clear.
   * - 0x200 + 4n
     - PERF[n]
     - RO
     - 0
     - Counter n, n = 0 to 13. See the PERF table.

Writing 1 to a bit of a W1C register clears it and writing 0 has no effect. When hardware sets a bit in the cycle in which the host clears it, the bit stays set. The DMA error record fields read 0 while the log is empty.

.. list-table:: STATUS
   :header-rows: 1
   :widths: 10 15 75

   * - Bit
     - Field
     - Set while
   * - 0
     - idle
     - every list count is 0, no engine has a command in progress and no AXI transaction is outstanding.
   * - 1
     - quiet
     - run is 0, the DMA engine has no command in progress and no AXI transaction is outstanding.
   * - 2
     - run
     - CTRL.run is 1.
   * - 3
     - halted
     - run was cleared by halt-on-error and CTRL has not been written since.

.. list-table:: STICKY
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Field
     - Set by
   * - 0
     - nan_inf
     - an unpacked input that is NaN or infinity in its own format, or an FP8 element with scale 0xFF.
   * - 1
     - scale_sat
     - an FP8 element whose scaled exponent exceeds 255.
   * - 2
     - fp8_flush
     - a nonzero FP8 element whose scaled exponent is below 1.
   * - 3
     - refused
     - a push refused with REFUSE_FULL or REFUSE_LIST_FULL.
   * - 4
     - illegal
     - a push refused as illegal.
   * - 5
     - dma_error
     - a DMA command with an error response.
   * - 6
     - overflow
     - a math result that overflowed, as the Numerics chapter defines.
   * - 7
     - flush
     - a math result flushed to +0, as the Numerics chapter defines.
   * - 8
     - pack_sat
     - a pack conversion that saturated.

.. list-table:: IRQ_STATUS
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Field
     - Set by
   * - 4:0
     - done[L]
     - completion of a command of list L whose irq bit is 1.
   * - 5
     - dma_error
     - a DMA command with an error response.
   * - 6
     - illegal
     - a push refused as illegal.
   * - 7
     - numeric
     - any event that sets STICKY bit 0, 1, 2, 6, 7 or 8, whether or not that bit is already set.
   * - 8
     - err_overflow
     - a DMA error record dropped because the log was full.

irq_o is a register that holds the OR of IRQ_STATUS & IRQ_ENABLE of the previous cycle.

Commands
--------

A command is eight 32-bit words, word w staged in CMD[w]. Word 0 has the same layout for every opcode, and its bits [31:24] hold an opcode-specific byte. Reserved bits are ignored. Every address and stride field is unsigned, and a scratchpad address is taken modulo 2^19.

.. list-table:: Word 0
   :header-rows: 1
   :widths: 12 15 73

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - opcode
     - 1 DMA, 2 UNPACK, 3 MATH, 4 PACK. Other values are illegal.
   * - 4
     - wait_en
     - The command waits on semaphore wait_sem before it starts.
   * - 7:5
     - wait_sem
     - Semaphore to wait on.
   * - 8
     - post_en
     - The command posts semaphore post_sem when it is complete.
   * - 11:9
     - post_sem
     - Semaphore to post.
   * - 12
     - irq
     - Completion sets IRQ_STATUS.done of the command's list.
   * - 23:16
     - tag
     - Software's name for the command, reported in LAST_TAG, ILLEGAL and the DMA error log.
   * - 31:24
     - spec
     - Opcode-specific fields, given in the table of each opcode.

.. list-table:: DMA command
   :header-rows: 1
   :widths: 12 20 68

   * - Word, bits
     - Field
     - Meaning
   * - 0, 24
     - dir_store
     - 0 load (AXI to scratchpad), 1 store (scratchpad to AXI).
   * - 1, 31:0
     - axi_addr[31:0]
     - AXI byte address of row 0.
   * - 2, 15:0
     - axi_addr[47:32]
     -
   * - 3, 18:0
     - spad_addr
     - Scratchpad byte address of row 0.
   * - 4, 15:0
     - row_bytes
     - Bytes per row.
   * - 4, 31:16
     - rows
     - Number of rows.
   * - 5, 31:0
     - axi_stride
     - AXI byte distance between rows.
   * - 6, 18:0
     - spad_stride
     - Scratchpad byte distance between rows.

.. list-table:: UNPACK command
   :header-rows: 1
   :widths: 12 20 68

   * - Word, bits
     - Field
     - Meaning
   * - 0, 24
     - unit_b
     - 0 unpacker A (list 1), 1 unpacker B (list 2).
   * - 0, 27:25
     - in_fmt
     - 0 BF16, 1 FP16, 2 FP32, 3 FP8 E4M3, 4 FP8 E5M2, 5 INT8.
   * - 0, 28
     - transpose
     - A tiles are stored N by K in the scratchpad. Unpacker A only.
   * - 0, 29
     - release_step
     - Each step ends by handing its region to math.
   * - 1, 18:0
     - spad_addr
     - Scratchpad byte address of step 0, tile or block 0, row 0.
   * - 2, 18:0
     - row_stride
     - Byte distance between scratchpad rows of one tile or block.
   * - 3, 18:0
     - slot_stride
     - Byte distance between consecutive tiles or blocks.
   * - 4, 18:0
     - step_stride
     - Byte distance between consecutive steps.
   * - 5, 18:0
     - scale_addr
     - Scratchpad byte address of the FP8 scale bytes.
   * - 6, 3:0
     - count
     - Tiles (A) or blocks (B) per step.
   * - 6, 10:8
     - first_slot
     - Operand file slot of the first tile or block.
   * - 6, 31:16
     - k_steps
     - Number of steps.

.. list-table:: MATH command
   :header-rows: 1
   :widths: 12 20 68

   * - Word, bits
     - Field
     - Meaning
   * - 0, 25:24
     - op
     - 0 MATMUL, 1 ELWMUL, 2 ELWADD, 3 ELWSUB.
   * - 0, 27:26
     - opnd_fmt
     - Operand style: 0 EXP8 (BF16, TF32, FP8), 1 FP16, 2 INT8.
   * - 0, 29:28
     - acc_fmt
     - Accumulator format: 0 FP32, 1 BF16, 2 FP16, 3 INT32.
   * - 0, 30
     - clear
     - The first contribution to each block starts from +0 instead of the slot.
   * - 0, 31
     - release_step
     - Each step ends by releasing the operand bank.
   * - 1, 2:0
     - passes
     - Precision passes, 1 to 4.
   * - 1, 11:8
     - m_count
     - Blocks along M, 1 to 8.
   * - 1, 18:16
     - n_count
     - Tiles along N, 1 to 4.
   * - 1, 24
     - half
     - Accumulator half.
   * - 1, 28
     - stochastic
     - Round each result stochastically instead of to nearest. Legal with acc_fmt BF16 and FP16 only.
   * - 1, 29
     - reseed
     - Load math's generators from seed before the first instruction.
   * - 2, 15:0
     - k_steps
     - Number of K steps.
   * - 3, 4:0
     - acc_base
     - First accumulator block.
   * - 3, 12:8
     - m_stride
     - Accumulator block step along M.
   * - 3, 20:16
     - n_stride
     - Accumulator block step along N.
   * - 4, 2:0
     - b_base
     - First B block.
   * - 4, 10:8
     - b_stride
     - B block step along M.
   * - 4, 21:16
     - a_base
     - First A tile (MATMUL) or first A row group (element-wise).
   * - 4, 29:24
     - a_stride
     - A tile step along N (MATMUL) or A row group step along M (element-wise).
   * - 7, 31:0
     - seed
     - Seed of a reseed. Read only when reseed is 1.

.. list-table:: PACK command
   :header-rows: 1
   :widths: 12 20 68

   * - Word, bits
     - Field
     - Meaning
   * - 0, 24
     - half
     - Accumulator half.
   * - 0, 26:25
     - slot_fmt
     - Format of the slots: 0 FP32, 1 BF16, 2 FP16, 3 INT32.
   * - 0, 29:27
     - out_fmt
     - 0 FP32, 1 BF16, 2 FP16, 3 FP8 E4M3, 4 FP8 E5M2, 5 INT8, 6 INT32.
   * - 0, 30
     - relu
     - Replace negative slots by +0 before conversion.
   * - 0, 31
     - stochastic
     - Round each finite value stochastically instead of to nearest. Illegal with out_fmt INT8 and INT32.
   * - 1, 4:0
     - acc_base
     - First accumulator block.
   * - 1, 13:8
     - m_count
     - Blocks along M, 1 to 32.
   * - 1, 21:16
     - n_count
     - Blocks along N, 1 to 32.
   * - 1, 31
     - reseed
     - Load pack's generators from seed before the first beat.
   * - 2, 4:0
     - m_stride
     - Accumulator block step along M.
   * - 2, 12:8
     - n_stride
     - Accumulator block step along N.
   * - 3, 18:0
     - spad_addr
     - Scratchpad byte address of output row 0, column 0.
   * - 4, 18:0
     - row_stride
     - Byte distance between output rows.
   * - 5, 18:0
     - scale_addr
     - Scratchpad byte address of the INT8 scale words.
   * - 7, 31:0
     - seed
     - Seed of a reseed. Read only when reseed is 1.

Push validation
~~~~~~~~~~~~~~~

A write to DOORBELL pushes the staged command. The command is checked, and a refused command is not queued. The checks are made in the order of the table below, and the first that fails gives the reason. A refused push answers PSLVERR and writes its reason to PUSH_STATUS.

.. list-table:: Reason codes
   :header-rows: 1
   :widths: 6 18 76

   * - Code
     - Name
     - Refused when
   * - 0
     - REFUSE_NONE
     - Never. PUSH_STATUS reads 0 until the first refusal.
   * - 2
     - REFUSE_OPCODE
     - The opcode is not 1 to 4.
   * - 3
     - REFUSE_FORMAT
     - UNPACK: in_fmt above 5, or transpose with unit_b. MATH: a pair (opnd_fmt, acc_fmt) other than (EXP8, FP32), (EXP8, BF16), (FP16, FP32), (FP16, FP16) and (INT8, INT32), or stochastic with acc_fmt FP32 or INT32. PACK: out_fmt 7, a pair (slot_fmt, out_fmt) missing from the pack conversion table, or stochastic with out_fmt INT8 or INT32.
   * - 4
     - REFUSE_COUNT
     - DMA: rows or row_bytes is 0. UNPACK: count or k_steps is 0, or first_slot + count exceeds 4 (A) or 8 (B). MATH: passes not 1 to 4, ELWADD or ELWSUB or INT8 operands with passes other than 1, m_count not 1 to 8, n_count not 1 to 4, element-wise with n_count other than 1, k_steps 0, MATMUL with a_base above 3, element-wise with a_base of 64/ROWS or more. PACK: m_count or n_count not 1 to 32, INT8 output with n_count above 4.
   * - 5
     - REFUSE_ALIGN
     - A scratchpad address or stride, axi_addr, axi_stride or row_bytes is not a multiple of 16. scale_addr is checked on every UNPACK and PACK command, whatever the format.
   * - 1
     - REFUSE_FULL
     - The pool has no free entry.
   * - 6
     - REFUSE_LIST_FULL
     - The pool has free entries, but the command's list has no room.

Codes 2 to 5 mark the command illegal. An illegal push sets STICKY.illegal and IRQ_STATUS.illegal, and it records its reason, opcode and tag in ILLEGAL if STICKY.illegal was 0. Codes 1 and 6 set STICKY.refused only.

Lists and the pool
~~~~~~~~~~~~~~~~~~

Each engine reads one list: 0 DMA, 1 unpacker A, 2 unpacker B, 3 math, 4 pack. An UNPACK command goes to list 1 or 2 according to unit_b, so a command waiting for one unpacker never holds back the other. Each engine prefetches the head of its list into its own decode register, and the pool entry is freed when the command moves into it. QUEUE[L].count is the number of list L's commands in the pool plus 1 when its decode register holds a command. A started command is counted in neither.

Each list has four reserved entries. A list may take a shared entry only while more entries are free than the other lists still need to fill their reservations. With count_K the number of list K's entries in the pool (not counting its decode register), a push to list L is accepted when

   free > sum over lists K other than L of max(0, 4 - count_K)

and QUEUE[L].room is free minus that sum, or 0 when the difference is negative. A list alone can therefore hold 48 pool entries and one command in its decode register. Moving a command into a decode register never lowers any list's room. A list whose room reads at least 1 therefore accepts a push made to it before any other push.

Semaphores
~~~~~~~~~~

There are eight semaphores, each with a 4-bit value and a 4-bit maximum. A command with wait_en starts only in a cycle in which its wait is granted, and the grant decrements the semaphore. A command with post_en posts its semaphore when it is complete. Its completion is accepted only in a cycle in which the post is granted, and an ungranted post is retried every cycle, so no post is lost.

In every cycle each semaphore resolves its requests from the engines and at most one host request. A host write of SEM[i] or SEM_POST is resolved in the cycle after its setup cycle, its first access cycle, together with the engine requests of that cycle. With V the value and M the maximum at the start of the cycle:

#. Engine requests are taken in the fixed order DMA, unpacker A, unpacker B, math, pack.
#. Waits are granted in that order while fewer than V waits have been granted.
#. Engine posts are granted in that order while fewer than M - V posts have been granted. Waits granted in the same cycle make no room for posts.
#. A host post (SEM_POST) is granted only if fewer than M - V engine posts were granted in the cycle. It is refused with PSLVERR otherwise.
#. The new value is V plus the granted posts minus the granted waits.

A host write of SEM[i] with value above max is refused with PSLVERR and changes nothing. Otherwise, in the cycle in which it takes effect, no wait on that semaphore is granted, engine posts are granted in order while fewer than (written max - written value) have been granted, and the new value is the written value plus those posts. Engine posts not granted in that cycle are retried. The value therefore never leaves the range 0 to max.

Run bit and halt-on-error
~~~~~~~~~~~~~~~~~~~~~~~~~

An engine starts a command only when CTRL.run is 1, its decode register holds the command, the engine can take it and the command's wait, if any, is granted. Commands of one list start in list order. Clearing run stops further starts, and started commands run to completion and post.

With CTRL.halt_on_error set, an illegal push or a DMA error clears CTRL.run and sets STATUS.halted. If that happens in the cycle of a CTRL write, the halt takes effect. Writing CTRL clears STATUS.halted. The halt for a DMA error takes effect in the cycle after the failing command's completion, which is the first cycle in which its post can grant a wait, and no command starts in that cycle. A command that waits on the post of a failing command therefore does not start until run is set again, and CTRL and STATUS read as halted from that cycle on.

Command semantics
-----------------

DMA
~~~

For each row r from 0 to rows - 1, a DMA command moves row_bytes bytes between AXI address axi_addr + r * axi_stride and scratchpad address spad_addr + r * spad_stride. Every AXI address, within a row as well, is taken modulo 2^48, so a row that runs past the top of the address space continues at address 0 in a new burst. A load copies from AXI to the scratchpad, and a store the other way. The AXI side is defined in the AXI manager section.

Loads and stores are two independent directions. Each has its own burst split, its own 16 outstanding bursts and its own AXI channels, so a load starts while an earlier store is still moving data and the other way round. Commands start in queue order, and a command's bursts are issued while bursts of the previous command of its direction are still outstanding. Both directions share the DMA's scratchpad requester, and when the load has granules to write and the store granules to read in the same cycle, the requester serves them in alternate cycles.

UNPACK
~~~~~~

An UNPACK command runs k_steps steps. The elements of step s start at base = spad_addr + s * step_stride. Every scratchpad row read by the unpacker holds 16 elements of in_fmt at consecutive addresses, with element e at byte offset e times the element size (4 bytes for FP32, 2 for BF16 and FP16, 1 for FP8 and INT8).

.. list-table:: Unpack addressing, for tile or block t = 0 to count - 1
   :header-rows: 1
   :widths: 20 35 45

   * - Case
     - Scratchpad row address
     - Written into slot first_slot + t
   * - A, not transposed
     - base + t * slot_stride + k * row_stride, k = 0 to 15
     - A[k][0..15]
   * - A, transposed
     - base + t * slot_stride + j * row_stride, j = 0 to 15
     - A[0..15][j]
   * - B
     - base + t * slot_stride + i * row_stride, i = 0 to ROWS - 1
     - B[i][0..15]

Unpacker A writes the A region and unpacker B the B region of its current write bank. Before it writes a step, an unpacker waits until its region of that bank is not valid. When release_step is 1, the end of each step marks the region valid and moves the unpacker to the other bank. When it is 0, the region stays not valid and the next command of that unpacker continues in the same region, so several commands can fill one region before the last one releases it.

Each element is converted to a 19-bit operand (sign, 10-bit man, 8-bit exp, laid out as the Numerics chapter defines). An input with exponent field 0, zero or subnormal, becomes the all-zero operand unless the table says otherwise.

.. list-table:: Unpack conversions
   :header-rows: 1
   :widths: 15 55 30

   * - in_fmt
     - Operand
     - Event
   * - BF16
     - exp = exponent field, man = mantissa << 3.
     - nan_inf for exponent 255.
   * - FP16
     - exp = the 5-bit exponent field (not rebiased), man = mantissa.
     - nan_inf for exponent 31.
   * - FP32
     - The 23-bit mantissa is rounded to 10 bits to nearest, ties to even, and a carry increments exp. Exponent 254 may become 255, which is an ordinary value. With exponent 255 the mantissa is truncated.
     - nan_inf for exponent 255.
   * - E4M3, E5M2
     - Scaled as below.
     - As below.
   * - INT8
     - Bits [7:0] hold the byte, bits [18:8] are 0.
     - None.

NaN and infinity inputs of BF16, FP16 and FP32 are converted like any other value.

An FP8 element uses the E8M0 scale byte S at scale_addr + (o >> 5), taken modulo 2^19, one scale per 32 bytes of the command's address range. Here o = s * step_stride + t * slot_stride + r * row_stride + b is the element's offset from spad_addr before any reduction modulo 2^19, with r its row in the addressing table (k, j or i) and b its byte in that row. The element's value is the FP8 value (E4M3 with bias 7, E5M2 with bias 15, subnormals normalized) times 2^(S - 127). With E the biased exponent (bias 127) of that value and the FP8 mantissa bits below the leading one placed left-aligned in man, the rules are applied in this order:

#. S = 0xFF, an E4M3 NaN (S.1111.111) or an E5M2 exponent of 31 gives exp 255 with the sign kept. man is 0 for an E5M2 infinity with S other than 0xFF and 0x3FF otherwise. Event nan_inf.
#. A zero element gives the all-zero operand with no event.
#. E above 255 gives exp 255 and man 0x3FF with the sign kept. Event scale_sat.
#. E below 1 gives the all-zero operand. Event fp8_flush.
#. Otherwise exp = E.

BF16, FP32, E4M3 and E5M2 give EXP8 operands, FP16 gives FP16 operands and INT8 gives INT8 operands. The operand style is not stored with the operands. A math command reads them in its own opnd_fmt, and a mismatch with the unpack format is not detected.

MATH
~~~~

A MATH command issues instructions into the accumulator half selected by its half field. Each instruction updates one accumulator block from operands of the current read bank of the operand file, with fidelity phase p, as the Numerics chapter defines. The read bank starts at bank 0. Every K step waits until both regions of the read bank are valid. When release_step is 1, the last instruction of each step clears both valid bits of the bank and moves the read pointer to the other bank.

A MATMUL runs these loops, outermost first, and issues one instruction in the innermost:

* step s = 0 to k_steps - 1,
* pass p = 0 to passes - 1,
* m = 0 to m_count - 1,
* n = 0 to n_count - 1, using A tile (a_base + n * a_stride) mod 4, B block (b_base + m * b_stride) mod 8 and accumulator block (acc_base + m * m_stride + n * n_stride) mod 32.

Output slot (i, j) of a MATMUL instruction accumulates the sum of B[i][k] * A[k][j] over k = 0 to 15.

An element-wise command (ELWMUL, ELWADD, ELWSUB) runs the loops s, p and m and issues one instruction per m. With G = 16/ROWS row groups per tile, x = (a_base + m * a_stride) mod (64/ROWS) selects A tile x / G (integer quotient) and first row a_row = (x mod G) * ROWS. The B block is (b_base + m * b_stride) mod 8 and the accumulator block (acc_base + m * m_stride) mod 32. Output slot (i, j) accumulates A[a_row + i][j] times B[i][j] for ELWMUL, A[a_row + i][j] + B[i][j] for ELWADD and A[a_row + i][j] - B[i][j] for ELWSUB.

An instruction clears, that is it uses a Dst datum of +0 and does not read the block, when the command's clear bit is 1, s = 0 and p = 0. Every other instruction accumulates into the value of its block left by all earlier instructions, of this command and of earlier math commands. Contributions to one block are therefore applied in issue order. Slots are written in the command's acc_fmt, and a block read in a format other than the one that wrote it is reinterpreted bit for bit.

Math issues one instruction per cycle while its operand bank is valid, across the boundary between two commands as well, because the sequencer holds two started commands behind the one it is issuing and keeps the completions of 16 started commands. Commands of one instruction each, started in consecutive cycles, need 13 of these places, because each command keeps its place until its completion is accepted, 12 cycles after its start. A completion that waits for its post keeps its place too, so math starts no command while 16 started commands are not accepted. An instruction that reads a block with writes still in flight to it is not held. The result of the nearest earlier instruction into the block is forwarded to it instead, and accumulation into one block, for example a MATMUL with m_count = n_count = 1 over many K steps and passes, runs at one instruction per cycle. A change of passes or of opnd_fmt between two instructions into one block does not hold the later one either. The single exception is a change of accumulator format. An instruction that reads a block while the newest write in flight to that block has another acc_fmt waits until the block has no write in flight, which is at most 9 cycles (the math pipeline latency from issue to the accumulator write). An instruction that clears does not read its block and does not wait. These waits are counted by PERF[5].

PACK
~~~~

A PACK command converts m_count x n_count blocks of the accumulator half selected by its half field. Block (m, n) is accumulator block (acc_base + m * m_stride + n * n_stride) mod 32. Its slot (i, j) becomes output row r = m * ROWS + i and column c = n * 16 + j, written at scratchpad address spad_addr + r * row_stride + c * w, where w is 4 for FP32 and INT32, 2 for BF16 and FP16, and 1 for FP8 and INT8 outputs. Values are little-endian.

With relu set, a slot whose bit 31 is 1 is replaced by +0 before conversion. Slots are read in slot_fmt, whose bit layout is defined in the Numerics chapter. A slot read as BF16 or FP16 is bits 31:16 only, and its bits 15:0 are ignored for every output, also when an FP32 write left them nonzero.

.. list-table:: Pack conversions
   :header-rows: 1
   :widths: 12 88

   * - slot_fmt
     - Outputs
   * - FP32
     - FP32 copies the slot. BF16, FP16, E4M3 and E5M2 round the slot's IEEE FP32 value.
   * - BF16
     - BF16 copies bits 31:16. FP32 is bits 31:16 followed by 16 zero bits, an exact widening. FP16, E4M3 and E5M2 round that FP32 value.
   * - FP16
     - FP16 copies bits 31:16. FP32 is exact, with the exponent e rebiased to e - 15 + 127, e = 0 giving +0 and e = 31 an ordinary value (2^16 x 1.m). BF16, E4M3 and E5M2 round that FP32 value.
   * - INT32
     - INT32 copies the slot. FP32 rounds to nearest, ties to even. INT8 is scaled per column.

Rounding to BF16 and FP16 is to nearest, ties to even, exactly as ml_dtypes' astype does it, with overflow to infinity and subnormal results. Rounding to E4M3 and E5M2 is the same, except that a magnitude above the format's largest finite value (448 for E4M3, 57344 for E5M2), infinity included, gives the largest finite value of the input's sign and raises pack_sat.

Unlike math, pack reads the FP32 value of an FP32 or BF16 slot as IEEE 754 does. Exponent 255 with a zero mantissa is an infinity, and with a nonzero mantissa a NaN. An FP16 slot holds neither, because its exponent 31 widens to an ordinary FP32 value (2^16 x 1.m), which BF16 keeps and E4M3 and E5M2 saturate. A NaN that is rounded becomes a fixed quiet NaN with the sign kept and raises no event. A copy and an exact widening keep the bits of the value read, payload included.

.. list-table:: NaN outputs of rounding, sign 0 and sign 1
   :header-rows: 1
   :widths: 20 30 50

   * - out_fmt
     - Result
     - Reference
   * - BF16
     - 0x7FC0, 0xFFC0
     - ml_dtypes' astype.
   * - FP16
     - 0x7E00, 0xFE00
     - Fixed pattern. NumPy's astype keeps the top ten payload bits instead.
   * - E4M3
     - 0x7F, 0xFF
     - ml_dtypes' astype to float8_e4m3fn.
   * - E5M2
     - 0x7E, 0xFE
     - ml_dtypes' astype to float8_e5m2.

For INT8 output, the 32-bit scale word of column c is read from scale_addr + 4c when the command starts. Its bits [15:0] are a signed multiplier and bits [21:16] a shift, and bits [31:22] are ignored. The slot x gives y = x * multiplier, exact in 48 bits. When the shift is above 0, y becomes (y + 2^(shift - 1)) >> shift, arithmetic. y is then saturated to -128 to 127, and a saturation raises pack_sat.

Stochastic rounding
~~~~~~~~~~~~~~~~~~~

A MATH or PACK command with stochastic set rounds with a random number R in place of round to nearest. The rounding rule and the results it gives are in the Numerics chapter. This section gives where each R comes from, so that every result is a function of the command stream and the seeds alone.

Math has one generator per datum position of a block, ROWS x 16 in all, and pack has one per conversion lane, 64 in all. Each generator is a 32-bit xorshift. A step replaces the state x by x ^ (x << 13), then by x ^ (x >> 17), then by x ^ (x << 5), all modulo 2^32, and R is bits [31:16] of the state after the step. Generator l of a unit has the constant K(l) given below. A reseed with seed S loads generator l with S XOR K(l), or with K(l) where that is 0. Both multipliers are odd, so no two generators of a unit share a constant and none is 0.

.. list-table:: Generator constants
   :header-rows: 1
   :widths: 14 36 50

   * - Unit
     - Lane l
     - K(l)
   * - Math
     - 16 i + j for output slot (i, j) of a block, 0 to 16 ROWS - 1
     - (0x9E3779B9 x (l + 1)) mod 2^32
   * - Pack
     - conversion lane, 0 to 63
     - (0x85EBCA6B x (l + 1)) mod 2^32

The generators of a unit change only in these cases, in the order of the instructions and beats that cause them:

* A command with reseed loads the unit's generators from its word 7 before its first instruction or beat, whatever its stochastic flag. The first instruction or beat of the command then uses the first step after the new seed, while instructions and beats of earlier commands that are still in the pipeline use the sequence they started with.
* Every MATH instruction of a command with stochastic set steps every math generator once, and slot (i, j) of its result uses R of generator 16 i + j. Instructions of a command without stochastic do not step the generators.
* Every data beat of a PACK command with stochastic set steps every pack generator once, the lanes that carry no slot in that beat included, and each lane converts its slot with R of its own generator. Beats of a command without stochastic do not step the generators. The scale read of an INT8 pack is no data beat.
* Reset loads every generator as a reseed with seed 0.

A command without reseed therefore continues the sequence where the previous command of its unit left it, stochastic or not. Generator state cannot be read or written over APB.

Pack takes its blocks m = 0 to m_count - 1 in order, and within each m the blocks n from 0 upwards. While n < n_count - 1, blocks n and n + 1 are converted together as a pair. With P = 2 (1 at ROWS = 1), a pair takes ROWS / P beats, and in beat b lane 16 q + j converts slot (b P + q / 2, j) of block n + (q mod 2), for q = 0 to 2 P - 1 (integer quotient). The pair then advances n by 2. A last block (n = n_count - 1) is converted alone. With S = ROWS or 4, whichever is smaller, it takes ROWS / S beats, and in beat b lane 16 q + j converts slot (b S + q, j) for q = 0 to S - 1. Lanes above these carry no slot. A command's beats follow each other in this order, and the beats of consecutive commands follow in command order.

Completion
----------

A command is complete when all its effects can be observed by every engine.

.. list-table:: Completion
   :header-rows: 1
   :widths: 20 80

   * - Command
     - Complete when
   * - DMA load
     - its last granule write into the scratchpad has been granted.
   * - DMA store
     - its last B response has been received.
   * - UNPACK
     - the last step's operands are in the operand file and, with release_step, its region has been marked valid.
   * - MATH
     - its last result is in the accumulator RAM.
   * - PACK
     - its last scratchpad write has been granted.

Engines complete their commands in start order. At completion the post, if any, is granted, LAST_TAG[L] takes the tag with its valid bit, and a command with irq sets IRQ_STATUS.done[L]. A DMA command with an error response still completes and posts.

DMA commands complete in queue order too, although a load and a store run at the same time. When a command finishes its transfers before an earlier command of the other direction, its completion is held until that earlier command has completed. Its post, LAST_TAG[0], IRQ_STATUS.done[0] and its DMA error record then follow, at most one command per cycle. A semaphore that a held command posts is therefore incremented after the earlier command's post.

Ordering
--------

.. list-table:: Requests that meet on one address or resource
   :header-rows: 1
   :widths: 30 70

   * - Where
     - Outcome
   * - One scratchpad bank, several requesters in one cycle
     - The bank's round robin grants one granule access per cycle. The order among the requesters is free. Every access is atomic on its 16-byte granule, and a read returns the granule as left by every write granted before it.
   * - Scratchpad, accesses of two commands of any engines, the same engine included
     - The order is free, because an engine may overlap consecutive commands. Software orders them with a semaphore that the later command waits on and the earlier one posts.
   * - Scratchpad bytes written more than once by one PACK or DMA load command (rows that overlap or repeat)
     - The order is free. Each byte holds one of the values that the command wrote to it, because the command's granule writes may reach a bank out of row order.
   * - One semaphore, several requests in one cycle
     - Resolved by the rules of the Semaphores section.
   * - Accumulator half, math read and pack read in one cycle
     - Math is served. The pack read is held for that cycle. Math can read a half in every cycle, across back-to-back commands as well, so a pack read of that half waits until math stops reading it. The wait has no other bound.
   * - Accumulator block, math write and pack read of the same half and block in one cycle
     - The pack read is held for that cycle and sees the write when it is granted.
   * - Accumulator block, pack read and math writes in other cycles
     - A block is one RAM row, so a pack read sees each math write to the block entirely or not at all. Software orders a pack after math with a semaphore.
   * - Accumulator block, two math instructions
     - In issue order. An instruction that reads a block sees the result of every earlier instruction into that block.
   * - Operand file region, unpacker and math
     - Excluded. An unpacker writes only a region that is not valid, math reads only a bank whose two regions are valid, and only math's release makes them not valid again.
   * - Command pool, a push and entries freed in one cycle
     - Pushes come one at a time from the host. An entry freed in the cycle of a push may or may not count for that push.
   * - Scratchpad granules, a DMA load and a DMA store in flight together
     - The order is free. The load's granule writes and the store's granule reads interleave, so for each granule that both touch the store sends either the old or the new value to memory. Software orders them with a semaphore.
   * - AXI memory, a load and a store on overlapping addresses
     - The order is free, because the DMA issues loads and stores independently and AXI orders nothing between its read and write channels. A store posts only after all its B responses, so a load that waits on that post reads the stored data.
   * - DMA error log, a pop and a new record in one cycle
     - The pop frees its entry first, so a record that arrives while the log is full takes that entry and is kept.
   * - A register bit set by hardware and cleared by the host in one cycle
     - The bit stays set.

AXI manager
-----------

The DMA engine is an AXI4 manager with 256-bit data. It uses these constant fields on every burst: AxID 0, AxSIZE 5 (32-byte beats), AxBURST INCR, AxLOCK 0, AxCACHE 4'b0011, AxPROT 3'b000, AxQOS 0. Data is little-endian, byte lane k of a beat carrying the byte at the beat's 32-byte aligned address plus k.

Each row is split into bursts on its own, in ascending address order. A burst ends at the end of the row, at a 4 KiB boundary, or after 16 beats, whichever comes first. AxADDR is the burst's first byte address, which is 16-byte aligned. When it is not 32-byte aligned, the first beat carries only its upper 16 bytes, and when the burst ends on an address that is not 32-byte aligned, the last beat carries only its lower 16 bytes. A store drives WSTRB low for the unused half of such a beat and all ones otherwise. A load discards the unused half. AxLEN is the number of beats minus 1, and WLAST marks the last beat of each burst. W beats follow the order of the AW handshakes.

A burst is outstanding from its address handshake until its last R beat or its B response. At most 16 bursts are outstanding per direction, and they may belong to several consecutive commands of that direction. Stalls on any channel are absorbed without loss. The read channels and the write channels progress independently, so bursts of a load and of a store are in flight together and AXI may serve them in any order. The DMA engine expects RID and BID to be 0.

A response of SLVERR (2) or DECERR (3) on any R beat or B response is an error. OKAY and EXOKAY are success. A DMA command with one or more errors completes with its error flag set. It enters one record into the DMA error log, holding its tag, the first error response and the AxADDR of the first burst, in issue order, that had an error. The record sets STICKY.dma_error and IRQ_STATUS.dma_error. The scratchpad bytes a failed load was to write are undefined.

The log holds eight records, read oldest first through DMA_ERR_INFO and DMA_ERR_ADDR_LO/HI and removed with DMA_ERR_POP[0]. A record that finds the log full is dropped, sets the overflow flag and IRQ_STATUS.err_overflow, and increments the dropped count, which saturates at 65535.

Status, interrupts and counters
-------------------------------

Each result datum that math writes into the accumulator is counted in OVF_COUNT when it overflowed and in FLUSH_COUNT when it was flushed, as the Numerics chapter defines. Both counters saturate at 2^32 - 1. A result is counted at the clock edge at which it sets STICKY.overflow or STICKY.flush and IRQ_STATUS.numeric. A write clears the counter at the edge that ends its setup cycle, and results counted at that edge are not included.

.. list-table:: PERF counters, 32 bits, wrapping
   :header-rows: 1
   :widths: 6 94

   * - n
     - Counts cycles or events
   * - 0
     - Every cycle.
   * - 1
     - Math active, a cycle after the cycle in which a math command starts and before the command is complete.
   * - 2
     - Instructions issued.
   * - 3
     - Bank wait, a math K step waiting for both regions of its operand bank.
   * - 4
     - Semaphore wait of math, math's decode register holding a command that could start but for its wait.
   * - 5
     - Hazard, an instruction waiting because the newest write in flight to its block has another accumulator format, while both regions of its operand bank are valid.
   * - 6 to 10
     - Busy DMA, unpacker A, unpacker B, math and pack, an engine with a command started and its completion not yet accepted. The count runs from the cycle after the start up to and including the acceptance cycle (a one-instruction MATH command accepted 12 cycles after its start adds 12).
   * - 11
     - DMA bytes moved. Each complete DMA command has added rows x row_bytes.
   * - 12
     - Scratchpad conflict, a cycle in which some requested granule was not granted. A granule that its requester holds back, because another of its own granules uses that bank, is not requested in that cycle and is not counted.
   * - 13
     - Empty, a math-active cycle in which the sequencer holds no instruction to issue.

In every math-active cycle math either issues an instruction, has its next instruction waiting for the operand bank or for a hazard, or holds no instruction, so PERF[1] = PERF[2] + PERF[3] + PERF[5] + PERF[13] (modulo 2^32). An instruction issues two cycles after the start of its command at the earliest, and its result is written 9 cycles after it issues. A math command that starts while math is not active therefore adds one PERF[13] cycle before its first instruction, and the last instruction before math goes idle adds 9 after it. A command that starts at least one cycle before the last instruction of the command ahead of it issues its first instruction right after that one, so it adds none.

The fraction of math-active cycles that issue an instruction is PERF[2] / PERF[1].

PERF[1], PERF[2], PERF[3], PERF[5] and PERF[13] are one cycle late, because the events of math are registered before they are counted. A read of them misses the events of the cycle before its setup cycle, and a PERF_CLEAR leaves the events of that cycle in them.

Scratchpad banks
----------------

A byte address x lies in granule x >> 4, bank x[8:4] and row x[18:9]. Only the low log2(SPAD_ROWS) bits of the row are used, so a smaller scratchpad repeats in the address space. Each bank serves one granule access per cycle.

Four requesters use the scratchpad. In one cycle a requester presents at most one granule per bank, all reads or all writes. Each bank grants one of the requesters presenting a granule to it, in round-robin order, so a requester that keeps presenting a granule to a bank is granted within four cycles. Ungranted granules are presented again. Read data returns three cycles after the grant.

.. list-table:: Requesters
   :header-rows: 1
   :widths: 25 75

   * - Requester
     - Granules per cycle
   * - Unpacker A, unpacker B
     - Up to 8 reads.
   * - Pack
     - Up to 16 writes, or reads of its INT8 scale words.
   * - DMA
     - Up to 2 reads or writes, one 32-byte beat. Loads and stores share the requester. When both have a beat, they take turns, and a beat keeps the requester until all its granules are granted, so each waits at most four cycles for the other.

An unpacker reads whole scratchpad rows of one tile or block, as many in one cycle as fit in 128 bytes: 2 rows of FP32, 4 rows of BF16 or FP16, or 8 rows of INT8. FP8 reads at most 4 rows per cycle, because each row also needs its scale granule. Two rows of g granules each, d rows apart, share a bank when d * (row_stride / 16) mod 32 lies within g - 1 of 0 modulo 32, and rows that share a bank are read in separate cycles. The unpacker runs at its full 128 bytes per cycle when no rows read together share a bank, which holds for these values of (row_stride / 16) mod 32:

.. list-table:: Full-rate unpack row strides
   :header-rows: 1
   :widths: 25 75

   * - Format
     - (row_stride / 16) mod 32
   * - FP32
     - 4 to 28.
   * - BF16, FP16
     - Any value except 0, 1, 11, 16, 21 and 31.
   * - INT8
     - Any value that is not a multiple of 8.
   * - E4M3, E5M2
     - Any value except 0 and 16, at 64 bytes per cycle.

Densely stored rows (a row stride of 64, 32 or 16 bytes) run at full rate. A row stride that is a multiple of 512 bytes puts every row in the same banks and reads one row per cycle.

An FP8 row's scale granule is read in the same cycle as the row, and it counts as one more row of one granule in the bank rule above. The E4M3 and E5M2 strides of the table therefore give 64 bytes per cycle only when no scale granule falls in a bank of a row read with it. A scale granule in the bank of its own row, for example a row stride of 0x210 with scale_addr 0x4000, halves the rate.

For an FP32 output pack writes two rows of two column-adjacent blocks per cycle, 16 granules. A dense output 64 columns wide (a row stride of 256 bytes) is conflict free and takes two cycles per block at ROWS = 8.
