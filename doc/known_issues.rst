==============================
Wompoo-VENC known issues
==============================

1. Open issues
==============

Every failing test, missed target, unbuilt feature and known weakness of the block is listed in this
document, one row each with its reason. Tests named in ``dv/known_failing.txt`` run in ``make test`` but
do not fail it.

1.1 Failing tests and missed targets
------------------------------------

The following table lists the failing tests and the targets that the block misses today.

.. list-table:: Failing tests and missed targets
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Stage M throughput in search mode (``top_search_642_q100``, ``top_search_cycles_642_q100``)
     - The streams and recons equal the model's, but the search evaluates one option at a time, so an
       SB costs about its guard units (mode decision unit document, section 18). At the production
       SEARCH_CTRL on 642x358 frames the walks of stage M take a mean of 10,143 cycles per SB and at most
       24,199 on testsrc2, and 15,446 and 25,554 on mandelbrot, against the stage's mean of 8,000 and
       bound of 12,000. The two tests fail the testbench's throughput check (9,000 cycles per SB over the
       frame, 12,000 between SB fetches) for this reason.
   * - Top-level partition search tests (``top_search_*``, ``top_seq_inter_search_64``)
   * - Sub-pel engine of motion estimation not synthesized
     - The unit with its sub-pel engine (wv_me_subpel, 5,632 filter products a cycle and their
       registers) has not been synthesized, so its timing at 600 MHz and its area are not known. Its
       filter stages form a 9-bit by 9-bit product with a tap taken from a stream register and add four
       of them in one cycle, which is the likeliest path to miss 1,667 ps. The unit takes a mean of
       7,973 busy cycles per SB in ``me_model_smooth`` (largest 8,024), within the stage's 8,000 by only
       27 cycles (motion estimation unit document, section 10).
   * - Top-level partition search tests (``top_search_*``)
     - The RTL codes the fixed partition only, so the streams of these tests differ from the model's,
       which searches. The model side runs and its streams decode.
   * - Top-level ROI tests (``top_roi_kf_64_q60``, ``top_roi_kf_128_q100``, ``top_roi_kf_128_p3_q100``,
       ``top_roi_seq_64``)
     - The top-level testbench does not yet accept the rectangle keys of their configuration files
       (``roi<r>_x0``, ``_y0``, ``_x1``, ``_y1``, ``_delta``), and the encoder model does not yet model
       the segments of the mode decision unit document (section 3.5) or the segment tree probabilities
       of the probability engine document (section 4.8), so they cannot match yet. With the keys added
       to a local copy of the testbench and the model run on the descriptions without ROI, the RTL
       streams of all four tests decoded in ffmpeg to exactly the RTL recon, on every frame of
       ``top_roi_seq_64`` too, so the segment header, the segment ids and the per-segment quantizers
       agree with the decoder. That copy was not kept.
   * - Stage M throughput with fixed 4x4 blocks
     - Mode decision waits for each 4x4 transform block's reconstruction and rate before predicting the
       next, so the transform unit's short path sets the pace, and each sub-block adds its rate and
       distortion choice (five cycles): a mean of 12,197 cycles per SB and at most 12,201 in
       ``md_tq_p4_128x128`` against the stage's 8,000 mean and 12,000 bound. Larger fixed sizes are within
       budget.
   * - Mode decision tests with the transform unit (``md_tq_*``)
     - Their file list ``dv/units/md/tb_md_tq.f`` names the transform unit's files one by one and lacks
       ``rtl/common/wv_scan_pkg.sv``, ``rtl/tq/wv_tq_fwd_pkg.sv``, the six forward network modules and
       ``rtl/tq/wv_tq_inv4.sv``, so
       the tests do not build until the list names them as ``rtl/tq/tq.f`` does. With the list completed,
       all ten ``md_tq_*`` tests pass.
   * - Clock of 600 MHz (1,667 ps) in the transform unit
     - ``make build/syn/wv_tq/run.json`` misses the period register to register by 49 ps, in four groups of
       paths listed in the synthesis document (section 3.2), against -532 ps in the earlier run of wv_md.
       The worst group, the 4-point ADST terms of the short inverse, was reworked afterwards with the 4x4
       inverse networks, the products of the 4-point DCT inside the long column pass (-41 ps) were halved by
       one more fold, and the dequantized limit and sign of the short path (-33 ps) was rewritten with a
       single adder on each result. None of these has been synthesized again.
   * - Clock of 600 MHz in wv_bsw
     - The input ``fctl_bsw_wr_cfg_i`` reaches the boolean coder's range register with -93 ps under the
       port budget of the top (500 ps), and the register paths met the period by 69 ps with the synthesis
       margin. A run of the writer after its FIFO and staging-base changes, at the full period without the
       margin, missed by 133 ps in the boolean coder's range loop and by up to 65 ps from the frame
       configuration into the tile mover. The writer has not been run again with the margin.
       paths: the 4-point ADST terms of the short inverse (-49 ps), the products of the 4-point DCT inside
       the long column pass (-41 ps), the terms of the long inverse's last multiply step (-34 ps) and the
       dequantized limit and sign of the short path (-33 ps). The first group was reworked afterwards with
       the 4x4 inverse networks. Inside the run of wv_md of this round the transform unit's register paths
       miss by up to 1,425 ps, but that run was out of reach of the clock (next row).
   * - Clock of 600 MHz in wv_md
     - ``make build/syn/wv_md/run.json`` on the RTL with the partition search misses by 1,500 ps by the
       estimate, led by the port path from the search walk's node position (``u_srch.z_q``) to
       ``md_prob_cost_en_o`` under the port budget of the top. Synthesis then gave up the clock for the whole
       unit, and its worst register path (-1,425 ps) lies in the transform unit. The search walk was changed
       afterwards, with the same results and cycle counts, and its register paths alone went from -299 ps
       to 157 ps to spare (synthesis document, section 3.2). With the port budgets taken out
       (``registers.sdc``) wv_md then missed by 241 ps between registers, in the search walk's unit and cost
       sums and its item writes, and by 224 ps in the transform unit. The guard units and the block units of
       the walk were then taken from registers, and wv_md has not been synthesized since, so neither these
       register paths nor the port path to ``md_prob_cost_en_o`` have been timed again.
   * - Synthesis of the whole top
     - The run of ``wv_venc_top`` has given no result. It was stopped after 18 minutes at about 13 GB,
       because the shared build machine ran short of memory (synthesis document, section 3.4). wv_md
       alone took about 25 minutes and 14 GB. The top was not run on the RTL of this round.
   * - Coefficient rate timing
     - Trial synthesis of wv_tq_rate alone (make target ``build/syn/wv_tq_rate/run.json``, which
       ``make synth`` does not run) missed 1,667 ps by 3 ps on the end of block of a beat into the ready
       queue. Registering it a cycle earlier would close it at one cycle of 4x4 latency.
   * - Layout of a unit with macros
     - The layout trial of wv_prob left 3,220 router violations against the macro power pins. Only the
       constant-QP wv_rc has been routed clean, and the bucket rate control has not been laid out.
   * - Mutants without a killing test
     - The rows of the mutant table listed in ``dv/mutants/open_survivors.txt`` survive, each with its
       reason. Most change reset or default values that are reloaded before use, and no equivalence
       proof has been run for them.
   * - Boolean coder proof, cover task
     - The proof in which a decoder in the harness recovers every bin passes at depth 12, but 12 cycles
       do not reach a carry through a run of 0xFF bytes, so its cover fails. The carry itself is proved
       by a separate proof at depth 11 from freely chosen bytes and carries.

1.2 Features not built
----------------------

The following features of the requirements are not built yet.

.. list-table:: Features not built
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Partition search, HORZ and VERT, sub-8x8 shapes, pruning, the budget guard
     - Specified in the mode decision unit document (sections 3 to 9, SEARCH_CTRL in the interface
       specification) and modelled, but not built in the RTL. Mode decision codes the descriptor's fixed
       partition only, and a descriptor with fixed_part 0 is coded as fixed 4x4 blocks. The chain
       scheduler and the sub-8x8 lanes of the unit document are not built either. The design review rows
       R1-3, R1-4, R3-1, R3-2 and S-4 are therefore not covered by a test.
   * - Inter blocks, motion estimation, the window fills and the MV field
     - An inter frame codes intra blocks only (Tokenizer and counts, section 2.3), with its
       uncompressed header, intra_inter and the frame context's mode and partition probabilities.
       The records of inter blocks are not defined, and no frame writes an MV field. The memory
       engine has the window and MV field clients and their IDs, tied off at the top.
   * - Chain scheduler and sub-8x8 lanes of the partition search
     - The search is built and matches the model, but evaluates the options of a node one after the
       other, and the chosen tree is coded in a second walk. The interleaving of independent chains on
       the transform unit and the sub-8x8 lanes (mode decision unit document, section 18.1) are not
       built, so the design review rows R1-3, R3-1 and R3-2, which rely on them for the stage's budget,
       are not met.
   * - Stop during a search walk
     - ``md_stop_search`` stops a frame in the middle of a search walk and checks the fixed-partition
       frame after it against the unit reference. No test checks a search frame after a stop, because
       the unit reference does not model the search and the top-level abort tests use fixed partitions.
   * - Inter frames, motion estimation and the window fills
     - The motion estimation unit (wv_me) holds the windows with their fills and span reads, the
       integer search, the sub-pel refinement and the candidate table, and is tested as a unit
       (dv/units/me). It is not instantiated in the top, so the memory engine's window and MV field
       clients stay tied off there, and its sub-pel engine has not been synthesized (see above). The
       unit takes the source bank as a second stage E consumer, which the memory engine's bank
       controller does not offer yet.
   * - References of the layer pattern
     - Layers, phases, per-layer buckets and forced error resilience reach the top level through
       intra-only frames (``top_seq_vbr_layers_64``). No top-level test codes inter frames under a
       pattern yet, so the references that a PATTERN word gives are exercised in the control unit's
       testbench and on the model (``model_seq_inter_layers``).
     - The references and refresh flags that a PATTERN word gives reach the inter-frame header at the
       top level (``top_seq_inter_layers_72x40``, whose streams without the upper layers decode too),
       but no block predicts from them, because every block of an inter frame is intra. Per-layer
       buckets reach the top level through intra-only frames only (``top_seq_vbr_layers_64``).
   * - Adaptation and updates of the inter-block probabilities
     - An inter frame codes intra blocks only, so its inter mode, single_ref and motion vector counts
       are zero. The adaptation and compressed-header updates of these groups are exercised by the
       unit tests prob_adapt and prob_chdr only.
   * - Line and branch coverage, make synth and make pnr in CI
     - Coverage has not been measured. Synthesis figures are in the synthesis document where they were
       measured.

1.3 Known weaknesses
--------------------

The following weaknesses were found by the unit designers, the verifiers or the reviews, and are not fixed.

.. list-table:: Known weaknesses
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Detail
   * - ROI in the search walk
     - The unit reference models segments in the fixed-partition mode only. The search walk under
       segments is compared with the encoder model at the top level only, on small frames
       (``top_roi_kf_64_q60``, ``top_roi_kf_128_q100``, ``top_roi_seq_64`` and ``top_roi_limits_72x40``),
       and by the assertions of wv_md_seg_chk.
   * - Split rule of ROI segments
     - A node whose halves lie in different segments can still take HORZ or VERT, but a node whose
       quadrants mix segments inside a half is only split, which costs rate at rectangle edges that do
       not fall on 16x16, 32x32 or 64x64 boundaries.
   * - Transform unit area
     - wv_tq alone synthesizes to 2,461,348 cells, 391,881 of them registers, and 352,704 square
       micrometres (``make build/syn/wv_tq/run.json``). The transform unit was not run alone with the matrix
       forward transforms, so its own figure before the butterflies is not known. The whole of wv_md took
       2,668,660 cells and 410,453 square micrometres with the matrix forward transforms, and 2,449,737 cells
       and 404,105 square micrometres with the butterflies and the partition search, in a run that was out
       of reach of the clock. The transpose buffers are flop arrays (128 of
       64 words by 16 bits, a third of the registers), and by the rough count of synthesis the two short
       path inverse passes hold about a quarter of the gates.
   * - Synthesis margin
     - Synthesis aims at 85% of the period, because its own estimate and the netlist's timing report
       differed by up to about 200 ps. The margin costs area (wv_lf grew by 3.5%). The wv_rc figures
       were taken at the full period.
   * - Tokenizer walk timing
     - The path ``u_walk.walk_c_q`` to ``u_walk.a_q`` missed the period by 32 ps without the synthesis
       margin and meets it by 242 ps with it. Its RTL was not changed.
   * - Mode decision neighbour gather
     - The gather of neighbour pixels is a 64-way byte select from the command into the predictor's
       input register. It has not been timed on its own.
   * - Mode decision unit reference
     - The unit test reference (md_ref.cc) was written by the designer of the unit and models the
       fixed-partition mode only, and its cost table and stand-in rate are made up for the test. The
       top-level tests compare against the encoder model, which was written from the documents only.
   * - Search quality measured on the model only
     - ``make search-quality`` runs the model's pruned search against its exhaustive search, with a worst
       excess of 2.16% at SEARCH_CTRL 0x4E200003. The first tier ranks modes by the open-loop intra
       estimation costs, and rectangles and sub-8x8 shapes estimate a missing mode with the third
       candidate's cost. The RTL's search walk costs about its guard units, because it evaluates one
       option at a time.
   * - Loop filter levels
     - Each lane takes its level from the filter entry that the decoder reads, which matches the decoder
       while all blocks share one level. Per-block levels are not tested.
   * - Intra estimation rate
     - The per-mode rate comes from the frame's cost tables at one fixed context (DC_PRED above and to
       the left, uv after DC_PRED), because stage E runs ahead of the final modes. Its scale (quarter
       bits) does not follow qindex.
   * - Intra estimation storage
     - Two 16x64 luma column stores are flop arrays.
   * - Inverse transform reference
     - The inverse-transform reference of the transform unit test was written by the designer of that
       unit. The top-level tests compare against the encoder model and the decoder.
   * - Formal depths
     - The command queue order proof is bounded at 32 cycles and does not reach a full queue. The
       shadow port proof covers one frame. The AXI progress bound is combined from two proofs.
   * - Coefficient rate size
     - Trial synthesis of wv_tq_rate alone gave 205,882 cells, 41,216 of them registers (the four
       scan-ordered token stores and two slices of components), and 28,620 square micrometres.
   * - Coefficient rate slices
     - Two slices of components are held. A block whose slice is not held waits nine cycles for a
       load, so a stream that changes among three or more slices block by block runs below the unit's
       throughput. Fixed partitions use two slices.
   * - Cost table memory
     - The coefficient components take 96 words of 1,188 bits (about 14 KB) in macros, above the share
       the memory inventory of the architecture left for cost tables.
   * - Cost table references
     - The unit references of the cost tables take their keyframe and Pareto tables from the same
       typed-in source as the RTL.
   * - Scan tables held twice
     - The transform unit reads the shared generated package ``rtl/common/wv_scan_pkg.sv``. The tokenizer
       still reads its own copy (``rtl/tok/wv_tok_scan_pkg.sv``) until it is switched to the shared one.
   * - Rate-control accuracy
     - ``make rc-figures`` measures the bitrate over 90 frames on the model, with keyframes and hidden
       intra-only frames only. The rate model of 16 qindex steps per doubling of bits and the keyframe
       class step of 32 have not been tried on inter frames.
   * - Rate-control grant latency
     - A bucket-mode grant took up to 124 cycles in ``rc_random``, on the serial part of every frame.
   * - Loop filter content thresholds
     - No test aims at the exact boundaries of the thresholds of the loop filter level's content rule.
   * - Delta update choice
     - The gain of an update counts only the binary branch costs of each coefficient node, not the
       token tree below node 2 that shares its probability, and the new probability is always the
       count-derived one, with no search around it. Both are exact and stated, but can miss a better
       update.
   * - Frame-end reference
     - The C++ reference of prob_adapt and of the writer test's update parser was written by the
       designer of the probability engine. The top-level tests compare with the encoder model.
   * - Frame-end time
     - The frame end reads one probability a cycle in two passes, 4,457 cycles per frame in
       prob_adapt, and the cost tables take 839 cycles of setup. Both count against the 30,000-cycle
       serial remainder of a frame.
   * - Reference slot size check
     - An inter frame whose LAST, GOLDEN or ALTREF slot holds a buffer of another size ends with
       CONFIG_ERROR. Every size change makes a keyframe that refreshes all eight slots, so no legal
       sequence reaches the check, and no test does.
   * - Neighbour flags of intra_inter
     - The tokenizer takes the neighbours' inter flags of the intra_inter context from the block item,
       where mode decision writes 0 because it codes intra blocks only. Contexts 1 (one intra and one
       inter neighbour) and those of inter neighbours are reached only in the tokenizer's unit test.
   * - Hidden frames that refresh no slot
     - The check stream shows a hidden frame through a show_existing_frame header of a slot it
       refreshes. A hidden frame with refresh_frame_flags 0 is compared with the model only.
   * - Random sequences
     - The random descriptor sequences of the top-level tests are drawn by bash's RANDOM from a fixed
       seed, so another bash version can draw other sequences. Each run prints the seed and keeps its
       description in the test's output folder.
   * - Verilator rebuilds
     - ``make test-verilator`` reuses a built simulation binary when a source or model file changes
       after the build, because its build rule depends only on the binary. ``make clean`` is needed
       after a change.
   * - Simulator crash
     - One run with memory tracing ended in a crash of the simulator's foreign code. It was not
       reproduced.
