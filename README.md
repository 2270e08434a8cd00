# Sombor-MXU

Sombor-MXU is the matrix engine of one accelerator tile. A host programs it over APB4, it moves data between system memory and a 512 KiB scratchpad over an AXI4 manager, and it computes one 8x16 output block per cycle over a 16-deep reduction with 2,048 multipliers. The arithmetic of every output datum follows the reference page "Matrix Unit (FPU) floating-point arithmetic, exactly" of the Tenstorrent Tensix ISA documentation bit for bit.

```
 APB4 --> mxu_csr --> mxu_cmd (64-entry pool, 5 lists, 8 semaphores) --> dma, unpack, math, pack
                 irq_o <-- mxu_csr
 AXI4 <--> mxu_dma <--> mxu_spad (32 banks) --> mxu_unpack (A, B) --> mxu_srcrf (2 banks)
                            ^                                             |
                            |                                        mxu_seq (issue)
                            |                                             v
                       mxu_pack <-- mxu_acc (2 halves) <-- mxu_combine x128 <-- mxu_lane x256
```

## Features

- Command queues for DMA, unpack A, unpack B, math and pack in one 64-entry pool with per-list reservation, prefetch into decode registers, a read port of math's own so that one-instruction MATH commands start every cycle, and eight hardware semaphores with bounded per-cycle grants.
- AXI4 256-bit manager with 2-D strided loads and stores, bursts split at 16 beats and 4 KiB, 16 bursts in flight per direction, loads and stores in flight together, and an eight-entry error log.
- Scratchpad of 32 banks of 16-byte granules with per-bank round-robin arbitration among the unpackers, the packer and DMA, and a DMA port whose load and store paths take turns by granted beats.
- Unpackers for BF16, FP16, FP32 rounded to TF32, FP8 E4M3 and E5M2 with E8M0 block scales, and INT8, with transposition of A tiles.
- MATMUL, ELWMUL, ELWADD and ELWSUB with one to four precision passes into FP32, BF16, FP16 or INT32 accumulator slots, one instruction per cycle, with results in flight forwarded to the next instruction into the same block.
- Packer with copies, exact widening, round-to-nearest-even conversion to BF16 and FP16, saturating FP8, INT32 to FP32, INT8 with per-column scale, and ReLU, at two cycles per block for a dense FP32 output.
- Stochastic rounding, chosen per MATH and PACK command, with one 32-bit xorshift generator per output datum of the math array and per conversion lane of the packer, seeded in command order. MATH rounds stochastically into BF16 and FP16 accumulators after aligning every term to 23 fractional bits, forwarded results included, and PACK in every floating-point narrowing and in INT32 to FP32.
- Sticky status, saturating overflow and flush counts, interrupts and 14 performance counters, which account for every math-active cycle. The C register header is `sw/mxu_regs.h`.

This is release 1.0 with stochastic rounding added. Every feature above is built and tested, and no entry of `doc/known_issues.rst` is a data corruption or a hang. Stochastic rounding is not yet claimed as release 1.1, because the layouts of four builds whose netlists it changed (`mxu_cmd_r2`, `mxu_acc_r2`, `mxu_pack_ctrl_r2` and `mxu_pack_wq`) have not passed on the current RTL (`doc/known_issues.rst` lists them).

The specification is in `doc/`: `interface.rst` (ports, registers, commands, ordering, reset), `numerics.rst` (arithmetic contract and error bound), `verification.rst`, `mutants.rst`, `design_review.rst`, `physical.rst` and `known_issues.rst`.

## Building and testing

The tools are Verilator 5.052, slang, Verible, Yosys with read_slang, SymbiYosys, eqy, Icarus Verilog and the OpenROAD flow scripts for ASAP7. Python packages are pinned in `dv/requirements.txt` and installed into `build/venv` by `make venv`.

| target | what it does |
|---|---|
| `make lint` | Verible format check, Verilator `-Wall` and slang on the full engine (ROWS = 8), the layout build (ROWS = 2), `mxu_unpack` at the sizes of its layout build and the Dst select in the wrapper of its layout build |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | unit and top-level cocotb tests (pytest) |
| `make formal` | SymbiYosys proofs of the operand file, the sequencer's forwarding rule and the semaphores |
| `make coverage` | the tests with line, branch and cover point coverage, and the report against the 90% target |
| `make mutants` | every row of the mutant table against its test |
| `make ci` | everything CI runs |
| `make synth`, `make pnr`, `make gls-<build>`, `make gls-units` | synthesis and timing, unit layouts and gate-level checks on ASAP7, outside CI |

The test command used by CI is `bash .ci/run`, which installs the packages and runs `make ci`.

## Measured results

Each figure names the make target or test that produced it on this repository's RTL, or says which earlier RTL it was measured on. Targets that were missed or not measured are listed in `doc/known_issues.rst`.

| item | result | measured by |
|---|---|---|
| 64x64x64 one-pass BF16 GEMM, DMA in to DMA out | every output datum equal to the model | `make test`, dv/tests/top/test_top.py::test_gemm_64_bf16 |
| top-level tests: GEMMs, element-wise work, numeric corners, format conversions, DMA traffic and errors, resets, registers, interface rules, same-cycle races, rates, the split of the math-active counter, scratchpad fairness, pack stress and random packs, command lists and semaphores under back-pressure, whole-engine soaks, tests of the control plane, data movement, ordering, MATH, PACK, reset and numerics written from the specification, the numerics against an exact rational checker, stochastic rounding | 171 of 171 tests pass, 32 of them at ROWS = 2 as well, every output datum equal to the model, none marked as an expected failure | `make ci`, dv/tests/top |
| one-instruction MATH commands, operands resident, alone and beside DMA command starts | one instruction per cycle across command boundaries (48 in 48 cycles) | `make test`, test_rates.py::test_math_short_commands, test_math_short_commands_beside_dma, test_math_stream.py |
| dense FP32 pack, 64 columns | 2.00 busy cycles per block for every output format (specified: two) | `make test`, test_rates.py::test_pack_rate |
| back-to-back accumulation into one block, M = N = 1 over many K steps and passes | one instruction per cycle, hazard stall counter 0 | `make test`, test_corners.py::test_single_block_rate |
| utilization, four back-to-back 64x64x64 one-pass BF16 GEMMs, halves alternating | 512 instructions in 559 math-active cycles, 91.6% (target 90%), checked in CI | `make test`, test_utilization |
| strict utilization, the same GEMMs, every cycle from the first issue to the last | 512 instructions in 523 cycles, 97.9% (target 90%), checked in CI | `make test`, test_utilization_strict |
| error against float64 over 10,000 random blocks, exponent spread up to 40, one to four passes | worst error 0.90 of the derived bound (BF16, one pass) | `make test`, test_math_array_error_bound |
| formal proofs (semaphores, operand banks, forwarding of the accumulator operand) with the proved units' own assertions, except those listed in `doc/known_issues.rst` | all pass by k-induction | `make formal` |
| line and branch coverage, every unit, the lanes and combiners at ROWS = 2 | 99.7% line and 99.7% branch over the RTL, every unit at 97% or more (target 90%) | `make coverage` |
| test plan cover points | 82 of 82 hit | `make coverage` |
| mutants (deliberate one-line test bugs applied to copies) | 30 of 36 killed, 4 proved equivalent by register cuts (one also with eqy), proved again in every CI run, 2 waived | `make mutants` |
| engine timing after synthesis, ASAP7 slow corner, every unit linked, lanes and combiners as timing models | register to register WNS +250.3 ps, no endpoint failing, 336 endpoints under the 350 ps wire margin (release 1.0: +368.8 ps, none under it): 64 from the packer's output format register into its lanes' first stage and 272 on the Dst path into the combiners (+316.3 ps); stage A inside each combiner +401.4 ps (release 1.0: +345.6 ps). Listed in `doc/known_issues.rst` | `make synth` |
| reset of the synthesized netlists of the layout builds in Icarus, from X | every listed control output known after reset in all seventeen builds on the RTL of release 1.0, and in `mxu_combine`, `mxu_pack_conv`, `mxu_csr_r2`, `mxu_seq_r2` and `mxu_cmd_r2` on the current RTL. `mxu_acc_r2`, `mxu_pack_ctrl_r2` and `mxu_pack_wq` have changed since and were not checked again (`doc/known_issues.rst`). In `mxu_csr_r2` every register word then reads its reset value whole, unknown bits included, on the synthesized netlist and on the front end's netlist | `make gls-<build>` |
| 16x32x32 BF16 GEMM at ROWS = 2, DMA in to DMA out, with one unit's synthesized netlist in place of its RTL, for each unit | every output datum equal to the model for each of the eleven units on the RTL of release 1.0, and on the current RTL for the eight units that stochastic rounding and the review changes changed (csr, cmd, seq, math_array, lanes, acc, pack and unpack) | `make gls-unit-<unit>` |

Unit layouts at ROWS = 2 (`make pnr`) passed sign-off for all seventeen builds, each with `make pnr-<build>`, on the RTL of release 1.0. A passed build has every net routed, no DRC violation and no negative slack at either corner with the parasitics extracted from the routed design. The packer and the scratchpad are laid out by parts, and the wires between the parts are timed only by `make synth`. Stochastic rounding and the review changes that came with it changed the sources of `mxu_combine`, `mxu_pack_conv`, `mxu_pack_ctrl_r2`, `mxu_pack_wq`, `mxu_seq_r2`, `mxu_cmd_r2`, `mxu_csr_r2` and `mxu_acc_r2`. Of these, `mxu_combine`, `mxu_pack_conv`, `mxu_csr_r2` and `mxu_seq_r2` were laid out again on the current RTL and pass, and the table gives their new figures. `make pnr-mxu_cmd_r2` on the current RTL routed cleanly and failed sign-off by 8.2 ps of hold at BC, and its build now keeps a wider hold margin. The other rows are of release 1.0's RTL, and the builds still to be laid out again are listed in `doc/known_issues.rst`. The Physical design chapter (`doc/physical.rst`) records the builds' attempts and figures.

| build | cells | cell area | setup WNS WC / BC | hold WNS WC / BC | TNS | DRC | routed | measured by |
|---|---|---|---|---|---|---|---|---|
| mxu_cmd_r2 | 30,841 + 8 macros | 5,978.9 um² | +85.7 / +563.2 ps | +29.3 / +5.1 ps | 0 | 0 | all nets | `make pnr-mxu_cmd_r2` |
| mxu_dma | 41,230 | 5,839.8 um² | +798.8 / +880.9 ps | +26.2 / +13.5 ps | 0 | 0 | all nets | `make pnr-mxu_dma` |
| mxu_seq_r2 | 6,556 | 879.1 um² | +756.7 / +860.6 ps | +23.0 / +11.9 ps | 0 | 0 | all nets | `make pnr-mxu_seq_r2` |
| mxu_acc_r2 | 22,017 + 32 macros | 9,881.8 um² | +529.5 / +746.9 ps | +35.0 / +19.9 ps | 0 | 0 | all nets | `make pnr-mxu_acc_r2` |
| mxu_lane | 8,871 | 1,132.3 um² | +293.6 / +1,030.4 ps | +18.2 / +9.7 ps | 0 | 0 | all nets | `make pnr-mxu_lane` |
| mxu_combine | 11,697 | 1,372.2 um² | +44.8 / +1,061.7 ps | +28.5 / +13.7 ps | 0 | 0 | all nets | `make pnr-mxu_combine` |
| mxu_csr_r2 | 11,194 | 1,401.8 um² | +412.6 / +793.5 ps | +16.5 / +12.2 ps | 0 | 0 | all nets | `make pnr-mxu_csr_r2` |
| mxu_pack_conv | 7,329 | 839.4 um² | +169.1 / +997.6 ps | +27.7 / +14.7 ps | 0 | 0 | all nets | `make pnr-mxu_pack_conv` |
| mxu_fwd_sel_row | 7,270 | 979.1 um² | +78.8 / +168.0 ps | +37.6 / +17.3 ps | 0 | 0 | all nets | `make pnr-mxu_fwd_sel_row` |
| mxu_pack_ctrl_r2 | 19,492 | 2,631.5 um² | +57.8 / +159.3 ps | +27.2 / +13.8 ps | 0 | 0 | all nets | `make pnr-mxu_pack_ctrl_r2` |
| mxu_pack_ring_r2 | 38,932 | 5,356.7 um² | +324.9 / +648.6 ps | +28.2 / +14.7 ps | 0 | 0 | all nets | `make pnr-mxu_pack_ring_r2` |
| mxu_pack_wq | 26,686 | 4,049.6 um² | +105.9 / +186.3 ps | +29.4 / +10.8 ps | 0 | 0 | all nets | `make pnr-mxu_pack_wq` |
| mxu_spad_return_b2_unpack | 13,377 | 1,775.4 um² | +619.9 / +688.7 ps | +30.0 / +15.1 ps | 0 | 0 | all nets | `make pnr-mxu_spad_return_b2_unpack` |
| mxu_spad_return_b2_write | 15,077 | 2,001.6 um² | +625.4 / +691.0 ps | +25.7 / +13.6 ps | 0 | 0 | all nets | `make pnr-mxu_spad_return_b2_write` |
| mxu_spad_access_b2_d256 | 8,259 + 2 macros | 3,723.3 um² | +248.6 / +622.3 ps | +79.8 / +17.6 ps | 0 | 0 | all nets | `make pnr-mxu_spad_access_b2_d256` |
| mxu_unpack_r2_w1_b2 | 32,599 | 4,320.6 um² | +494.3 / +1,125.0 ps | +28.3 / +13.6 ps | 0 | 0 | all nets | `make pnr-mxu_unpack_r2_w1_b2` |
| mxu_srcrf_r2_a1_e4 | 37,733 | 4,710.9 um² | +716.1 / +1,213.5 ps | +39.2 / +22.9 ps | 0 | 0 | all nets | `make pnr-mxu_srcrf_r2_a1_e4` |
