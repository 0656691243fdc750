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
            |                  candidates    modes, recon        |       |
            |                                                    |       |
   +--------v----------------------------------------------------v-------v--------+
   | wv_mem: AXI4 master, 16 reads and 8 writes outstanding, 4 KB split, B counts |
   +--------------------------------------+---------------------------------------+
                                          |
                                   AXI4 128-bit to DRAM
```

## Features

What the RTL does now:

- Keyframes of 16x16 to 4096x2304 (even sizes), coded with a fixed partition chosen in the descriptor
  (64x64, 32x32, 16x16, 8x8 or 4x4 blocks), all ten intra modes chosen closed loop from three intra
  estimation candidates per block, forward DCT and ADST with a rounding-deadzone quantizer, the
  decoder's exact inverse, the VP9 loop filter, tokens with their contexts, and one to eight tile columns
  coded on two boolean coders.
- Frame control: an eight-descriptor queue, shadowed configuration, two frames in flight, ten recon
  buffers, committed reference and context state, abort, flush, keyframe requests, bus-error halt,
  configuration checks, a status FIFO and an interrupt.
- Bit-cost tables built from the frame's probabilities at setup. Intra estimation ranks its modes with
  rates from them, and the transform unit returns the coefficient rate of every block, which no
  decision uses yet.
- Constant-QP rate control.

Not built yet: inter frames and motion estimation, partition search and the budget guard, backward
adaptation and compressed-header updates, CBR and VBR rate control, temporal layers and ROI
segmentation (the build parameters TLAYER_EN and ROI_EN exist and reduce the register file only). The
full list, with reasons, is in the known issues document (`doc/known_issues.rst`).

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
make lint test elab mutants
```

`make lint` runs Verilator -Wall and slang on the default build and on TLAYER_EN=0 and ROI_EN=0.
`make test` runs every unit test, the model's ffmpeg decode tests and the top-level tests in the simulator
and ends with a line `N passed, N failed`; tests listed in `dv/known_failing.txt` run but do not fail the
target. `make elab` reads the design with synthesis lint, refusing latches, combinational loops, undriven
and multiply driven nets. `make mutants` applies the mutant table to copies of the RTL. `make
test-verilator` runs the same testbenches in Verilator. ffmpeg must be installed.

## Measured results

Every keyframe below was encoded by the RTL through the top level, matched the C++ model's stream byte
for byte, was decoded by ffmpeg, and ffmpeg's output equalled the recon the encoder wrote. Cycles run from
the push of the descriptor to the status record (setup, pipeline fill and the write phase included) and
are divided by the frame's superblocks. Figures come from `make test` (the top-level test named in each row).

| Test | Frame | Partition, qindex | Cycles per SB | PSNR (dB) |
|---|---|---|---|---|
| top_kf_642_p2_q180 | 642x358 testsrc2, 66 SBs | 32x32, 180 | 4,670 | 33.7 |
| top_kf_642_p3_q100 | 642x358 mandelbrot, 66 SBs | 16x16, 100 | 6,517 | 43.1 |
| top_kf_642_tiles_p4_q40 | 642x358 smptebars, two tile columns | 8x8, 40 | 5,453 | 63.7 |
| top_kf_128_p5_q100 | 128x128 mandelbrot, 4 SBs | 4x4, 100 | 21,364 | 40.7 |

The requirement's throughput target (a mean of at most 9,000 cycles per SB and none above 12,000) is met
by the 642x358 runs, whose longest interval between source fetches of consecutive SBs was 7,601 cycles.
The 128x128 frames have too few SBs to hide the frame setup and write phase, so they are not held to it.
Mode decision alone measures 11,620 cycles per SB with fixed 4x4 blocks (`md_tq_p4_128x128`), above the
stage's 8,000 mean. Search quality and rate control cannot be measured yet, because partition search and
the bucket modes are not built.

Trial synthesis of each unit at the slow corner (`make synth`, figures in `syn/README.rst`) misses
1,667 ps in every large unit, by 14 ps (memory engine) to 283 ps (mode decision with the transform unit)
register to register. Timing is not closed. The known issues document lists each miss.

The SymbiYosys proofs (`make formal`, not in CI) and their depths are in `doc/verification/formal.rst`.
`make mutants` runs the 30 rows of `dv/mutants/table.tsv`: 22 are caught and 8 survive, listed with their
reasons in `dv/mutants/open_survivors.txt`.
