# Wompoo-VENC

Wompoo-VENC is a VP9 profile 0 encoder block in SystemVerilog. It reads 8-bit 4:2:0 NV12 frames from
memory and writes a decodable VP9 bitstream, on one clock (600 MHz target in ASAP7), through an AXI4 128-bit
master, an AXI4-Lite register slave and one interrupt line.

## Block diagram

```
             AXI4-Lite                                             irq
                 |                                                  ^
         +-------v--------+   frame configuration, start, stop     |
         | wv_ctrl        |-----------------------------------------+
         | registers,     |---------+-------------+------------+---------------+
         | queue, frame   |         |             |            |               |
         | control        |      wv_rc        wv_prob       wv_bsw <------ symbol records
         +----------------+   qindex, drop    contexts      headers,            |
                                             probabilities  two bool coders     |
   SB pipeline                                   |            |                 |
   F: wv_mem source fetch --> E: wv_ie --> M: wv_md + wv_tq --> P: wv_lf, wv_tok
            |                  wv_me         candidates,         |       |
            |                    |           modes, recon        |       |
   +--------v--------------------v-------------------------------v-------v--------+
   | wv_mem: AXI4 master, 16 reads and 8 writes outstanding, 4 KB split, B counts |
   +--------------------------------------+---------------------------------------+
                                          |
                                   AXI4 128-bit to DRAM
```

## Features

What the RTL does now:

- Keyframes, inter frames and hidden intra-only frames of 16x16 to 4096x2304 (even sizes). An inter frame
  takes its LAST, GOLDEN and ALTREF slots and refresh flags from the descriptor or the layer pattern.
- Partition search for a descriptor with fixed_part 0: NONE, HORZ, VERT and SPLIT from 64x64 to 8x8
  and the 8x4, 4x8 and 4x4 shapes, with a first tier on the intra estimation costs and table rates, a
  second tier through the transform unit, pruning and the budget guard of SEARCH_CTRL. On keyframes and
  intra-only frames the four options of an 8x8 node run in parallel block engines, and VERT runs beside
  HORZ at 16x16 and 32x32 nodes. fixed_part 1 to 5 codes one block size where the frame edge and the
  ROI segments allow it (test mode), with intra blocks only. All ten intra modes are chosen by distortion plus lambda times rate,
  with mode, partition, skip, reference, inter mode, motion vector and coefficient rates read from
  bit-cost tables that are built from the frame's probabilities at setup.
- Inter blocks on searched inter frames: the decoder's reference MV list over the mode information of
  the SB, the three mi rows above it and the previous frame's MV field; NEWMV from motion estimation,
  NEARESTMV, NEARMV and ZEROMV for each enabled reference, merged and ranked by the luma SAD of their
  prediction plus rate; the best inter and the best intra candidate of each block through the transform
  unit; the decoder's 8-tap motion-compensated prediction of luma and chroma, references outside the
  frame included; the reference, inter mode and MV syntax with its counts; skipped inter blocks under
  the loop filter's inter rule. Sub-8x8 blocks stay intra.
- Motion estimation (wv_me) in stage E of inter frames: search windows as rings of tagged slots filled
  through the memory engine, coarse and refined integer search with SADs summed to every block shape, half
  and quarter pel refinement with the 8-tap filters, and the previous frame's MV field of each SB beside
  its candidate bank, all read by mode decision.
- MV field: every frame writes the reference and vector of each 8x8 unit to its own buffer of the MV
  field pool from stage P, and the frame controller chooses the buffers and use_prev_mvs as the decoder
  derives it.
- Forward DCT and ADST as butterfly networks with fixed rounding stages, a rounding-deadzone quantizer,
  the decoder's exact inverse, the VP9 loop filter, tokens with their contexts, and one to eight tile
  columns coded on two boolean coders.
- ROI segmentation: up to seven rectangles with a qindex delta each, coded as segments with ALT_Q and an
  explicit map on every frame. No block spans two segments, each segment has its own quantizer and
  lambda, and the segment tree probabilities come from the frame's segment counts. ROI_EN=0 removes the
  logic.
- Probability life cycle: compressed-header updates chosen by bit savings from the frame's counts (the
  coefficient and skip probabilities on every frame, and the mode, reference, partition and motion vector
  probabilities on inter frames), backward adaptation of the coefficient probabilities on every frame and
  of the mode and motion vector probabilities on inter frames, and four saved contexts with the keyframe,
  intra-only and error-resilient reset rules, written only when a frame commits.
- Frame control: an eight-descriptor queue, shadowed configuration, two frames in flight, ten recon
  buffers, committed reference and context state, abort, flush, keyframe requests, bus-error halt,
  configuration checks, a status FIFO and an interrupt.
- Rate control: constant QP, and CBR and capped VBR over per-layer leaky buckets with drops, the
  restart of the frame behind a drop, the keyframe overflow rule, temporal-layer pattern sequencing
  with forced error resilience, and a loop filter level chosen per frame from qindex and content.
  TLAYER_EN=0 removes the layer logic.

Not built yet: motion-compensated prediction at the planned 128 samples a cycle (inter blocks are predicted
one reference row a cycle, up to 64 samples, from mode decision's own copy of the search windows, far below
the throughput that stage M needs), the chain scheduler of the search, the use of the short reconstruction
loop by the search walk and for 8x8 and inter blocks (the coding walk of the chosen tree codes its 4x4 intra
blocks through it, from the modes that the search walk keeps in a decision bank), and a coding stage that
runs beside the search of the next SB. The full list, with reasons, is in the known issues document
(`doc/known_issues.rst`).

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, `rtl/wv_venc.f` for the design and `rtl/macros.f` for the memory macro models |
| `dv/` | Unit testbenches (`dv/units`), the top-level testbench (`dv/tb`), the C++ encoder model (`dv/model`), assertions (`dv/sva`), proofs (`dv/formal`), mutants (`dv/mutants`), test inputs (`dv/tests`) |
| `doc/` | Interface specification, microarchitecture, unit documents, verification, review record, known issues |
| `sw/include/` | C register header |
| `syn/` | Constraints and the layout flow settings |
| `tools/` | Commands of the simulator and the synthesis tool, with their versions (`tools/README.rst`) |

## Build and test

The test command, which CI runs through `.ci/run`, is

```
make -j6 lint test elab coverage formal mutants
```

The six targets run side by side. The table below gives what each one runs, and the tests of each
target are listed in the Top-Level Testbench document, sections 3, 5, 8 and 9.

| Target | In CI | Runs |
|---|---|---|
| `make lint` | yes | Verilator -Wall and slang on the default build, TLAYER_EN=0 and ROI_EN=0 |
| `make test` | yes | Every unit test, the model's ffmpeg decode tests and the top-level tests in the simulator, ending with a line `N passed, N failed` |
| `make elab` | yes | Synthesis lint of the three builds, refusing latches, combinational loops, undriven and multiply driven nets |
| `make coverage` | yes | Line, branch and cover point coverage of eight top-level tests in Verilator, failing under 90% |
| `make formal` | yes | The SymbiYosys proofs of the Formal Proofs document |
| `make mutants` | yes | The mutant table on copies of the RTL, after `make mutant-proofs` has rerun the proofs of the rows it skips as equivalent |
| `make test-search-long` | no | Searched and inter frames at 640x360 and 1280x720, the 642x358 runs but one, two random sequences, four abort tests and the longer search, MV list and mode decision unit runs |
| `make test-inter-long` | no | Ten-frame inter runs at 640x360 and 1280x720 (pans, an occlusion, qindex 40, 100 and 180) with the throughput limits of the specification |
| `make test-verilator` | no | The tests of `make test` in Verilator, on the builds that coverage uses |
| `make synth` | no | Synthesis of each unit at the slow corner, one run at a time |
| `make pnr` | no | Layout of the synthesized units under 40,000 cells through the router, at both corners |
| `make syn-report` | no | Reads the synthesis, layout and equivalence reports and fails on a missing report or figure |

Tests listed in `dv/known_failing.txt` run but do not fail their target. Each test result carries its
wall and processor time. ffmpeg and GNU time must be installed, and the tool commands are in `tools/`
(`tools/README.rst`).

## Measured results

Every keyframe below was encoded by the RTL through the top level, matched the C++ model's stream byte
for byte, was decoded by ffmpeg, and ffmpeg's output equalled the recon the encoder wrote. Cycles run from
the push of the descriptor to the status record (setup, pipeline fill and the write phase included) and
are divided by the frame's superblocks. Each row names its test and the make target that runs it.

| Test (target) | Frame | Partition, qindex | Cycles per SB | PSNR (dB) |
|---|---|---|---|---|
| top_kf_642_p2_q180 (`make test-search-long`) | 642x358 testsrc2, 66 SBs | 32x32, 180 | 4,706 | 33.6 |
| top_kf_642_p3_q100 (`make test-search-long`) | 642x358 mandelbrot, 66 SBs | 16x16, 100 | 7,496 | 42.6 |
| top_kf_642_tiles_p4_q40 (`make test`) | 642x358 smptebars, two tile columns | 8x8, 40 | 6,688 | 60.5 |

The requirement's throughput target (a mean of at most 9,000 cycles per SB and none above 12,000) is met
by these fixed-partition runs, whose longest interval between source fetches of consecutive SBs was 9,013
cycles. Mode decision alone measures 12,197 cycles per SB with fixed 4x4 blocks (`md_tq_p4_128x128` in
`make test`), above the stage's 8,000 mean and its 12,000 bound. With the partition search at the
production SEARCH_CTRL, mode decision takes a mean of 9,796 cycles per SB on testsrc2 at 642x358 with SBs
up to 20,802 (`top_search_cycles_642_q100`), and took 15,453 with SBs up to 23,722 on mandelbrot
(`top_search_642_q100`, not repeated since the coding walk was shortened), both in `make test-search-long`,
so these frames miss the throughput target (11,124 and 17,404 cycles per SB over the frame). The decision
bank and the short reconstruction loop of the coding walk took the coding walk of an SB of sub-8x8 blocks
from 8,656 to 4,491 cycles (`md_search_tiles_64x64` in `make test`, Partition and Mode Decision Unit
document, section 18.2). The search's streams and recons equal the model's in every `top_search_*` test,
and the search unit tests (`md_search_*`) compare wv_md with the model's
search at the frame edges of 72x40 (`make test`), and 642x358, 640x360 and 1280x720
(`make test-search-long`).

Inter blocks pass through the top level in the `top_inter_*` tests of `make test` (pans of testsrc2 and
mandelbrot at several speeds up to and past the window's reach, three references, an occlusion that
returns, vectors at the frame border, an all-skip zero-motion SB, the previous frame's vectors, and the
32x32 block at mi (8,16) whose NEARESTMV comes from three mi rows up), with stream, recon, MV field and
ffmpeg's output equal to the model's. Layer patterns and ROI rectangles run over searched inter blocks
too (`top_inter_layers_search_64x64`, whose streams without the upper layers decode, and
`top_inter_roi_search_128x64`), and after an abort during the walk of a searched inter frame the searched
frames behind it equal the model's (`top_inter_stop_search_64x64`). The ten-frame inter runs made at
640x360 with the former prediction engine (`make test-inter-long`, pan_mid and the occlusion at qindex
100, pan_mandel_fast at qindex 40) took means of 21,796 to 27,759 cycles per SB, and stage M walked one SB
for up to 45,156 cycles, so inter frames miss the throughput target. The prediction engine now filters one
reference row of up to 64 samples a cycle (24.0 and 23.8 samples a cycle in `md_mc` and `md_mc_far` of
`make test`), far below the 128 that the stage needs (known issues), and those runs have not been repeated
with it.

Frame sequences with compressed-header updates, adaptation, inter frames over the four contexts,
intra-only frames, drops, aborts in each phase, layer patterns (also decoded with the upper layers
removed), ROI rectangles and CBR and capped VBR (`top_seq_*`, `top_roi_*`) match the model byte for byte
and decode in ffmpeg. An abort under memory latencies of 600 to 1,000 cycles reached idle in about 1,000
cycles (`top_seq_abort_busy_128`), within the specification's 3,000.

The bitrate over 90 frames is measured on the model by `make rc-figures` (Encoder Transaction-Level
Model document, section 5). Rate control scales each qindex step by a slope class taken from the layer's
last two frames and limits it to 24 steps (Rate Control Unit document, section 3.2). With that rule and
inter blocks, 15 of the 20 runs of the requirement's set have been measured, and 22 of their 24 figures
are within 5% of the target with no bucket overflow. The noisy pan at 1280x720 in CBR at 4,000 kbit/s,
whose qindex cycled with 12 drops before, ends 2.41% above its target with no drop, and its three-layer
run ends 2.78%, 3.94% and 4.98% above per layer. Two runs miss. testsrc2 at 1280x720 in CBR at 16,000
kbit/s ends 15.63% below, because at min_qindex 8 its frames spend only 89.9% of the budget. testsrc2 at
640x360 in CBR at 4,000 kbit/s ends 17.40% below, because at min_qindex its frames spend 87.4% of the
budget and the slow descent from base_qindex 120 costs the rest. The other five runs, all at 1280x720,
have not been measured with the rule. Six runs at 640x360 were measured on the present model, and the
others on earlier models, before the guard units of the 64-lane prediction engine or, for the pan at
1280x720, before the inter search charged the first tier's candidate reads.

The search-quality target is measured on the model only (`make search-quality`): on keyframes the pruned
search's total cost is at most 2.16% above the exhaustive search's at SEARCH_CTRL 0x4E200003, on four clips
at 640x360 and 1280x720 and qindex 40, 100 and 180. On the first inter frame of three pans it is 2.70% to
20.29% above, and 17 of 18 runs miss the 3% target, because the guard closes the search of inter blocks.

The motion estimation unit takes a mean of 7,973 busy cycles per SB with its sub-pel refinement
(`me_model_smooth` in `make test`), against the stage's 8,000.

Synthesis at the slow corner (`make synth`, figures in `syn/README.rst`) meets 1,667 ps between registers
in wv_ctrl, wv_mem, wv_ie, wv_me (with mode decision's copy of the window slots), wv_lf, wv_tok, wv_prob,
wv_bsw and wv_rc, and in the prediction engine wv_md_mc of 64 lanes (161 ps to spare, Partition and Mode
Decision Unit document, section 20.12). Two unit ports miss under the top's port budgets, wv_bsw's
`bsw_prob_rd_en_o` by 81 ps in the tool's layout estimate and wv_lf's path from `md_lf_mi_data_i` by 9 ps.
The short reconstruction loop wv_tq_loop met with 130 ps for 4x4 blocks alone, and with its 8x8 path misses
by 171 ps. The transform unit meets the clock in every part that was synthesized, but has not been
synthesized whole. wv_md, with the transform unit as a black box, misses by 216 ps between registers and its
cost request port by about 112 ps, on the RTL before the inter decision. The whole top has not been
synthesized, so timing is not closed. `make pnr-wv_ctrl` and `make pnr-wv_rc` took those units through the
router with every net routed, no router violation and no negative setup, hold, recovery or removal slack at
both corners, with each unit's reset timed from the synchronizer output at its port, and `make eq-wv_ctrl`
and `make eq-wv_rc` proved the routed netlists equal to their RTL. wv_tok's layout ends with 1,229 router
violations between closely placed macros. The known issues document lists each miss.

Line and branch coverage is measured in Verilator by `make coverage`, in CI, on eight top-level tests that
reach every unit, and the target fails under 90% of the lines or the branches of the design. In the CI
rehearsal those runs reached 94.4% of the lines (13,352 of 14,140) and 92.2% of the branches (5,618 of
6,095); two cover points are not reached and are listed as known issues (Top-Level Testbench document,
section 8.3).

The SymbiYosys proofs (`make formal`, in CI) and their depths are in `doc/verification/formal.rst`.
`make mutants` runs the 65 rows of `dv/mutants/table.tsv` (deliberate test bugs, applied to copies) after
`make mutant-proofs`. In the last run 47 were caught, 15 are proved equivalent, 2 are waived and 1 (M24)
survives, in 24.5 minutes of processor time with the proofs (Top-Level Testbench document, section 7). The surviving row
is listed with its reason in `dv/mutants/open_survivors.txt`, waived rows in `dv/mutants/waived.txt`, and
rows proved equivalent in `dv/mutants/proofs.tsv`.
