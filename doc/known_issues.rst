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
   * - Stage M throughput with fixed 4x4 blocks
     - Mode decision waits for each 4x4 transform block's reconstruction and rate before predicting the
       next, so the transform unit's short path sets the pace, and each sub-block adds its rate and
       distortion choice (five cycles): 12,837 cycles per SB in ``md_tq_p4_128x128`` against the stage's
       8,000 mean and 12,000 bound. Larger fixed sizes are within budget.
   * - Clock of 600 MHz (1,667 ps) in the transform unit, after two attempts
     - ``make synth`` meets the period register to register in every unit but wv_md, whose best figure
       is -532 ps, all of it in the transform unit. The short path (4x4 and 8x8) still forms the products
       of a multiply step and their sum in one stage (-532 ps, row inverse), and the long path's inverse
       add steps miss by 492 ps. The paths are listed in the synthesis document.
   * - Clock of 600 MHz in wv_bsw
     - The input ``fctl_bsw_wr_cfg_i`` reaches the boolean coder's range register with -93 ps under the
       port budget of the top (500 ps), and the register paths met the period by 69 ps with the synthesis
       margin. A run of the writer after its FIFO and staging-base changes, at the full period without the
       margin, missed by 133 ps in the boolean coder's range loop and by up to 65 ps from the frame
       configuration into the tile mover. The writer has not been run again with the margin.
   * - Synthesis of the whole top
     - The run of ``wv_venc_top`` has given no result. It was stopped after 18 minutes at about 13 GB,
       because the shared build machine ran short of memory (synthesis document, section 3.3). wv_md
       alone took about 40 minutes and 14 GB.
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
   * - Inter frames, motion estimation and the window fills
     - The motion estimation unit (wv_me) holds the windows with their fills and span reads, the
       integer search, the sub-pel refinement and the candidate table, and is tested as a unit
       (dv/units/me). It is not instantiated in the top, so the memory engine's window and MV field
       clients stay tied off there, and its sub-pel engine has not been synthesized (see above). The
       unit takes the source bank as a second stage E consumer, which the memory engine's bank
       controller does not offer yet.
   * - References of the layer pattern
     - Layers, phases, per-layer buckets and forced error resilience reach the top level through
       intra-only frames (``top_seq_vbr_layers_64``). Inter frames are not built, so the references
       that a PATTERN word gives are exercised only in the control unit's testbench.
   * - Adaptation of inter-frame probabilities
     - The frame end adapts the skip, mode, reference, partition and motion vector probabilities of
       inter frames, but only the unit test prob_adapt exercises it, because inter frames are not
       coded and the tokenizer does not count their symbols yet.
   * - ROI segmentation
     - The ROI_EN parameter removes registers only. Segment ids are always 0, and the segmentation tree
       probabilities are not derived.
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
   * - Transform unit area
     - The forward transforms are defined as exact integer matrix products. wv_md, which holds the
       transform unit, synthesizes to 2,668,660 cells and 410,453 square micrometres (``make synth``),
       most of it in the forward passes. Butterfly transforms would be far smaller but change the results,
       so they need a change of the transform document and the model together.
   * - Synthesis margin
     - Synthesis aims at 85% of the period, because its own estimate and the netlist's timing report
       differed by up to about 200 ps. The margin costs area (wv_lf grew by 3.5%). The wv_ctrl and wv_rc
       figures were taken at the full period.
   * - Tokenizer walk timing
     - The path ``u_walk.walk_c_q`` to ``u_walk.a_q`` missed the period by 32 ps without the synthesis
       margin and meets it by 249 ps with it. Its RTL was not changed.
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
       candidate's cost. The guard's units have not been related to real cycles, because the search
       engine is not built.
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
     - The transform unit and the tokenizer each carry their own generated copy of the VP9 scan tables.
       One shared package would serve both.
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
   * - Adaptation seen by the decoder
     - Key and intra-only frames reset or load contexts that only hidden intra-only frames use, so
       ffmpeg's output never depends on an adapted context yet. Adaptation is checked against the
       encoder model and the unit reference, both written from the unit document.
   * - Contexts 1 to 3 and the update factor after a keyframe
     - Key and intra-only frames load, adapt and save context 0 only, and adapt with the factor 112,
       so the frame sequences never load or refresh contexts 1 to 3 and never show the effect of the
       committed last-frame-was-key flag. Both need inter frames.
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
