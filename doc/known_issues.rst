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
     - The streams and recons equal the model's, but the search evaluates the options of a node one
       after the other, so an SB costs about its guard units (Partition and Mode Decision Unit document,
       section 18). At the production SEARCH_CTRL on 642x358 frames the walks of stage M take a mean of
       10,143 cycles per SB and at most 24,199 on testsrc2, and 15,446 and 25,554 on mandelbrot, against
       the stage's mean of 8,000 and bound of 12,000. The two tests fail the testbench's throughput check
       (9,000 cycles per SB over the frame, 12,000 between SB fetches) for this reason. This is the first
       attempt at the search engine's throughput.
   * - Stage M throughput with fixed 4x4 blocks
     - Mode decision waits for each 4x4 transform block's reconstruction and rate before predicting the
       next, so the transform unit's short path sets the pace, and each sub-block adds its rate and
       distortion choice (five cycles): a mean of 12,197 cycles per SB and at most 12,201 in
       ``md_tq_p4_128x128`` against the stage's 8,000 mean and 12,000 bound. Larger fixed sizes are within
       budget.
   * - Clock of 600 MHz (1,667 ps) in the transform unit
     - ``make build/syn/wv_tq/run.json`` misses the period register to register by 49 ps, in four groups of
       paths (synthesis document, section 3.3): the 4-point ADST terms of the short inverse (-49 ps), the
       products of the 4-point DCT inside the long column pass (-41 ps), the terms of the long inverse's
       last multiply step (-34 ps) and the dequantized limit and sign of the short path (-33 ps). The
       earlier figure was -532 ps. The first, second and fourth groups were reworked afterwards (4x4
       inverse networks, one more fold of the 8-point DCT, one adder per dequantized result) and have not
       been synthesized again. Inside the register-only run of wv_md the transform unit's paths missed by
       up to 224 ps.
   * - Clock of 600 MHz in wv_md
     - ``make build/syn/wv_md/run.json`` on the RTL with the partition search misses by 1,500 ps by the
       estimate, led by the port path from the search walk's node position (``u_srch.z_q``) to
       ``md_prob_cost_en_o`` under the port budget of the top, and synthesis then gave up the clock for
       the whole unit. With the port budgets taken out (``syn/registers.sdc``) wv_md missed by 241 ps
       between registers, in the search walk's unit and cost sums and its item writes, and by 224 ps in
       the transform unit. The guard units and the block units of the walk were then taken from
       registers, and wv_md has not been synthesized since, so neither these register paths nor the port
       path have been timed again. The ROI segment logic was added to wv_md after these runs and was
       synthesized alone only (wv_md_seg meets by 243 ps).
   * - Clock of 600 MHz in the sub-pel engine of motion estimation
     - The motion estimation unit met 1,667 ps by 207 ps without its sub-pel engine
       (``make build/syn/wv_me/run.json SYNTH_FILES=rtl/me/me_unit.f``). The engine (wv_me_subpel) has not
       been synthesized. Its filter stages form a 9-bit by 9-bit product and add four of them in one
       cycle, which is the likeliest path to miss.
   * - Stage E cycles with sub-pel refinement
     - The motion estimation unit takes a mean of 7,973 busy cycles per SB in ``me_model_smooth``
       (largest 8,024), within the stage's 8,000 by only 27 cycles (Motion Estimation Unit document,
       section 10). Intra estimation runs beside it.
   * - Synthesis of the whole top
     - The run of ``wv_venc_top`` has given no result. It was stopped after 18 minutes at about 13 GB in
       an earlier run, and was not run on this RTL, because wv_md alone takes about 25 minutes and 14 GB
       of the 23 GB build machine (synthesis document, section 3.4).
   * - Coefficient rate timing
     - Trial synthesis of wv_tq_rate alone (make target ``build/syn/wv_tq_rate/run.json``, which
       ``make synth`` does not run) missed 1,667 ps by 3 ps on the end of block of a beat into the ready
       queue. Registering it a cycle earlier would close it at one cycle of 4x4 latency.
   * - Layout of a unit with macros
     - The layout trial of wv_prob left 3,220 router violations against the macro power pins. Only the
       constant-QP wv_rc has been routed clean, and the bucket rate control has not been laid out.
   * - Mutants without a killing test
     - Ten rows of the mutant table survive and are listed in ``dv/mutants/open_survivors.txt``, each
       with its reason. M23, M37 and M38 are proved equivalent (``make mutant-proofs``) and M01 and M43 are
       waived. The miters of M03, M18, M21, M25 and M32 ran past 180 s undecided, M24's was not
       completed, and those of M47 and M49 find a difference when the unit is used before its first start
       or within the first cycle after reset. M07 and M35 need a rate-control test (top-level testbench
       document, section 6.3).
   * - Time of the CI run
     - A run of ``.ci/run`` on a clean clone took 34 min 48 s (244 minutes of processor time on the
       eight-core build machine), against the aim of about 15 minutes. The top-level tests take most of
       it, led by the three 642x358 keyframes, ``top_seq_random_3`` and ``top_search_cycles_642_q100``
       (each about 500 to 640 s while the other targets ran beside them), and the mutant rows of the
       partition search run top-level tests.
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
   * - Chain scheduler and sub-8x8 lanes of the partition search
     - The search is built and matches the model, but evaluates the options of a node one after the
       other, and the chosen tree is coded in a second walk. The interleaving of independent chains on
       the transform unit and the sub-8x8 lanes (Partition and Mode Decision Unit document, section 18.1)
       are not built, so the design review rows R3-1 and R3-2, which rely on them for the stage's
       budget, are not met.
   * - Inter blocks and the MV field
     - An inter frame codes intra blocks only (Tokenizer and counts, section 2.3), with its
       uncompressed header, intra_inter and the frame context's mode and partition probabilities.
       Motion-compensated prediction, the reference MV list, inter candidates in mode decision, the
       syntax of inter blocks, the loop filter's inter rules and the MV field of a frame are not built.
   * - Motion estimation at the top level
     - The motion estimation unit (wv_me) holds the windows with their fills and span reads, the
       integer search, the sub-pel refinement and the candidate table, and is tested as a unit
       (dv/units/me). It is not instantiated in the top, so the memory engine's window and MV field
       clients stay tied off there. The unit takes the source bank as a further stage E consumer, which
       the memory engine's bank controller does not offer yet.
   * - References of the layer pattern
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
   * - Rate-control accuracy
     - ``make rc-figures`` measures the bitrate over 90 frames on the model, with keyframes and hidden
       intra-only frames only, and inter frames code intra blocks only. The rate model of 16 qindex steps per doubling of bits and the keyframe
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
   * - Stop during a search walk
     - ``md_stop_search`` stops a frame in the middle of a search walk and checks the fixed-partition
       frame after it against the unit reference. No test checks a search frame after a stop, because
       the unit reference does not model the search and the top-level abort tests use fixed partitions.
   * - Motion estimation file length
     - ``rtl/me/wv_me_subpel.sv`` holds 855 lines, above the house limit of about 600, and is not split
       yet.
   * - Motion estimation selection logic held twice
     - The candidate selection (wv_me_csel) and the fill selection (wv_me_fsel) share about 24 lines of
       the same shape, and the integer search and the sub-pel engine about 27. They have not been
       folded into shared modules.
   * - Motion estimation index ranges
     - Elaboration of the motion estimation unit reports 21 array reads whose index could pass the end
       of a three- or five-entry array. The sequencing never drives them out of range, and mode
       decision's reference index 3 is refused by an assertion, but the logic does not guard them.
   * - Netlist from power-up
     - The first synthesis run of wv_md warned that, started from unknown values, the netlist can give
       an unknown ``md_prob_cost_en_o``, from registers without reset in the intra predictor
       (``u_intra_pred.filt_tx_q``). No netlist has been simulated from unknown values.
   * - Simulator crash
     - One run with memory tracing ended in a crash of the simulator's foreign code. It was not
       reproduced.
