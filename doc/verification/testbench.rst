=====================================
Top-Level Testbench
=====================================

1. Design
=========

The top-level testbench ``tb_top`` drives the real top level, ``wv_venc_top``,
through its three ports and checks it against the interface specification
and the encoder model. It runs in the simulator and in Verilator. The
testbench was written from the interface specification, the
microarchitecture document, the register header and the model document,
without reading the RTL.

The testbench contains the following parts.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Part
     - Function
   * - DUT
     - ``wv_venc_top`` with TLAYER_EN and ROI_EN as parameters of the
       testbench (default 1)
   * - Memory
     - The AXI4 memory model ``wv_axi_mem_model`` on ``m_axi_*``, with its
       latency, backpressure and write-at-B settings taken from plusargs
   * - Register driver
     - AXI4-Lite tasks for a write, a read, and a write and a read raised in
       the same cycle. Each records its handshake cycles and returns early
       when reset is asserted.
   * - Interrupt monitor
     - On every read of IRQ_STATUS, irq_o in the cycle of the read data must
       equal the OR of the read bits and the enables last written
   * - AXI counters
     - Address handshakes, last read beats and write responses counted on the
       ports, giving the transactions outstanding at any cycle
   * - Reset monitor
     - While rst_ni is low, every AXI4-Lite ready and valid, every AXI4
       master valid and irq_o must be low
   * - Watchdog
     - Fails the test when the cycle count passes ``+watchdog`` (2,000,000
       by default)

Test files are kept in the following places.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - File
     - Content
   * - dv/tb/tb_top.sv
     - Testbench, driver, monitors and helpers
   * - dv/tb/tb_top_tests.svh
     - The tests
   * - dv/tb/tb_top_builds.sv
     - Testbench tops ``tb_top_tlayer0`` and ``tb_top_roi0`` for the
       reduced builds
   * - dv/tb/tb_top_stage_pkg.sv
     - Stage M walk figures, filled by the walk monitor where it is bound
   * - dv/tb/tb_top_stage_mon.sv, dv/tb/tb_top_stage.f
     - Walk monitor bound into wv_md on its SB start and walk end, and the
       file list that adds it to tb_top.f
   * - dv/tb/tb_top.f
     - File list: RTL, macro models, bound checkers, memory model and
       testbench
   * - dv/tb/top.mk
     - Test entries of ``make test``
   * - dv/tests/top/cfg
     - Frame descriptions of the encode tests
   * - dv/tests/top/top_clip.sh
     - Renders a clip from an ffmpeg lavfi source into build/top/clips
   * - dv/tests/top/top_model.sh
     - Builds the model's command-line tool into build/top/model under a
       lock and runs it on one description. The tool is used instead of the
       C entry point because parallel simulator runs that compile C sources
       in one directory overwrite each other's objects.
   * - dv/tests/top/top_decode.sh
     - Decodes a stream with ffmpeg, compares the output with the recon
       buffer and prints the PSNR against the source

2. Operation
============

2.1 Frame description
---------------------

A frame is described by ``key=value`` lines, the format that the model's
command-line tool reads, so that one file drives both. The testbench takes
the model's keys (descriptor words and their fields by the names of the
interface specification) and also every other descriptor word and global
register by its lower-case name (``src_y_lo``, ``out_size``,
``recon_buf_size`` and so on). Unknown keys fail the test. Values not given
take the defaults below, which place every buffer in a separate region.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Setting
     - Default
   * - SRC_Y, SRC_UV
     - 0x1000_0000, and the next 4 KB boundary after the luma plane
   * - SRC_STRIDE
     - Width rounded up to 16, so the stride differs from the width at
       642x358
   * - OUT, OUT_SIZE
     - 0x2000_0000, 1 MB
   * - RECON_BASE, RECON_BUF_SIZE
     - 0x3000_0000, sb_cols x sb_rows x 6,144 rounded up to 4 KB
   * - MVF_BASE, MVF_BUF_SIZE
     - 0x4000_0000, sb_cols x sb_rows x 512 rounded up to 4 KB
   * - SYM_BASE, SYM_HALF_SIZE
     - 0x5000_0000, 4 MB
   * - STG_BASE, STG_SIZE
     - 0x6000_0000, 4 MB
   * - QP_CTRL
     - max_qindex 255, every other field 0

2.2 Encode flow
---------------

An encode test renders its clip, runs the model's command-line tool on the
description, loads the NV12 source into the memory model at the
programmed stride, programs the global registers and the descriptor,
pushes, waits for the interrupt and pops the status record. It then writes
the frame's bytes from OUT to an IVF file and a raw stream, and the recon
buffer named in the record, cropped to width x height, to an NV12 file.
The test passes when all of the following hold:

* the record is DONE, a keyframe, with the model's byte count, qindex and
  filter level;
* the stream equals the model's byte for byte;
* the recon equals the model's byte for byte;
* ffmpeg decodes the IVF file without a message, and its output equals the
  recon byte for byte;
* the memory model saw no protocol error.

The PSNR that ffmpeg reports against the source is printed. The recon
content outside width x height is undefined and is never compared.

The memory model counts as protocol errors the burst, outstanding and WLAST
checks of the memory engine document (section 9) and the write data check
below. The block raises AWVALID only when every beat of the burst is
buffered (interface specification, section 2.1), so WVALID must stay high
from the cycle after an AW handshake until the burst's last beat. The
memory model keeps a signed count of beats owed, which rises by AWLEN + 1
at every AW handshake and falls by one at every W handshake, and is
negative while W runs ahead of its AW. In every cycle in which the count
left by earlier cycles is above zero, WVALID must be high. WREADY low is
the memory's own stall and does not excuse a gap. Each cycle of a gap is
one protocol error, and its message gives the cycle, the beat, the AWID and
address of the burst and the cycle of its AW. The count is cleared in
reset.

The encode test, and a sequence with a DONE frame, prints the write bursts
that the memory model took, the cycles with beats owed and the one-beat
bursts of each AWID. It fails when the memory model took no write burst,
because the check would then have seen nothing, and with
``+one_beat_writes`` (a hexadecimal mask of AWIDs) it fails when one of
those IDs had no one-beat burst.

2.3 Frame sequences
-------------------

A sequence test (``+test=frames``) takes a description with several
descriptors (``+cfg``), or draws one with dv/tests/top/top_random_seq.sh
from ``+random_seed``, ``+frames`` and ``+size``, split at ``frame`` lines as the model splits it, renders one
source frame per descriptor and runs the model on the whole description.
Descriptor i takes its own source and output regions (the source at
0x1000_0000 plus i times its size rounded up to 1 MB, the output at
0x2000_0000 plus i x 1 MB), and the global registers are sized for the
largest frame. All frames of a sequence have one size.

One polling loop reads STATUS, pops every record at once, and pushes the
next descriptor while the queue has room, so up to two frames are in
flight and the rest wait in the queue. The recon buffer of a DONE record is
saved when the record is popped, before a later frame can reuse it. The
event keys of the model's configuration (Encoder Transaction-Level Model,
section 2.2) are acted on as follows.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Key
     - Testbench action
   * - abort=1
     - ABORT once the frame is the oldest in flight and the descriptor
       behind it is queued, or at once when that descriptor waits for this
       frame's record
   * - abort=2
     - ABORT once the frame is the oldest in flight, in its encode phase
       with no frame in the write phase, ``+abort_delay`` cycles (3,000 by
       default) after it was seen to start
   * - abort=3
     - ABORT once the frame is the oldest in flight and a frame is in the
       write phase, which is then this frame
   * - abort=4
     - ABORT as for 2, once four or more AXI transactions are outstanding
   * - abort=5
     - ABORT as for 2, once stage M has walked its current SB for
       ``+abort_walk_delay`` cycles (500 by default). It needs the walk
       monitor, and the test fails when the walk has ended by the ABORT
       write response.
   * - kf_reg=1
     - CMD.KF_REQ, written after the previous frame has started and its
       predecessors have ended, at least 100 cycles after its start, and
       before this descriptor is pushed
   * - hold=1
     - The descriptor is pushed only when every earlier frame has its
       record
   * - layer_streams=1
     - Given in the first descriptor: after the check stream, one stream
       per layer L below the top layer of the coded frames, holding the
       frames of layers 0 to L, must decode in ffmpeg to their recon

Every abort is measured as in the abort tests: the record must follow
within 3,000 cycles of the ABORT write response, with the AXI ports idle
when it is pushed. The testbench clears IRQ_STATUS before each abort and
takes the record's push cycle from irq_o.

When every frame has its record, each record is compared with the model's
status line of the same frame: tag and outcome always, byte count, qindex,
loop filter level, keyframe flag, frame type and layer for DONE and
DROPPED, a byte count of 0 for ABORTED, with the same fields for a frame
aborted in its write phase, and only tag and outcome for CONFIG_ERROR. The DONE frames, hidden ones included, are then put in record
order into a stream and a recon file, which must equal the model's byte for
byte. A check stream adds a one-byte show_existing_frame header behind
every hidden frame that refreshes a slot. ffmpeg decodes it, and its output
must equal the recon of the frames it shows, which are all frames but the
hidden ones that refresh no slot. Because the hidden frames are shown, the
decoder also checks the probabilities that intra-only frames load and
update.

2.4 MV field and motion estimation traffic
------------------------------------------

Every test also follows each encode pass on the bus, from a pipeline start
to the frame's end (a stop drops the pass). The rules below are checked
from AXI IDs and addresses alone, with the frame's configuration taken at
the pipeline start.

.. list-table:: MV field checks of an encode pass
   :header-rows: 1
   :widths: 30 70

   * - Traffic
     - Rule
   * - MV field writes (write ID 1)
     - Inside the used area of one buffer of the pool, never the buffer
       that the pass reads, and by the frame end every beat of the frame's
       SBs written exactly once
   * - MV field contents at the frame end
     - Bytes 5 to 7 zero, entries outside the frame zero, and every entry
       zero on keyframes and intra-only frames
   * - MV field reads (read ID 4)
     - From one buffer, 32 beats per SB on inter frames with use_prev_mvs,
       none otherwise
   * - Window reads (read IDs 1 to 3)
     - Present on inter frames, absent on keyframes and intra-only frames

A test with a frame whose pass was never checked fails.

The MV field buffer checks of tb_top.sv save the in-frame entries of every
encode pass that reaches its frame end, by tag, so that a restarted frame
keeps its last pass. The model writes the field of every DONE frame
(``mv_field``, Encoder Transaction-Level Model, section 2.2), and the
field that each DONE inter frame wrote must equal the model's entry for
entry. The buffer checks already require all-zero fields of the other
frames. With one bit of the model's field flipped in a local copy of
dv/tests/top/top_model.sh, top_inter_border_72x40 failed at that entry.

2.5 Throughput
--------------

Every encode test prints the cycles from the PUSH handshake to the
interrupt of the record, divided by the frame's SB count. The longest
interval between the first source reads of consecutive SBs, from the fifth
SB on, is printed as the closest per-SB figure visible at the ports. For
frames of 60 SBs or more, a mean above 9,000 cycles or an interval above
12,000 fails the test, because the specification states these limits for
640x360 and 1280x720 frames. Smaller frames are dominated by frame-level
work, so their figures are printed and not checked.

A frame sequence given ``+throughput`` prints the cycles from its first
frame start (the first poll of STATUS that shows the frame taken from the
queue) to its last record, divided by the SBs of all its frames. A mean
above 9,000 fails the test when a frame has 60 SBs or more.

Every encode pass that reaches its frame end also prints one ``stages:``
line with the figures below, and a sequence given ``+stage_limits`` fails
when any of them is above 12,000 cycles on a frame, when no pass reached
its frame end, or when the walk monitor is missing or saw another number
of walks than the frame has SBs.

.. list-table:: Per-SB stage figures of an encode pass
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - Measured as
   * - Fetch interval (stage F)
     - Longest interval between the first luma reads of consecutive SBs,
       from the fifth SB on, because the first fetches run ahead into free
       source banks
   * - Walk (stage M)
     - Cycles from each SB's start in wv_md to the end of its coding walk,
       as mean and largest, from the walk monitor (tb_top_stage.f only)
   * - MV field interval (stage P)
     - Longest interval between the last of the 32 MV field beats of
       consecutive SBs, from the second SB on

3. Tests
========

The tests are entries of ``make test``. Each prints one final line,
``TEST PASSED`` or ``TEST FAILED`` with its reason, and a failure also
raises an error so that the simulator exits with 1. The bound checkers of
dv/sva run in every test. A failed assertion makes the simulator exit with
1, and the test then fails even when its last line is ``TEST PASSED``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Checks
   * - top_regs
     - ID and VERSION, reset values, two patterns through every read-write
       register (HI registers on bits 7:0 and IRQ_ENABLE on bits 3:0),
       WSTRB, writes to read-only and unmapped addresses ignored, unmapped
       reads of 0, a write and a read of one address in one cycle, IRQ_STATUS
       write-one-to-clear, IRQ_ENABLE gating of irq_o, and the set-wins rule.
       The last aims a clear at the edge one before, at and one after the
       record push, which is found from irq_o on a first push.
   * - top_queue
     - Sixteen CONFIG_ERROR records stop frame starts, eight pushes fill the
       queue, a ninth is refused with QUEUE_OVF. A STAT_POP lets one frame
       start while a PUSH follows 0 to 8 cycles later, or in the same write,
       and the queue level must match the pushes taken. FLUSH, FLUSH with
       PUSH in one write, then every tag must come out once and in order.
       No AXI transaction is allowed.
   * - top_config_err
     - Odd width, SRC_Y off a 16-byte boundary, tile_cols_log2 1 at 64
       wide, tile_cols_log2 4, and base_qindex 0. Each must give a
       CONFIG_ERROR record with only tag and outcome set, FRAME_DONE and
       FRAME_ERR, and no AXI transaction at all. The same description
       without a fault must then end DONE, which shows that each record
       comes from its own fault.
   * - top_reset
     - Reset during a 128x128 frame with reads outstanding and a register
       read in progress, ports quiet in reset, a write and a read in the
       first cycle after release, every register at its reset value, no
       AXI traffic, then the frame pushed again must match the model and
       the decoder.
   * - top_kf_SIZE_PART_QINDEX
     - Encode flow of section 2.2 on the frames of the table below
   * - top_seq_kf_flat_16
     - Six flat 16x16 keyframes (clip flat) with fixed_part 0 to 5 at
       qindex 1 to 255, under a memory that is ready for AW and W in every
       cycle and answers in one or two cycles. Each frame codes to 20 to 24
       bytes, so its tile is staged in a one-beat burst (write ID 3). OUT
       and both symbol halves start 16 bytes below a 4 KB boundary, so the
       frame is written in two one-beat bursts (write ID 4) and its symbols
       start with one (write ID 2). The test requires a one-beat burst on
       each of the three IDs.
   * - top_kf_flat_16x2304
     - A flat 16x2304 keyframe (36 SBs) under the same memory. SYM_BASE,
       STG_BASE and OUT are placed so that the second symbol burst, the
       staged tile and the frame each start 16 bytes below a 4 KB boundary
       and are cut into a one-beat burst and the rest. The test requires a
       one-beat burst on write IDs 2, 3 and 4.
   * - top_seq_kf_abort_64
     - Sequence of three 64x64 keyframes, the second aborted in its write
       phase with the third queued behind it
   * - top_seq_ctx_64
     - Sequence of the model test model_seq_ctx: a keyframe and seven
       hidden intra-only frames over every context rule, with frame_ctx_idx
       cycling over the four values
   * - top_seq_cbr_64, top_seq_vbr_layers_64
     - Sequences of the model tests model_seq_cbr and model_seq_vbr_layers:
       CBR drops, a dropped keyframe and its retry, a rate change, and
       capped VBR over three temporal layers
   * - top_seq_drop_ctx_64
     - A keyframe that refreshes context 0, an intra-only frame that would
       refresh it again but is dropped (its rate falls to 20 kbit/s with
       max_qindex 40), then two intra-only frames that must load the
       keyframe's context
   * - top_seq_abort_ctx_64
     - A keyframe that refreshes context 0, an intra-only frame that
       refreshes it and is aborted in its write phase while the next frame
       is set up on its pending context, then that frame restarted on the
       keyframe's context
   * - top_seq_io_among_kf_64
     - Keyframes and intra-only frames in turn, with reset_frame_context 3
       and a change of partition
   * - top_seq_abort_phases_64
     - Frames aborted soon after their start, 3,000 cycles into their encode
       phase and in their write phase, each with a rate change and a
       keyframe request queued behind it (by CMD.KF_REQ twice and by kf_req
       once), the last with a change of rc_mode
   * - top_seq_abort_busy_128
     - A 128x128 frame aborted in its encode phase with four or more AXI
       transactions outstanding, under 30% backpressure and read and write
       latencies of 600 to 1,000 cycles (the bound under which the abort
       limit is specified), with a qindex change and a keyframe request
       queued behind it
   * - top_seq_tiles_642 (make test-search-long)
     - Three 642x358 frames in two tile columns under CBR with context
       refresh, 10% backpressure: a keyframe and two intra-only frames with
       other partitions, so that the counts of both tiles and of the partial
       edge SBs meet in one frame end with a second frame in flight
   * - top_seq_kf_642 (make test-search-long)
     - Two 642x358 keyframes in two tile columns at a fixed qindex of 120
       without context refresh, so that the second frame's pipeline starts
       while coder 0 still codes the first frame's compressed header
   * - top_seq_inter_ctx_64
     - A keyframe and ten inter frames with adaptation on
       (refresh_frame_context 1, frame_parallel 0), frame_ctx_idx cycling
       over the four contexts so that each is loaded with the defaults and
       adapted, an error-resilient frame among them, and a frame that
       enables all three references. The model test model_seq_inter_ctx
       runs a second error-resilient frame after the first, whose reset no
       later frame loads, because context 0 was already reset.
   * - top_seq_inter_drop_ctx_64
     - Inter frames that refresh contexts 1 and 2 under CBR, the second
       dropped (20 kbit/s, max_qindex 40), then frames that load context 2
       with the keyframe's defaults and context 1 as the first left it (a
       model run that saved the dropped frame's context gave a stream that
       ffmpeg decodes to other pixels)
   * - top_seq_inter_after_key_64
     - A keyframe, an inter frame dropped as above, then an inter frame that
       adapts context 0 with the after-keyframe factor of 128, taken from
       the committed last-frame-was-key flag, and one that loads the result.
       Every frame codes 16x16 blocks, so the last one codes with the
       adapted coefficient probabilities (model runs with the factor 112,
       or with a drop that clears the flag, gave streams that ffmpeg decodes
       to other pixels).
   * - top_seq_inter_io_128
     - A keyframe, a hidden intra-only frame with reset_frame_context 2 that
       refreshes slots 1 and 2, then inter frames that take GOLDEN and LAST
       from slot 1, under 20% backpressure
   * - top_seq_inter_layers_72x40
     - Pattern 0, 2, 1, 2 of inter frames at constant QP with the
       references and refresh flags of each layer, frames after a higher
       layer coded error-resilient. With layer_streams, the streams of
       layers 0 and of layers 0 and 1 are decoded too.
   * - top_seq_inter_abort_64
     - An inter frame that refreshes context 1, aborted in its write phase
       while the next frame is set up on its pending context, with writes
       applied at a B response 50 to 300 cycles late. The next frame must
       load context 1 with the defaults.
   * - top_seq_inter_tiles_512x32
     - A keyframe and an inter frame in two tile columns, so that the
       intra_inter contexts of the blocks at the start of the second tile
       (0 on mi row 0, 2 below it) are coded
   * - top_seq_inter_search_64
     - A keyframe and two inter frames under partition search, so that the
       y modes of rectangular and sub-8x8 blocks are coded by size group,
       and the inter frames code inter blocks on LAST
   * - top_seq_inter_refused_64
     - An inter frame that enables no reference ends in CONFIG_ERROR, and
       the next one, with ALTREF alone, is coded. Then a two-phase pattern
       whose phase 1 enables no reference: two frames are refused in phase
       1, because a refused frame does not advance the phase, and
       LAYER_CTRL.restart takes the next frame back to phase 0.
   * - top_seq_random_1, top_seq_random_2 and top_seq_random_3 (the last two in make
       test-search-long)
     - Twelve-frame sequences drawn by dv/tests/top/top_random_seq.sh from
       seeds 1 to 3: keyframe requests, intra-only frames with random
       refresh flags, error resilience, context refresh, frame-parallel
       mode, frame_ctx_idx and reset_frame_context, partitions and
       qindex, and on about every fourth frame new rate settings (constant
       QP, CBR or capped VBR, bucket sizes, a two-layer pattern), with
       aborts in phases 1 to 3 and CMD.KF_REQ drawn among them. Seed 1 runs
       at 64x64 with the default memory, seed 2 at 64x64 with 20%
       backpressure and read latency up to 60, and seed 3 at 128x128 with
       writes applied at a B response 50 to 300 cycles late.
   * - top_seq_random_inter_6, top_seq_random_inter_10
     - Eight-frame sequences drawn as above with ``+random_inter``, which
       makes two frames in three inter frames with drawn LAST, GOLDEN and
       ALTREF slots and enables, and sets LAST in the layer pattern words.
       Seed 6 runs at 64x64 and seed 10 at 72x40 with 20% backpressure and
       read latency up to 60.
   * - top_inter_pan_slow_64x64
     - A keyframe of 16x16 blocks and three searched inter frames on LAST
       over the clip pan_slow, whose content moves 1.5 and 0.5 pels a
       frame (dv/tests/cases/clips.txt), so the vectors are sub-pel
   * - top_inter_pan_mid_3ref_64x64
     - Three references refreshed in turn over pan_mid (12 and 5 pels a
       frame), with 20% backpressure and read latency up to 60
   * - top_inter_pan_edge_192x64, top_inter_pan_fast_192x64
     - LAST and GOLDEN over pans of 60 and 30 pels and of 70 and 36 pels a
       frame, at and past the window limits, where GOLDEN's narrower window
       removes candidates that LAST keeps (Partition and Mode Decision Unit
       document, section 20.4), and vectors read far outside the frame
   * - top_inter_border_72x40
     - A partial SB with odd mi counts, searched exhaustively, on a pan
       that brings content in across the left and top edges, so the
       reference MV list clamps at every edge
   * - top_inter_occlusion_64x64
     - GOLDEN holds the keyframe and ALTREF the first inter frame while a
       box covers the centre on frames 2 to 4. On the last frame the
       content returns and ALTREF blocks are coded (``model_case_occlusion``
       checks the input). Writes are applied at B, 50 to 300 cycles late.
   * - top_inter_static_128x64
     - The directed case of an all-skip, zero-motion SB: smptebars, which
       does not move, and on the third and last frame SB (0, 0) is one
       skipped 64x64 block of vector zero (``model_case_static``). The
       model test model_inter_static runs a fourth frame.
   * - top_inter_prev_mvs_64x64
     - The previous frame's MV field in an error-resilient frame that
       follows the keyframe, in the frame after it, which takes its
       vectors, and after a hidden intra-only frame (use_prev_mvs 0, 1
       and 0). The first inter frame after a keyframe (use_prev_mvs 1) is
       in every other inter sequence, so the model test
       model_inter_prev_mvs alone runs it here.
   * - top_inter_drop_abort_64x64
     - Searched inter frames around a dropped frame and a frame aborted in
       its write phase. The frames after them must predict from the last
       committed frame and take its MV field as the previous one.
   * - top_inter_mvref3_192x128
     - The design review's case: on the inter frame the 32x32 block at mi
       (8, 16) takes its NEARESTMV from mi (5, 16), three mi rows up,
       because the five list positions before it are intra
       (``model_case_mvref3``)
   * - top_inter_layers_search_64x64, top_inter_layers_search_64x64_slow
       (the latter in make test-search-long)
     - Pattern 0, 2, 1, 2 over three temporal layers on pan_mid, with a
       keyframe of 16x16 blocks and fixed_part 0 on the six inter frames,
       so that their blocks are searched. Layer 0 takes LAST and GOLDEN (the
       keyframe's slot). The streams of layer 0 and of layers 0 and 1 are
       decoded too (layer_streams).
   * - top_inter_roi_search_128x64, top_inter_roi_search_128x64_slow
     - Three rectangles (four segments, deltas of -40 to +50) across SB and
       16x16 edges on a keyframe of 16x16 blocks and three searched inter
       frames on LAST and GOLDEN over pan_slow. The rectangles move on the
       third frame and drop to two on the fourth.
   * - top_inter_stop_search_64x64, top_inter_stop_search_64x64_slow
     - A searched inter frame aborted 1,000 cycles (200 under the slow
       memory) into stage M's walk of its SB (abort=5), then two searched
       inter frames that must predict from the last committed frame and
       take its MV field as the previous one
   * - top_roi_kf_64_q60, top_roi_kf_128_q100, top_roi_kf_128_p3_q100
     - ROI keyframes with two or three rectangles (keys ``roi<r>_x0``,
       ``_y0``, ``_x1``, ``_y1`` and ``_delta``), overlapping and crossing SB
       edges, searched and at fixed 16x16
   * - top_roi_seq_64
     - A ROI keyframe and inter frames whose rectangles move, then ROI off
       and on again with one rectangle
   * - top_roi_limits_72x40
     - Seven rectangles on partial SBs over every fixed size and the
       search, with rectangles past the frame, an empty one and segment
       qindex clamped to 0 and 255
   * - top_seq_roi_random_11, top_seq_roi_random_inter_12
     - Eight-frame random sequences with ``+random_roi``, which draws a
       searched or fixed partition, ROI_CTRL and seven rectangles on every
       frame. Seed 11 is intra at 64x64, and seed 12 mixes inter frames at
       72x40 with 20% backpressure.
   * - top_regs_tlayer0, top_regs_roi0
     - top_regs on the reduced builds, where the layer words (17 to 28) or
       the ROI words (29 to 43) must read as zero
   * - top_kf_64_p1_q40_tlayer0, top_kf_64_p1_q40_roi0
     - top_kf_64_p1_q40 on the reduced builds
   * - top_abort_start, top_abort_mid, top_abort_busy,
       top_abort_busy_slow, top_abort_write (the last four in make
       test-search-long, because top_seq_abort_phases_64 and
       top_seq_abort_busy_128 make the same checks in the same phases)
     - Frame A (128x128, qindex 100) is aborted right after it enters its
       encode phase, 3,000 cycles after its first read, as soon as four
       transactions are outstanding with every response 200 to 900 cycles
       late, or in its write phase, with frame B (qindex 60, kf_req)
       queued. top_abort_busy_slow keeps the slow memory for frame B. A
       must end ABORTED with 0 bytes within 3,000 cycles of the ABORT write
       response, the AXI ports must be idle (nothing outstanding, no valid
       raised) within the same bound and in the cycle the record is pushed,
       and B must end DONE as a keyframe at qindex 60 and match the model
       and the decoder.
   * - top_bus_err_src, top_bus_err_out
     - SLVERR on frame A's luma reads, or on its bitstream writes, with B
       queued. A must end BUS_ERROR with 0 bytes, with FRAME_ERR and
       HALTED. For 5,000 cycles no transaction may start and no record may
       appear, then ERR_CLEAR must let B run and match the model and the
       decoder.

The second test of each searched inter pair above (``_slow``) runs the
same input under 20% backpressure, read latencies of 20 to 120 cycles and
writes applied at the B response 50 to 300 cycles late.

The encode tests run the frames below.

.. list-table::
   :header-rows: 1
   :widths: 30 14 12 10 34

   * - Test
     - Size
     - Partition
     - qindex
     - Clip and memory
   * - top_kf_64_p1_q40
     - 64x64
     - 64x64
     - 40
     - testsrc2
   * - top_kf_64_p5_q180
     - 64x64
     - 4x4
     - 180
     - noise
   * - top_kf_128_p2_q100
     - 128x128
     - 32x32
     - 100
     - mandelbrot, 20% backpressure, writes applied at B, B latency 50 to
       300
   * - top_kf_128_p3_q40
     - 128x128
     - 16x16
     - 40
     - smptebars, 20% backpressure, read latency up to 60
   * - top_kf_128_p4_q180
     - 128x128
     - 8x8
     - 180
     - testsrc2
   * - top_kf_128_p5_q100
     - 128x128
     - 4x4
     - 100
     - mandelbrot
   * - top_kf_642_p3_q100
     - 642x358
     - 16x16
     - 100
     - mandelbrot
   * - top_kf_642_p2_q180
     - 642x358
     - 32x32
     - 180
     - testsrc2, 10% backpressure, read latency up to 40
   * - top_kf_642_tiles_p4_q40
     - 642x358, two tile columns
     - 8x8
     - 40
     - smptebars

4. Limits
=========

The following are not covered by the top-level tests yet.

* The rule for a PUSH in the cycle of a frame start on a full queue cannot
  be aimed from the register port, because a STAT_POP and the following
  PUSH act at least two cycles apart and the start follows the pop sooner.
  The test checks that the queue never loses or repeats a descriptor across
  that window.
* Frames below 60 SBs are not held to the throughput limits, so a slow
  partition mode at 64x64 or 128x128 shows only in the printed figures.
* The SB interval is taken from source reads, which run up to two SBs ahead
  of mode decision, so it shows the pipeline's steady rate rather than the
  time of one SB in one stage.
* Stage E has no per-SB event at the ports and no bound monitor, so its
  time on an SB shows only through the fetch and MV field intervals of the
  stages around it. Only the walk is a figure of one stage alone.
* base_qindex 0 is tested as a CONFIG_ERROR, as the descriptor checks of
  the interface specification (section 8.4) require.
* The inter tests at 64x64 took 60 to 263 s each in the simulator, the
  occlusion test with writes applied late the longest.
* The searched inter tests of the layer pattern, ROI and stop took 187 to
  582 s each in the simulator on the shared build machine, the ROI test
  under the default memory the longest.
* The window rule removes candidates only where a frame has more strips
  than a window reaches. The CI tests reach it through GOLDEN at 192x64,
  and LAST's wider window only in the longer runs.
* An inter frame whose LAST, GOLDEN or ALTREF slot holds no buffer of its
  size cannot be reached, because the first frame and every change of size
  are keyframes, which refresh all slots. top_seq_inter_refused_64 tests
  the other half of the rule, a frame that enables no reference.
* A hidden frame that refreshes no slot is compared with the model only,
  because the check stream cannot show it.
* A gap in W beats that run ahead of their AW is not seen by the write data
  check, because beats count as owed only from the AW handshake.
* top_reset resets the block while reads are outstanding and before its
  first write burst, so a reset with write beats owed is taken only by the
  memory engine's unit test (mem_reset).
* The record fields of a frame aborted in its encode phase other than tag,
  outcome and bytes depend on how far the frame got, so they are not
  compared.

5. Longer runs
==============

``make test-search-long`` (outside CI) also runs the inter sequences below
with ``+throughput``. Each is ten frames with the production SEARCH_CTRL,
a searched keyframe and nine inter frames on LAST and GOLDEN. The runs at
640x360 and 1280x720 have not been made, so the cycles per SB of inter
frames are not measured. Of the other two only
top_inter_mvref3_prune_192x128 was run, under the descriptor list it now
has, and passed.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Input
   * - top_inter_long_640x360_pan_mid, top_inter_long_640x360_pan_mandel
     - 640x360, pan_mid and pan_mandel (inter_long_640x360.cfg)
   * - top_inter_long_1280x720_pan_slow, top_inter_long_1280x720_pan_edge
     - 1280x720, pan_slow and pan_edge (inter_long_1280x720.cfg)
   * - top_inter_mvref3_prune_192x128
     - The design review's case on a second inter frame, searched with
       pruning and no guard, so that it does not depend on the guard's
       units (``model_case_mvref3_prune``). It took 465 s in the simulator.
   * - top_inter_tiles_512x32
     - Two tile columns, a keyframe of 16x16 blocks and two searched inter
       frames on LAST and GOLDEN over pan_mid

5.1 Ten-frame inter runs
------------------------

``make test-inter-long`` (outside CI) runs ten-frame sequences at 640x360
(60 SBs) and 1280x720 (240 SBs) at qindex 40, 100 and 180, the 640x360
runs first, two at a time by default (``LONG_JOBS``). Each takes the
production SEARCH_CTRL, a searched keyframe and nine searched inter
frames, with ``+throughput`` and ``+stage_limits`` (section 2.5) and the
walk monitor bound, so a run fails on a mean above 9,000 cycles per SB or
on any stage figure above 12,000 cycles, besides every check of a
sequence. The four inter_long tests of ``make test-search-long`` run
older descriptor lists at qindex 100 without the stage limits. The runs
take the inputs below.

.. list-table:: Inputs of make test-inter-long
   :header-rows: 1
   :widths: 34 66

   * - Clips
     - Descriptor list
   * - pan_slow, pan_mid, pan_edge and pan_fast (testsrc2), pan_mandel,
       pan_mandel_mid and pan_mandel_fast (mandelbrot)
     - inter_long_pan_<size>_q<qindex>.cfg: LAST and GOLDEN, GOLDEN
       holding the keyframe until frame 5 refreshes it. The pans move from
       1.5 to 70 pels a frame, and pan_edge, pan_fast and pan_mandel_fast
       reach or pass the windows' 64 columns and 32 rows.
   * - occlusion
     - inter_long_occl_<size>_q<qindex>.cfg: all three references. GOLDEN
       keeps the keyframe, ALTREF takes frame 1 and LAST follows every
       frame, while a box covers the centre on frames 2 to 4.

The runs made so far are given in the following table, with the figures
that the testbench printed. The walk, fetch and MV field figures are the
largest over the run's frames. Every run listed equalled the model's
stream, recon and MV fields and decoded in ffmpeg to the recon, and every
one failed both throughput checks. The other runs of the target have not
been made.

.. list-table:: Results of make test-inter-long
   :header-rows: 1
   :widths: 34 11 13 14 14 14

   * - Test
     - Cycles per SB
     - Inter frame per SB
     - Walk mean, max
     - Fetch interval
     - MV field interval
   * - top_inter_long_640x360_pan_mid_q100
     - 21,796
     - 20,138 to 25,254
     - 24,936, 45,156
     - 49,337
     - 45,182
   * - top_inter_long_640x360_occlusion_q100
     - 23,525
     - 22,462 to 26,443
     - 26,082, 42,909
     - 43,648
     - 42,935
   * - top_inter_long_640x360_pan_mandel_fast_q40
     - 27,759
     - 27,893 to 30,986
     - 30,664, 43,242
     - 43,261
     - 43,268

The searched keyframes took 10,811 cycles per SB (pan_mid), 11,953
(occlusion) and 15,158 (pan_mandel_fast), with walks of 10,678, 11,806
and 15,026 on average and 22,523, 21,880 and 18,850 at most. In the occlusion run GOLDEN and ALTREF blocks were coded
on every inter frame after the first, and ALTREF blocks most on frames 5
and 6, after the box was removed. Stage M's walk accounts for nearly all
of every frame's time, and the fetch and MV field intervals follow the
longest walks.

Two more runs were stopped before their end, so they have no verdict and
no comparison with the model. top_inter_long_640x360_pan_fast_q180 was
stopped after eight of its ten frames: the keyframe took 11,349 cycles per
SB (walks of 11,216 on average, 20,735 at most), and the seven inter frames
21,855 to 25,417 cycles per SB, with walks of up to 40,349 cycles, fetch
intervals of up to 42,712 and MV field intervals of up to 40,375.
top_inter_long_1280x720_pan_mid_q100 was stopped after its keyframe, which
took 6,735 cycles per SB over 240 SBs, with walks of 6,470 on average and
23,672 at most, and fetch and MV field intervals of up to 23,698.

6. Planned cases
================

The cases below belong to features that are not built yet. Their rules are
in the interface specification or the microarchitecture document, and each
becomes a top-level test when its feature lands.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Planned case
   * - Budget guard
     - One input encoded under three memory timings (no stall, random
       backpressure, writes applied at B with long latency) with the guard
       active must give the same stream.
   * - Inter blocks
     - A 32x32 block at mi (8,16) whose NEARESTMV comes from mi row offset
       -3.

7. Mutant table
===============

7.1 Kill runs
-------------

The mutant table (``dv/mutants/table.tsv``) holds deliberate test bugs. Each
row is a one-line fault that ``make mutants`` applies to a copy of the RTL
under ``build/mutants``, never to the product, before it runs the row's
tests on that copy. A row is killed when one of them fails by an assertion,
a check or the testbench's cycle watchdog. A build error or a wall-clock
time-out is no kill. A row that survives needs a new test or a proof of
equivalence. At most two rows are waived, each with its reason in
``dv/mutants/waived.txt``, and the others stay in
``dv/mutants/open_survivors.txt`` with their reasons until one of the two is
done. Rows leave the table only when their line is gone.

The test column of a row names the shortest test seen to kill it, first,
and the run stops at the first test that kills. ``run.py`` reads the
commands of every test from one call of make and runs them itself, because
each call of make spends about 13 s of processor time reading the
makefiles. Proved rows are not run again, and waived rows are reported
without a run. The time of every test run is written to
``build/mutants/times.tsv``.

The last run of the whole target alone (``make -j4 mutants`` on a clean
clone, under ``/usr/bin/time -v``) took
24.5 minutes of processor time (1,421 s user, 53 s system) and 12 min 12 s
of wall time beside other jobs, for 65 rows: 47 killed, 15 proved
equivalent, 2 waived and 1 open (M24). The following table gives the parts
of an earlier run of 59 rows, measured with ``time nice make mutants
JOBS=4``, which took 19 min 19 s of wall time beside the jobs of other
users.

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Part
     - Processor time
   * - Whole target (1,161 s user, 103 s system)
     - 21.1 min
   * - Tests of the 45 rows that were run (``build/mutants/times.tsv``)
     - 15.0 min
   * - Proofs, the control run, the reading of the makefiles and the copies
     - 6.1 min

The longest tests of the run were ``md_search_72x40`` (M24, M51 and M52,
about 60 s each), ``tq_reset`` (M09) and ``tq_stop`` (M29). The second
control run of section 7.2 was added after this run and took 9 s alone.
``make mutant-proofs`` alone, with both control runs, took 5.1 min of
processor time and 4 min 41 s of wall time (``time nice make
mutant-proofs``).

7.2 Proofs of equivalence
-------------------------

A row whose fault cannot change what its module does is proved equivalent
rather than killed. ``make mutant-proofs`` runs ``dv/mutants/prove.py``,
which applies the row's fault with the same replacement as the kill runs to
a copy of the file under ``build/mutant-proofs``, then runs the row's .sby
file from ``dv/mutants/proofs/<row>``. ``make mutants`` runs the proofs
first and does not run the tests of a proved row again, and it reports the
row as proved equivalent.

Each proof is a miter of the product module, the smallest that contains the
line, and its mutated copy, driven by the same free inputs. Both copies
start from the state after one reset cycle, and reset can be asserted again
in any later cycle. The following rules apply to every proof:

* Registers without reset start at zero in both copies, and x constants are
  tied to zero in both copies.
* Memories are mapped to registers.
* The assertion requires every output and every register other than the
  mutated one to be equal in every cycle. This is stronger than equivalence
  at the ports, and it lets abc pdr or one step of k-induction close the
  proof, because the matched registers need no lemma of their own.
* A register whose reset value differs is compared through a live view, a
  wire of a checker bound into both copies that equals the register while
  its value can be read and zero otherwise (the flush count while a flush
  runs, for example). The view of each row is given in its ``bind.sv`` file.
* Where the view alone is not inductive, the bound checker asserts an
  invariant of each copy (for example that an idle inter decision sums no
  beat), and the prover proves it together with the miter.
* An address port that its consumer ignores while the port's enable is low
  is compared through a wrapper that zeroes the address in that case. The
  wrapper is the same for both copies, so such a proof shows that the
  consumer reads the same data, not that the ports are equal. M49 compares
  the winner of the ranking tier only in the cycle of done, where the block
  engine (wv_md_blk) takes it.

Four proofs restrict the inputs to the use that the rest of the design
makes of the unit, and each restriction is asserted by a checker that the
tests run:

* M47, M49 and M64 assume that the unit's start (the pipe start of
  wv_md_seg, a ranking of wv_md_tier and a block of wv_md_inter) never comes
  within eight cycles of reset, and for wv_md_tier within eight cycles of a
  clear. ``wv_start_settle_chk`` asserts this in every top-level test
  (``dv/sva/top_sva.f``). The External Interface specification, section
  3.1, starts a frame only from a descriptor in the queue, which a register
  write must fill, and resolves it 15 cycles before the pipeline runs. In
  ``top_search_18x34_q60`` the first pipe start came 1,024 cycles and the
  first ranking 3,760 cycles after reset.
* M32 assumes that rate control receives no byte report, commit or drop
  before the first transfer after reset, because the same section decides a
  frame's outcome in its write phase. ``wv_rc_chk`` asserts this in the
  rate-control, control and top-level tests.
* M47 compares the lambda outputs of wv_md_seg only once the first table
  entry has been rewritten by a run, and ready_o from the third cycle after
  reset. The sequencer (wv_md_seq) reads ready only after a pipe start, and
  the block engine reads the lambdas only in an SB walk, which starts after
  ready and therefore after the run.

A counterexample, an undecided run, an error or a run over its limit fails
the target. The limit is processor time, summed over the prover's processes,
so that a loaded or small machine slows a proof without failing it. It is
three times the row's run time in the table below, which bounds the
processor time of that run because the prover works on one thread, and at
least 60 s (M32: 243 s). A run that has used less than its limit after
1,800 s of wall time also fails. The former limit of 180 s of wall time
failed M32 in a CI run on a loaded machine, where the same proof took 81 s
alone. Run alone again, M32 took 70 s of wall time and 60 s of processor
time, 53 s of it in the induction step of bitwuzla, and M18 6 s of processor
time against its limit of 60 s. With yices or boolector in place of bitwuzla,
the same step of M32 had not finished after 160 s, so the engine stays. The target also runs rows M33 and M59, which the tests
kill, under the proofs of M38 and M64 (same modules), and passes only if
both runs end in a counterexample, to show that the proofs can fail. The
second control runs under the live views, invariants and assumption of
M64. Row M16 under the proof of M18 ends undecided rather than in a
counterexample, so it is not a control. The 64-lane first tier of
the prediction engine made the proofs of M63 and M64 slower, and their
former limits (114 s and 108 s) stopped them in a CI rehearsal. Run again on
the loaded build machine, they proved in 200 s and 270 s, which are now
their recorded times. The proved rows are listed
in ``dv/mutants/proofs.tsv``, and the following table gives them with the
run times of ``make mutant-proofs`` within the run of 7.1.

.. list-table::
   :header-rows: 1
   :widths: 8 24 16 10 10 32

   * - Row
     - Module
     - Engine
     - Depth
     - Run time
     - Fault and view
   * - M37
     - wv_bsw_chdr (address wrapper)
     - abc pdr
     - unbounded
     - 11 s
     - fetch_addr_q reset to all ones
   * - M38
     - wv_bsw_chdr
     - abc pdr
     - unbounded
     - 19 s
     - skip_group_q reset to one
   * - M23
     - wv_tok_walk
     - smtbmc bitwuzla
     - k = 1
     - 53 s
     - scan_rc default of all ones
   * - M03
     - wv_bool_enc
     - smtbmc bitwuzla
     - k = 1
     - 25 s
     - flush count, live while a flush runs
   * - M18
     - wv_mem_src_fetch
     - smtbmc bitwuzla
     - k = 1
     - 8 s
     - SB row, live while rows are generated
   * - M21
     - wv_tok_walk (address wrapper)
     - smtbmc bitwuzla
     - k = 1
     - 51 s
     - item address, live while the walk reads items
   * - M25
     - wv_fctl
     - smtbmc bitwuzla
     - k = 1
     - 68 s
     - settle count, live while the stop waits
   * - M32
     - wv_rc
     - smtbmc bitwuzla
     - k = 1
     - 81 s
     - write-phase grant, live after the first transfer, with the charge and the bucket overflow
   * - M47
     - wv_md_seg
     - smtbmc bitwuzla
     - k = 1
     - 37 s
     - lambda table, live once rebuilt after reset
   * - M49
     - wv_md_tier (winner wrapper)
     - smtbmc bitwuzla
     - k = 1
     - 10 s
     - return flags set by a clear, ranking state live once a ranking starts
   * - M63
     - wv_md_inter
     - smtbmc bitwuzla
     - k = 1
     - 200 s
     - candidate SAD, live once a block starts
   * - M64
     - wv_md_inter
     - smtbmc bitwuzla
     - k = 1
     - 270 s
     - beat flag, with the sums and the SAD live once reset has settled

7.3 Rows not settled
--------------------

The rows below are neither killed nor proved. The following table gives
what was run for each row and what it showed.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Row
     - Status
     - Finding
   * - M01
     - waived
     - See ``waived.txt``. The fault changes the configuration port of
       wv_fctl, and the model has no value for the rectangles of a frame
       without segmentation.
   * - M24
     - proof not run
     - The fault adds a fifth luma RAM to each bank of wv_md_obank, whose
       read data drives nothing. The proof frontend refuses the fifth
       group's index into a four-entry array as an error. With that error
       lowered to a warning, reading and optimizing the two copies did not
       finish within 300 s, and the equivalence run gave no result before
       it was stopped. With the RAM wrapper as a black box, reading and
       preparing the product's wv_md_obank alone took over 300 s, longer
       than the 180 s that then limited every proof.
   * - M43
     - waived
     - See ``waived.txt``. The fault shifts the port schedule of wv_me by
       one cycle, which no cycle-by-cycle miter can accept.

8. Coverage
===========

Line and branch coverage is measured in Verilator, because the simulator
counts neither. Every Verilator build of the project is made with line and
user coverage into build/vl/bin, one build per file list and top, so
``make test-verilator`` and ``make coverage`` share their builds, and every
Verilator run leaves its data file beside its result (build/vl/TEST.dat).
The design's C++ is compiled at -Og, and the files that hold the
testbench's coroutines at -O0. Verilator turns the initial block of
tb_top, with every task it calls, into one coroutine of about 150,000 lines
of C++. With every fast file at -O1 the build of tb_top took 31 minutes of
processor time, about 16 of them in the group of files that held this
coroutine and under 9 in the other group. dv/coverage/vl_make.sh therefore
moves every file that holds a coroutine into the slow files, which are
compiled at -O0. With the design at -Og the build took 915 s, against
1,515 s at -O1 and 883 s with everything at -O0, and the runs took about
the time they took at -O1 (section 8.3). A build is redone when a file
that Verilator read for it changes.

``make coverage`` runs the top-level tests of the table below in Verilator,
merges the data of the passing runs with verilator_coverage, writes
annotated sources to build/cov/annotated and the figures per folder of rtl/
to build/cov/report.txt. CI runs it. The top holds every file of
rtl/wv_venc.f, so the one build of tb_top serves the whole design.
``make coverage COV_TESTS="..."`` measures another set of tests, and
``make coverage-report`` merges and reports the runs present without
running anything.

The following table lists the runs of ``make coverage``.

.. list-table:: Runs of make coverage
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Reaches
   * - top_regs, top_queue
     - Registers, queue and flush
   * - top_kf_64_p1_q40, top_kf_64_p5_q180
     - Fixed 64x64 and 4x4 blocks
   * - top_search_72x40_q180
     - Partition search on partial SBs
   * - top_inter_pan_mid_3ref_64x64
     - Inter frames over three references
   * - top_seq_vbr_layers_64
     - Capped VBR over three layers
   * - top_bus_err_src
     - A bus error halt and the frames behind it

The runs were chosen from the data files of the 17 runs of the CI
rehearsal (section 9), made with the unoptimized build and reported by
dv/coverage/report.py. On that data these eight runs reached 96.5% of the
lines and 93.6% of the branches, against 97.4% and 94.7% for all 17, in
3,029 of the 7,357 seconds of processor time of the 17. The following table
gives what each run left out would have added to the eight, with its
processor time in that rehearsal.

.. list-table:: Runs left out of make coverage
   :header-rows: 1
   :widths: 40 20 20 20

   * - Test
     - Lines added
     - Branches added
     - Processor time (s)
   * - top_config_err
     - 0
     - 0
     - 189
   * - top_reset
     - 2
     - 1
     - 395
   * - top_kf_128_p2_q100
     - 5
     - 4
     - 455
   * - top_kf_128_p3_q40
     - 3
     - 2
     - 295
   * - top_kf_128_p4_q180
     - 8
     - 4
     - 290
   * - top_search_guard_136x80_q100
     - 18
     - 7
     - 262
   * - top_search_tiles_512x64_q100
     - 33
     - 16
     - 754
   * - top_roi_limits_72x40
     - 60
     - 33
     - 769
   * - top_seq_abort_phases_64
     - 14
     - 13
     - 911

Every run left out still runs in ``make test``, and
``make coverage COV_TESTS="..."`` measures any set of runs.

8.1 Counting
------------

Only points in rtl/ files are counted. A module that is instantiated more
than once, or built by several testbenches, counts once, and a point is hit
when any instance or run reached it. The two kinds of point are counted as
follows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Kind
     - Counted as
   * - Line
     - A source line inside a block that Verilator instruments. The line is
       hit when every point on it was reached.
   * - Branch
     - One arm of a decision: the ``if``, ``else if`` and ``else`` arms (an
       ``if`` without ``else`` has an implicit else arm), every case item
       and default, and both results of a conditional operator.

The cover properties of the bound checkers in dv/sva are read from the same
data. The test plan has no other cover points, and each of them must be hit
at least once.

The target fails when any of the following holds:

* a testbench does not build, a test fails, times out or leaves no data
  file, or the merge fails,
* a report section is missing, which is the case when no line or branch
  of rtl/ was measured,
* a folder of rtl/ has no coverage points, which is the case when none of
  its testbenches was built,
* lines or branches of rtl/ total under 90%,
* a cover property was never hit,
* an exclusion removes nothing, which shows that its lines have moved.

A test named in dv/known_failing.txt is reported with its result, its data
is not merged, and it does not fail the target. The entry
``coverage_figure`` in that file turns a total under 90% into a known issue
that is printed but does not fail the target. It stands there only while
the shortfall is listed in the known issues.

8.2 Exclusions
--------------

Code that no input can reach by design is listed in
dv/coverage/exclusions.txt, one entry a line with the file, the lines and
the reason. A point is removed when all of its lines fall inside an entry.
Nothing is excluded for being hard to reach in a test. The entries are
listed below, with the lines and branch arms that each removed in the last
partial run of the unit testbenches (section 8.3).

.. list-table:: Exclusions
   :header-rows: 1
   :widths: 30 10 10 50

   * - File and lines
     - Lines
     - Arms
     - Reason
   * - rtl/prob/wv_prob_default_rom.sv, 147
     - 1
     - 1
     - Default of a unique case on the 7-bit address that lists all 128 words.
   * - rtl/bsw/wv_bsw_sym_exp.sv, 761
     - 1
     - 1
     - Default of the probability source case. tree_src_q is loaded only with the six members of tree_src_e.
   * - rtl/ctrl/wv_fctl.sv, 372-373
     - 2
     - 1
     - Default of the encode state case. enc_state_q is reset and loaded only with members of enc_state_e.
   * - rtl/ctrl/wv_fctl.sv, 519-520
     - 2
     - 1
     - Default of the write state case. wr_state_q is reset and loaded only with members of wr_state_e.
   * - rtl/ctrl/wv_fctl.sv, 588-589
     - 2
     - 1
     - Default of the stop state case, whose four members fill the 2-bit stop_state_q.

8.3 Results
-----------

The figures below come from the eight runs of section 8 in the build of
``make coverage``, each passing, in the CI rehearsal of section 9, and were
reported by ``make coverage-report`` over their merged data. The transform
folder is the lowest, because the 8x8 and inter paths of the short
reconstruction loop are placed in mode decision but not yet issued to.

.. list-table:: Line and branch coverage of rtl/ (make coverage)
   :header-rows: 1
   :widths: 16 42 42

   * - Folder
     - Lines hit
     - Branches hit
   * - bsw
     - 1,480 of 1,533 (96.5%)
     - 647 of 687 (94.2%)
   * - common
     - 92 of 92 (100.0%)
     - 58 of 58 (100.0%)
   * - ctrl
     - 530 of 558 (95.0%)
     - 280 of 303 (92.4%)
   * - ie
     - 935 of 938 (99.7%)
     - 419 of 421 (99.5%)
   * - lf
     - 676 of 712 (94.9%)
     - 321 of 347 (92.5%)
   * - md
     - 3,287 of 3,417 (96.2%)
     - 1,432 of 1,526 (93.8%)
   * - me
     - 1,605 of 1,694 (94.7%)
     - 658 of 752 (87.5%)
   * - mem
     - 416 of 418 (99.5%)
     - 198 of 199 (99.5%)
   * - prob
     - 1,080 of 1,097 (98.5%)
     - 524 of 532 (98.5%)
   * - rc
     - 543 of 590 (92.0%)
     - 255 of 283 (90.1%)
   * - tok
     - 502 of 516 (97.3%)
     - 227 of 233 (97.4%)
   * - tq
     - 2,206 of 2,575 (85.7%)
     - 599 of 754 (79.4%)
   * - total
     - 13,352 of 14,140 (94.4%)
     - 5,618 of 6,095 (92.2%)

The top folder holds instances and continuous assignments only, which give
Verilator no line points, so it has no row. Eleven of the 13 cover points
were hit. The two that no run reaches, the boolean coder's carry through a
run of two 0xFF bytes and a fixed-partition top-left block of an inner SB
with a mode that reads the corner above, are listed in dv/known_failing.txt
as ``cover:FILE:LINE``, so the target reports them without failing. The
two macro models have logic but no points, because the top does not
instantiate them, and the report lists them.

The processor time of lint and coverage was measured with GNU time (user
plus system) on the shared eight-core build machine, whose load average
stood between 14 and 35 during these runs. Under that load the unoptimized
run of top_search_72x40_q180 took 393 s against 211 s in the CI rehearsal,
so the figures measured here are likely high. The following table gives
the figures before and after the changes of this section and the table form
of the rate unit's extra-bit cost (``cat_cost`` in wv_tq_rate_pkg, checked
against the former sum over every input by ``tq_rate_cost`` in
``make test``).

.. list-table:: Processor time of lint and coverage
   :header-rows: 1
   :widths: 40 30 30

   * - Part
     - Before
     - After
   * - Verilator lint of the default build
     - 129 s
     - 117 s
   * - slang lint of the default build
     - 2 s
     - 2 s
   * - Verilator build of tb_top
     - 903 s at -O0 (CI rehearsal)
     - 915 s (1,515 s at -O1, 883 s at -O0)
   * - Coverage runs
     - 7,357 s, 17 runs at -O0 (CI rehearsal)
     - 1,144 s, eight runs at -Og (1,127 s at -O1)
   * - ``make lint-default``, ``lint-tlayer0`` and ``lint-roi0``
     - not measured
     - 99 s, 91 s and 91 s
   * - Lint of three builds and coverage in all
     - about 144 minutes
     - about 39 minutes

The Verilator lint figures come from the command of ``make lint-default``
with ``--stats -Mdir DIR`` added, run under ``/usr/bin/time -f '%e %U %S'``
once before and once after the rate change. The three lint targets were
each run once after it under the same GNU time. The lint of TLAYER_EN=0 and
ROI_EN=0 was not measured before the change, and the total before counts
each as equal to the default build's. In the statistics of the default
build the table form took the DFG synthesis stage from 30 s to 8 s and the
peak memory from 1,532 MB to 1,227 MB. After it no stage took more than
about 10 s of the lint's 142 s of wall time, so no other unrolling stands
out, although the statistics do not name the module behind each stage.

The build figure is the file build/vl/bin/tb_top__tb_top.time that the
build rule writes. The 883 s were measured with the rate change alone, and
the 1,515 s with the build at -O1 before it moved to -Og.
The run figures are the build/vl/TEST.time files of the runs, which
``make coverage`` totals on its processor time line. The CI rehearsal of
section 9 measured the build at 20 minutes and the eight runs at 17 minutes
after later RTL changes.

8.4 Limits
----------

* Code in a generate branch that no build elaborates has no points and is
  not counted. The reduced builds (TLAYER_EN=0 and ROI_EN=0) elaborate
  their own branches only in their own testbenches, which ``make coverage``
  does not run.
* Toggle and expression coverage are not measured.
* verilator_coverage's own total in build/cov/merge.log counts the
  testbenches and checkers too, so it differs from the report.
* An exclusion names line numbers, so it must follow an edit of its file.

9. Continuous integration
=========================

CI runs ``.ci/run`` on a clean clone. It installs ffmpeg, make, g++,
python3 and GNU time, prints the tool versions and runs the test command of
the README, ``make -j6 lint test elab coverage formal mutants``, whose six
targets run side by side. The run ends with the line ``N passed, N failed``
of ``make test``.

The following table gives what each target runs.

.. list-table:: Targets of the CI run
   :header-rows: 1
   :widths: 16 24 60

   * - Target
     - Tool
     - Runs
   * - lint
     - Verilator, slang
     - The default build, TLAYER_EN=0 and ROI_EN=0
   * - test
     - Simulator, g++, ffmpeg
     - Every unit, model and top-level test of the makefiles but those of
       ``make test-search-long``, with the reduced builds in
       top_regs_tlayer0, top_regs_roi0, top_kf_64_p1_q40_tlayer0 and
       top_kf_64_p1_q40_roi0
   * - elab
     - Synthesis lint
     - The three builds
   * - coverage
     - Verilator
     - The top-level runs of section 8
   * - formal
     - SymbiYosys
     - The proofs of the Formal Proofs document
   * - mutants
     - Simulator, SymbiYosys
     - The mutant table after its proofs of equivalence (section 7)

Longer runs stay outside CI in ``make test-search-long``: the searched
keyframes at 640x360 and 1280x720, the 642x358 runs other than
top_kf_642_tiles_p4_q40, the inter runs of section 5, two random sequences,
four of the five abort tests, top_search_128_q100,
top_inter_layers_search_64x64_slow, the search unit runs at 642x358, 640x360 and
1280x720 with three single-setting variants at 72x40, three MV list unit
runs and the mode decision unit frames at 640x360. ``make test-verilator``
runs every test of ``make test`` in Verilator and is not part of CI.

Every result of ``make test`` carries the wall time and the processor time
(user and system) of its test, and the summary totals the processor time.

The run was shortened in the following ways. The simulator runs each test
on one thread and without its own consistency checks (Tools of the
project, section 3). Coverage and the Verilator tests share their builds.
Four abort tests and the five mode decision unit frames at 640x360 moved
to ``make test-search-long``, each with the test that checks the same in
full named beside it. A make call now takes each checksum of a C source
list once, which brought the parse of the makefiles from 5.4 s to 0.4 s of
processor time, and the mutant runs make one call for each test of each
row.

The CI run must stay under 150 minutes of processor time, and aims at 30
minutes of wall time on eight cores. It meets neither. A rehearsal of
``.ci/run`` on a clean clone (``CI=true HOME=$(mktemp -d) /usr/bin/time -v
bash .ci/run``) passed every target, with no other job on the build
machine. 297 tests passed and none failed, the three lints and
elaborations were clean, the 14 proof runs
passed, coverage passed with the two cover points of section 8.3 reported
as known issues, and the mutant table gave 47 killed, 15 proved
equivalent, 2 waived and 1 open. The following table gives the processor
time of the parts that the run reports, and the remainder.

.. list-table:: Parts of the CI rehearsal
   :header-rows: 1
   :widths: 50 50

   * - Part
     - Processor time
   * - Tests of make test (297), with the shared builds of the C models
     - 105 minutes
   * - Proofs (make formal)
     - 327 s
   * - Tests of the mutant table
     - 3.8 minutes
   * - Lint, elaboration, the Verilator build and eight runs of make
       coverage, and the mutant proofs
     - 44 minutes
   * - Whole run, by GNU time
     - 158 minutes, in 23 minutes of wall time

A two-core machine would need at least 79 minutes for the run. An earlier
rehearsal beside other jobs measured 184 minutes for the tests, so the load
of other jobs adds much to the processor time. The top-level frame
sequences of 64x64 take 90 to 220 s each, because every frame costs about
50,000 cycles even with one SB.

10. Processor time of make test
===============================

The CI run may take 150 minutes of processor time in all. The per-test record of the rehearsal in section 9 sums to
206 minutes for 291 tests: 161 minutes for the 71 top-level tests, 42 for
the 145 unit tests and the model's two DPI tests, and 4 for the 73 model
scripts. Every check of every test was kept.

10.1 Changes
------------

The following table gives the changes made to bring the figure down.

.. list-table:: Changes to the processor time of make test
   :header-rows: 1
   :widths: 40 60

   * - Change
     - Effect
   * - One build thread a test (Tools of the project, section 3)
     - The build of tb_top took 9.2 s instead of 14.6 s (top_regs, the
       mean of four runs each)
   * - Each C model is compiled once and loaded as a shared library, one
       library for each set of C sources (DPI_DIR of the Makefile)
     - ctrl_regs took 0.7 s instead of 27 s. The 147 unit and DPI tests
       took 17.6 minutes instead of 41.7. All 17 libraries took
       71 s to build, which make test prints and adds to its total.
   * - top_search_128_q100 moved to make test-search-long
     - 156 s. top_roi_kf_128_q100 codes the same frame with the same
       clip, qindex and search settings, and two rectangles.
   * - top_inter_layers_search_64x64_slow moved to make
       test-search-long
     - 268 s. top_inter_layers_search_64x64 runs the same descriptors and
       clip, and the ROI and stop pairs of searched inter frames run
       under the same slow memory.
   * - top_inter_prev_mvs_64x64 without the inter frame that follows the
       keyframe (inter_prev_mvs_er_64x64.cfg)
     - Five frames instead of six
   * - top_seq_inter_ctx_64 without its second error-resilient frame
       (seq_inter_ctx_er1_64.cfg)
     - Eleven frames instead of twelve
   * - top_inter_static_128x64 without its fourth frame
       (inter_static_3_128x64.cfg)
     - Three frames instead of four

The shortened tests read new descriptor lists, because the model tests of
dv/model/model.mk read the full ones.

10.2 Measured figures
---------------------

After the changes, all 147 unit and DPI tests, all 69 top-level tests and
73 of the 73 model scripts were run two at a time with ``make -k -j2
build/test/<test>.result ...`` on the shared eight-core machine, under a
load average of 5 to 36. All of them passed. The following table gives the
30 tests that were heaviest in the rehearsal, with their processor time
then and after the changes.

.. list-table:: Processor time of the heaviest tests
   :header-rows: 1
   :widths: 50 25 25

   * - Test
     - Rehearsal
     - After the changes
   * - top_inter_prev_mvs_64x64
     - 343 s
     - 138 s
   * - top_kf_642_tiles_p4_q40
     - 335 s
     - 197 s
   * - top_inter_mvref3_192x128
     - 320 s
     - 217 s
   * - top_inter_occlusion_64x64
     - 300 s
     - 173 s
   * - top_seq_inter_ctx_64
     - 268 s
     - 168 s
   * - top_roi_limits_72x40
     - 257 s
     - 141 s
   * - top_seq_cbr_64
     - 233 s
     - 148 s
   * - top_inter_static_128x64
     - 231 s
     - 156 s
   * - top_seq_inter_io_128
     - 227 s
     - 152 s
   * - top_inter_border_72x40
     - 225 s
     - 174 s
   * - top_seq_inter_drop_ctx_64
     - 224 s
     - 101 s
   * - top_seq_inter_layers_72x40
     - 224 s
     - 149 s
   * - top_seq_vbr_layers_64
     - 215 s
     - 132 s
   * - top_roi_seq_64
     - 213 s
     - 159 s
   * - top_inter_layers_search_64x64
     - 208 s
     - 202 s
   * - top_search_128_lat_slow
     - 206 s
     - 123 s
   * - top_search_tiles_512x64_q100
     - 187 s
     - 142 s
   * - top_seq_ctx_64
     - 184 s
     - 121 s
   * - top_seq_io_among_kf_64
     - 178 s
     - 124 s
   * - top_seq_random_inter_6
     - 177 s
     - 112 s
   * - top_seq_random_inter_10
     - 167 s
     - 101 s
   * - top_inter_pan_edge_192x64
     - 165 s
     - 121 s
   * - top_roi_tiles_512x64
     - 155 s
     - 124 s
   * - top_seq_inter_tiles_512x32
     - 153 s
     - 90 s
   * - top_seq_random_1
     - 143 s
     - 116 s
   * - top_seq_drop_ctx_64
     - 141 s
     - 104 s
   * - top_seq_inter_search_64
     - 137 s
     - 149 s
   * - top_inter_drop_abort_64x64
     - 137 s
     - 147 s
   * - top_inter_pan_mid_3ref_64x64
     - 133 s
     - 109 s
   * - top_search_guard_136x80_q100
     - 130 s
     - 71 s

Processor time under such a load moves by tens of percent from run to run.
top_inter_occlusion_64x64, unchanged but for its build, took 173 s against
300 s in the rehearsal. The first runs of top_inter_prev_mvs_64x64 and
top_kf_642_tiles_p4_q40 were held stopped (SIGSTOP) for ten minutes while
the unit tests ran, and then took 408 s and 885 s, against 343 s and 335 s
in the rehearsal, so those runs are not counted. Run again without a stop,
they took 138 s (top_inter_prev_mvs_64x64) and 197 s
(top_kf_642_tiles_p4_q40).

10.3 Estimate
-------------

After the changes, all 289 tests of make test were run as above and took
143.9 minutes of processor time in all. Every test of make test passed in
these runs, and the libraries took 1.2 minutes, so make test is estimated
at 145.1 minutes, and the CI rehearsal of section 9 measured 105 minutes
for its 297 tests with no other job on the machine. The top-level tests
take 122.4 minutes of the estimate, because every frame of a top-level sequence costs
about 50,000 cycles even with one SB, and the sequences are those of their
model tests or of the rules that they check. The measured runs are not one
run of make test, and the load average moved from 36 to 5 while they ran.
Against the rehearsal, the measured top-level tests took 0.80 of their
former processor time, but only three of them lost frames and one build
saves about 5 s, so most of that ratio is a difference between the
conditions of the runs and not a saving. The simulator's batch mode, which
builds a testbench once for many tests, needs a bench written for it (Tools
of the project, section 3) and would save about 10 minutes. A full ``make
test`` was not run after the changes before the rehearsal.
