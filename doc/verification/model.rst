==========================================
Encoder Transaction-Level Model
==========================================

1. Design
=========

The encoder model is a C++17 program written from the External Interface
document, the unit documents and the VP9 bitstream specification, with
ffmpeg's VP9 decoder settling any doubt about the specification. It takes a
frame configuration and an NV12 source and produces the coded frames, the
loop-filtered reconstruction and one status line per frame. The RTL stream
must equal the model's byte for byte, and ffmpeg's decoded output must equal
the model's reconstruction.

The model is organised by unit, so that every unit's intermediate results
can be compared with the RTL. The source files are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Content
   * - wv_model_fctl.cc
     - Configuration, frame type, geometry, source padding, dumps, IVF and
       recon files
   * - wv_model_ie.cc
     - Intra estimation: open-loop SATD costs and three candidates per block
       (Intra estimation, section 4)
   * - wv_model_md.cc
     - Fixed-partition walk, closed-loop mode decision, contexts, items
       (Partition and mode decision, sections 2 to 5)
   * - wv_model_pred.cc
     - Intra predictor with the decoder's edge substitution (Intra
       estimation, section 2)
   * - wv_model_tq.cc
     - Forward transform, quantizer, dequantizer and the decoder's inverse
       transform (Transform and reconstruction, sections 3 to 6)
   * - wv_model_lflevel.cc
     - Frame filter level selection
   * - wv_model_lf.cc
     - Loop filter edge masks and filters in decoder order
   * - wv_model_tok.cc
     - Items to symbol records per tile (Tokenizer and counts, sections 2
       and 3)
   * - wv_model_prob.cc
     - The frame's probability context (defaults after the keyframe reset)
   * - wv_model_bsw.cc
     - Uncompressed and compressed headers, boolean coding of the records,
       tile size markers
   * - wv_model_bool.cc
     - Boolean encoder and raw bit writer
   * - wv_model_tables.cc
     - VP9 default probabilities, quantizer steps and scans
   * - wv_model_main.cc, wv_model_dpi.cc
     - Command-line tool and the C entry point for testbenches

2. Use
======

2.1 Command line
----------------

``make model`` builds ``build/model/wv_model``, which is called as
``wv_model CONFIG INPUT.nv12 PREFIX``. The input holds frames of width x
height in NV12 with a stride equal to the width. The outputs are listed in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Content
   * - PREFIX.ivf
     - The coded frames of outcome DONE in an IVF container
   * - PREFIX.vp9
     - The same frames concatenated, which is the elementary stream of the
       External Interface, section 7.5
   * - PREFIX.recon.nv12
     - The loop-filtered reconstruction of each coded frame, cropped to
       width x height
   * - PREFIX.status.txt
     - One line per frame: tag, outcome, bytes, qindex, lf_level, keyframe

2.2 Configuration
-----------------

The configuration is a text file of ``key=value`` lines, where ``#`` starts
a comment. A key is either a whole descriptor word (``frame_ctrl``,
``frame_size``, ``qp_ctrl``, ``lf_ctrl``, ``roi_ctrl``) or one of its fields
by the names of the External Interface, section 5 (``tag``,
``kf_req``, ``width``, ``base_qindex``, ``fixed_part``, ``tile_cols_log2``,
``level``, ``level_override`` and so on). Fields override the words given
before them. Other descriptor words and the global registers are accepted
and do not change the stream. A line holding only ``frame`` starts the
descriptor of the next frame, which begins as a copy of the one before, and
the last descriptor applies to every remaining frame of the input.

The keys below are model options and not descriptor fields.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Key
     - Effect
   * - dump_prefix
     - Writes the intermediate results of every frame to PREFIX.cand.txt
       (three candidates and costs of every block decided), PREFIX.items.txt
       (partition and block items with their contexts and eobs, per SB) and
       PREFIX.sym.txt (symbol records per tile)
   * - dump_ie_table
     - With dump_prefix, also writes PREFIX.ietable.txt, the whole candidate
       table of every SB in the entry order of the intra estimation
       document, section 5, with the three modes and their costs
   * - dump_levels
     - With dump_prefix, adds the levels of every transform block, in raster
       order, to PREFIX.items.txt
   * - dump_counts
     - With dump_prefix, writes PREFIX.counts.txt, the nonzero fields of the
       count store of every frame as ``word field count`` lines (Tokenizer
       and counts, section 5)
   * - recon_full
     - Also writes PREFIX.recon_full.bin, the whole recon buffer of every
       frame in the DRAM layout of the External Interface, section 7.2.
       Pixels of transform blocks that are never decoded hold 0, and every
       pixel past width x height is undefined for the RTL.
   * - debug_candidates
     - Replaces the candidates of intra estimation with a position-dependent
       cycle through all ten modes. It exists to exercise every predictor
       against the decoder and never matches the RTL.

2.3 Testbench entry point
-------------------------

``int wv_model_encode(const char *config, const char *input, const char
*prefix)`` runs the command-line flow and returns 0 on success, 1 when the
model cannot code the input and 2 on a file error. ``MODEL_DPI_SRCS`` in
dv/model/model.mk lists the sources to compile with a testbench, and the
make entry model_dpi (tb_model_dpi) calls the function from
SystemVerilog in the simulator and in Verilator.

3. Coverage
===========

3.1 Modelled
------------

The model resolves the frame type and applies the descriptor checks of the
External Interface, section 8.4, that do not concern addresses, buffer
sizes or references. It codes keyframes with a fixed partition
(FRAME_CTRL.fixed_part 1 to 5) or a partition search under SEARCH_CTRL
(fixed_part 0, section 5), constant QP, one or more tile columns, and
the loop filter at the level of the selection function (Loop filter,
section 2) or at LF_CTRL.level with level_override set. The compressed
header codes tx_mode ALLOW_32X32 and no probability update, and the
boolean coder ends its streams as the Bitstream Writer Unit, section 3.3,
gives.

3.2 Not modelled
----------------

The following are refused with an error, so a test that needs them fails
instead of passing on a guess: inter and intra-only frames, and ROI
segmentation. Rate control modes other than
constant QP are coded at constant QP, as the External Interface, section
3.6, states. Probability adaptation and
the four saved contexts are not modelled, which is exact while every frame
is a keyframe. Abort, errors and the status record fields other than those
listed in section 2.1 are not modelled.

4. Tests
========

The tests are script entries of ``make test``, defined in
dv/model/model.mk and run by dv/tests/model_ffmpeg.sh. Each encodes a clip
of dv/tests/cases/clips.txt, decodes every stream with ffmpeg, requires that
ffmpeg reports no error and that its output equals the model's
reconstruction byte for byte, and prints the PSNR against the source. The
entries are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Entry
     - Cases
   * - model_kf_SIZE_CLIP
     - 64x64, 128x128 and 642x358, for testsrc2, mandelbrot, smptebars and
       a noise clip, at qindex 40, 100 and 180, fixed_part 1 to 5, with the
       selected filter level
   * - model_tiles_testsrc2, model_tiles_noise
     - 642x358 with two tile columns
   * - model_tiles4_mandelbrot
     - 1280x720 with four tile columns
   * - model_odd_18x34, model_odd_130x70
     - Frame sizes that leave odd mi rows and columns and partial SBs
   * - model_all_modes
     - 642x358 with two tile columns and the debug candidates, so that every
       intra mode is predicted at every transform size and frame edge
   * - model_lf_levels
     - 642x358 at levels 0 to 63 across the high edge variance steps
   * - model_frames
     - Three keyframes in one stream
   * - model_sequence
     - The descriptor list dv/tests/cases/seq_refused.cfg: a keyframe, a
       refused descriptor, and two keyframes with other partitions, qindex
       and tile columns
   * - model_config_qindex0, model_config_fixed6, model_config_tiles
     - Descriptors that the External Interface, section 8.4, refuses
       (base_qindex 0, fixed_part 6 and 7, two tile columns at 448 wide):
       every frame must end with CONFIG_ERROR and no coded bytes

model_dpi codes a 64x64 frame through the DPI entry point and checks that
the status line names the tag and the size of the stream file.

model_bool runs 3,000 random bin streams, with extreme and carry-provoking
probabilities, through the model's boolean coder and through a second
encoder of the reference form (24-bit window, no dropped bytes), requires
equal bytes, and decodes every stream with a boolean decoder written from
the specification.

A decoder comparison shows that the stream and the reconstruction agree,
not that the model's decisions (candidates, modes, quantized levels, filter
level) follow the unit documents. Only the comparison with the RTL stream
checks those.

5. Partition search and costs
=============================

5.1 Design
----------

The partition search, the bit-cost tables and the rates follow the
Partition and Mode Decision Unit document, sections 3 to 12, the Probability
Engine Unit document, section 7, the Transform and Reconstruction Unit
document, section 6.1, and the Intra Estimation Unit document, section 4.3.
Every block, whatever its shape, is coded by one function of
wv_model_md.cc, which the fixed walk and the search share. The search keeps
the start state of a node (the contexts and the node's pixels of all three
planes), codes each option from it, and installs the state of the cheapest
option, so every option sees exactly the decoder's state, as the unit
document requires. At the end of a frame the model adds up the J of every
coded block and partition and stops with an error when the sum differs from
the costs the search decided on. The files are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Content
   * - wv_model_md.cc, wv_model_md.h
     - Block coding of every shape, first tier, fixed-partition mode
       decision, contexts, guard units, fixed walk
   * - wv_model_search.cc
     - Order of the node options, pruning on the results of NONE and SPLIT,
       budget guard and exhaustive mode
   * - wv_model_cost.cc
     - Bit costs T(p) and the cost tables in the read-port address map
   * - wv_model_rate.cc
     - Coefficient rate of a transform block and partition rates

5.2 Keys
--------

SEARCH_CTRL is given as the word ``search_ctrl`` or as its fields
``prune_en``, ``guard_en`` and ``guard_limit``. A frame with fixed_part 0
and SEARCH_CTRL 0 runs the exhaustive search. The model options of the
search are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Key
     - Effect
   * - search_exhaustive
     - Runs the exhaustive search whatever SEARCH_CTRL holds
   * - search_report
     - With dump_prefix, appends to PREFIX.search.txt one line per closed
       node and one line per frame with its distortion, rate and total cost
       (the sum of J of section 4.3 of the unit document over every block
       and partition)

Block lines of PREFIX.items.txt carry the block's shape, its rate and its
distortion.

5.3 Entry points for unit testbenches
-------------------------------------

The functions below are compiled with ``MODEL_DPI_SRCS`` and take keyframe
probabilities (the defaults).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Function
     - Result
   * - ``int wv_model_cost_entry(address)``
     - Entry of the mode decision and intra estimation cost ports, 0 for a
       coefficient or unlisted address
   * - ``int wv_model_cost_coef(slice, band, ctx, component)``
     - Component of a coefficient context as the transform unit's port
       returns it (0 eob, 1 more, 2 zero, 3 nonzero, 4 one, 5 above_one,
       6 to 14 the tails of TWO to CAT6), -1 for an invalid context
   * - ``int wv_model_txb_rate(tx_size, tx_type, plane, nz_ctx, is_inter,
       levels)``
     - Rate field of the transform unit for a block of levels in raster
       order, -1 for a field out of range
   * - ``int wv_model_search_sb(config, input, sb_row, sb_col, output)``
     - Codes the input and writes the items of one SB of its first frame
       (the form of PREFIX.items.txt) followed by that frame's search line.
       The configuration must not set dump_prefix. Returns 0, 1 when the
       model cannot code the frame or the SB is not in it, or 2 on a file
       error.

model_cost_dpi (tb_model_cost_dpi) calls the first three from SystemVerilog
and checks them against the bit-cost formula and the default probabilities.
In C++, ``CostTables::build`` builds the tables of any context,
``txb_rate`` gives the rate of a block and ``search_sb`` searches one SB of
a FrameState (wv_model_md.h).

5.4 Tests and figures
---------------------

The model tests of the search run in make test and decode every stream
with ffmpeg, as section 4 describes. They are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Entry
     - Cases
   * - model_search_mandelbrot
     - 642x358, exhaustive, qindex 40, 100 and 180
   * - model_search_tiles
     - 642x358 with two tile columns, exhaustive
   * - model_search_odd_130x70, model_search_odd_18x34
     - Partial SBs and odd mi rows and columns, exhaustive
   * - model_search_ctrl
     - Five 136x80 keyframes of dv/tests/cases/search_ctrl.cfg:
       exhaustive, pruned, guard limits of 900 and 0 units, and pruned
       with a guard at qindex 200
   * - model_rate_check
     - The rate of every coded block and partition of six frames (search,
       pruning, guard and fixed partitions, frame edges included) must
       equal the summed bit costs of the symbols that the tokenizer emits
       for them, taken at the probabilities the cost tables are built from

``make search-quality`` (not in CI) codes one keyframe of 640x360 and
1280x720 for testsrc2, mandelbrot, smptebars and noise at qindex 40, 100
and 180, once under SEARCH_CTRL (``SEARCH_CTRL=`` on the make line, by
default the production setting 0x4E200003, which is pruning with a guard
limit of 20,000 units) and once exhaustively, and fails when a
frame's total cost is more than 3% above the exhaustive one or when any
run cannot complete. It writes its table to
build/search_quality/summary.txt.

The top-level search tests ``top_search_*`` of dv/tb/top.mk run in make
test, and ``make test-search-long`` (not in CI) runs 640x360 and 1280x720
keyframes of the four clips at the three qindexes through the RTL, with
the production SEARCH_CTRL. LONG_TIMEOUT sets its
time-out per test in seconds (7,200 by default).
