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
   * - Stage M throughput with fixed 4x4 blocks
     - Mode decision waits for each 4x4 transform block's reconstruction before predicting the next,
       so the transform unit's 20-cycle short path sets the pace: 10,980 cycles per SB in
       ``md_tq_p4_128x128`` against the stage's 8,000 mean. Larger fixed sizes are within budget.
   * - Clock of 600 MHz (1,667 ps) in trial synthesis, first attempt
     - ``make synth`` misses the period register to register in wv_md with wv_tq (-283 ps, forward
       column pass product to partial sum), wv_lf (-197 ps, filter lane), wv_ie (-164 ps, SATD adder
       tree), wv_tok (-32 ps) and wv_mem (-14 ps), and from unit inputs in wv_ctrl (-20 ps). wv_bsw had
       no result before its FIFO change, and the whole top did not finish in 15 minutes. The paths are
       listed in the synthesis document and must be fixed in the RTL.
   * - Layout of a unit with macros
     - The layout trial of wv_prob left 3,220 router violations against the macro power pins. Only wv_rc
       has been routed clean.
   * - Mutants without a killing test
     - Eight rows of the mutant table survive, each listed with its reason in
       ``dv/mutants/open_survivors.txt``. Most change reset or default values that are reloaded before
       use, and no equivalence proof has been run for them.
   * - ``top_seq_tiles_642``
     - With the probability engine's frame end merged, two 642x358 frames in two tile columns in flight
       at once never end: every AXI transaction is answered, no record is pushed and the watchdog
       fires. Single frames of that size and sequences of 64x64 and 128x128 frames pass.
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
   * - Inter frames, motion estimation and the window fills
     - The memory engine has the window and MV field clients and their IDs, tied off at the top.
   * - Partition search, HORZ and VERT, the budget guard
     - Mode decision codes the descriptor's fixed partition only. The guard's deterministic allowance
       rule is in the microarchitecture document.
   * - Cost tables and coefficient rate
     - The probability engine defines the read port only. The transform unit's rate field is zero and
       no decision uses it.
   * - Backward adaptation and compressed-header updates
     - Counts are kept by the tokenizer and not read. Frames must use refresh_frame_context 0 or
       frame_parallel_decoding_mode 1.
   * - CBR and VBR rate control, drops
     - Rate control runs constant QP. The bucket ports exist.
   * - Temporal layers and ROI segmentation
     - The TLAYER_EN and ROI_EN parameters remove registers only. The layer and keyframe-overflow rules
       are in the interface specification. Segment ids are always 0.
   * - Intra-only frames
     - The frame controller resolves them, but the datapath codes keyframes only.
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
     - The forward transforms are defined as exact integer matrix products, which cost about 1.5 million
       cells in trial synthesis. Butterfly transforms would be far smaller but change the results, so
       they need a change of the transform document and the model together.
   * - Transform unit timing
     - In trial synthesis each inverse pass missed 1,667 ps by 57 ps at default effort and met it only
       with synthesis set for speed. The short path for 4x4 and 8x8 uses multiplies by constants in one
       stage each, as the long path does, and has not been synthesized.
   * - Mode decision neighbour gather
     - The gather of neighbour pixels is a 64-way byte select from the command into the predictor's
       input register. It has not been timed.
   * - Mode decision file size
     - wv_md_ctrl.sv is about 880 lines, past the 600-line split guideline.
   * - Loop filter levels
     - Each lane takes its level from the filter entry that the decoder reads, which matches the decoder
       while all blocks share one level. Per-block levels are not tested.
   * - Intra estimation rate
     - The per-mode rate is a fixed table, not derived from probabilities.
   * - Intra estimation storage
     - Two 16x64 luma column stores are flop arrays.
   * - Independence of unit references
     - The mode decision unit test reference and the inverse-transform reference were written by the
       designers of those units. The top-level tests compare against the encoder model, which was
       written from the documents only.
   * - Formal depths
     - The command queue order proof is bounded at 32 cycles and does not reach a full queue. The
       shadow port proof covers one frame. The AXI progress bound is combined from two proofs.
   * - Scan tables held twice
     - The transform unit and the tokenizer each carry their own generated copy of the VP9 scan tables.
       One shared package would serve both.
   * - Simulator crash
     - One run with memory tracing ended in a crash of the simulator's foreign code. It was not
       reproduced.
   * - Contexts 1 to 3 and the update factor after a keyframe
     - Key and intra-only frames load, adapt and save context 0 only, and adapt with the factor 112,
       so the frame sequences never load or refresh contexts 1 to 3 and never show the effect of the
       committed last-frame-was-key flag. Both need inter frames.
   * - Rate-control figures
     - ``make rc-figures`` meets the 5% bitrate target in every run (model document, section 5), but
       on streams of key and hidden intra-only frames only, because inter frames are not built.
   * - Hidden frames that refresh no slot
     - The check stream shows a hidden frame through a show_existing_frame header of a slot it
       refreshes. A hidden frame with refresh_frame_flags 0 is compared with the model only.
   * - Random sequences
     - The random descriptor sequences of the top-level tests are drawn by bash's RANDOM from a fixed
       seed, so another bash version can draw other sequences. Each run prints the seed and keeps its
       description in the test's output folder.
