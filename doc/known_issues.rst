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
   * - Stage M throughput in search mode (``top_search_cycles_642_q100`` and ``top_search_642_q100``,
       both in ``make test-search-long``)
     - The streams and recons equal the model's. On keyframes the four options of an open 8x8 node run
       in parallel block engines and VERT runs beside HORZ at 16x16 and 32x32 nodes, but the other
       options of a node still run one after the other and the chosen tree passes through the transform
       unit a second time (Partition and Mode Decision Unit document, section 18). The 4x4 chains of the
       search walk do not use the short reconstruction loop, which serves the coding walk only. At the production
       SEARCH_CTRL on 642x358 frames the walks of stage M take a mean of 9,796 cycles per SB and at most
       20,802 on testsrc2 (11,124 per SB over the frame), and took 15,453 and 23,722 on mandelbrot,
       against the stage's mean of 8,000 and bound of 12,000, so both tests fail the testbench's
       throughput check. The mandelbrot run was made before the decision bank and the loop shortened the
       coding walk and has not been repeated. This is the second attempt at
       the target, and these are the best figures.
   * - Throughput of inter mode decision
     - The prediction engine filters one span row of up to 64 samples a cycle from mode decision's own
       copy of the window slots, so the first tier of an exhaustive inter SB takes about 41,800 filter
       cycles and 3,100 cycles of source copy (Partition and Mode Decision Unit document, section
       20.12) against the stage's 8,000, down from about 53,000 with 16 lanes and 170,000 when the
       engine shared the window port. Small blocks gain nothing, because an 8x8 block still costs 15
       cycles. The guard charges this work (section 20.10) and closes the search of inter frames early.
       Its first-tier constant of 128 units was set above the largest first-tier time that the unit
       tests measured with the 16-lane engine (99 cycles beyond the filter cycles) and kept, and no
       worst case of the inter first tier has been derived. With the engine that read one row every
       four cycles, searched inter frames of ``top_inter_long_640x360_pan_mid_q100``
       (``make test-inter-long``) took 20,138 to 25,254 cycles per SB, with walks of up to 45,156
       cycles, against the stage's mean of 8,000 and bound of 12,000. The long runs have not been
       repeated with either faster engine. This is the third attempt.
   * - Search quality of inter frames (``make search-quality``)
     - At the production SEARCH_CTRL (0x4E200003) the first searched inter frame of the pans pan_slow,
       pan_mid and pan_mandel costs 2.70% to 20.29% more than the exhaustive search, and 17 of 18
       runs at 640x360 and 1280x720 miss the specification's 3% (Encoder Transaction-Level Model,
       section 6.4). Pruning alone stays within 2.2% at 640x360. The guard closes the nodes, because
       every block of an inter frame charges the inter units of the prediction engine against the same
       allowance of 20,000 units. The units of the engine of 64 lanes lowered 16 of the 18 figures (the
       former ones reached 21.04%) and raised two, pan_mid at 1280x720 and qindex 180 the most (7.85% to
       15.96%). Keyframes stay within 2.16%.
   * - Ten-frame inter runs at 640x360 and 1280x720 (``make test-inter-long``)
     - Every run made equals the model's stream, recon and MV fields and decodes to the recon, and
       fails the throughput checks of the testbench. The three runs at 640x360 made so far (pan_mid and
       the occlusion at qindex 100, pan_mandel_fast at qindex 40) took means of 21,796 to 27,759 cycles
       per SB over their ten frames, against the specification's 9,000, and stage M walked one SB for
       up to 42,909 to 45,156 cycles, against 12,000 (top-level testbench document, section 5.1).
       Two more runs, pan_fast at qindex 180 (640x360) and pan_mid at qindex 100 (1280x720), were stopped
       after eight frames and after the keyframe, and the inter frames of the first took 21,855 to 25,417
       cycles per SB. The other 43 runs of the 48 have not been made. These runs were made with the
       former prediction engine, which read one row every four cycles.
   * - Long keyframe runs at 640x360 and 1280x720 (``top_search_long_*``)
     - Of the 24 searched keyframes of ``make test-search-long`` (four clips at three qindex values and
       two sizes), two have been run, with stream and recon equal to the model's and the throughput
       check failing. The other 22 have not been run.
   * - Stage M throughput with fixed 4x4 blocks
     - Mode decision waits for each 4x4 transform block's reconstruction and rate before predicting the
       next, so the transform unit's short path sets the pace, and each sub-block adds its rate and
       distortion choice (five cycles): a mean of 12,197 cycles per SB and at most 12,201 in
       ``md_tq_p4_128x128`` against the stage's 8,000 mean and 12,000 bound. Larger fixed sizes are within
       budget. The short reconstruction loop takes a dependent 4x4 step in 10 cycles in its unit test
       (``tq_loop_perf``, Transform and Reconstruction Unit document, section 1.5), but only the coding
       walk of the search uses it. In this mode each sub-block also chooses among three candidates by their
       rates, which the loop leaves to the rate unit, so the loop alone does not remove the wait for
       the rate.
   * - Clock of 600 MHz in wv_md
     - With the transform unit as a black box and the port budgets of the top, wv_md misses by 216 ps
       between registers (``make build/syn_md_port/wv_md/run.json SYNTH_DIR=build/syn_md_port
       SYNTH_BLACKBOX=wv_tq``, synthesis document, sections 3.4 and 3.5), in 236 endpoints: the rate
       products of the fixed partition mode (-216 ps) and of the block engine (-79 ps), the guard test and
       guard units of the search walk (-203 ps and -149 ps), the partition cost (-78 ps), the segment
       counts and the transform command (-46 ps) and the best entry of the first tier (-29 ps). The port
       path from the walk's node level to ``md_prob_cost_en_o`` misses its output budget by about 112 ps
       by the estimate. Those runs were made on the RTL before the inter decision and the option lanes.
       The block engine's products, the first-tier compare and the filter information write were
       shortened afterwards and not synthesized again, and the option lanes were synthesized once at
       -149 ps (lane 3's edge select). This is the second attempt, and these are the best figures.
   * - Clock of 600 MHz in the short reconstruction loop
     - Synthesized alone with the port budgets of the top (``make synth SYNTH_TOPS=wv_tq_loop``), the loop
       with its 8x8 path misses 1,667 ps by 30 ps by the estimate of the layout and by 171 ps between
       registers, in 2,663 register endpoints (Transform and Reconstruction Unit document, section 7). The
       worst paths are the one-stage rounding steps of the 8-point passes and the level products. The 4x4
       stages, whose logic did not change, miss by up to 141 ps in this run, where they met with 88 ps to
       spare when the loop held the 4x4 path alone. Four runs of the loop were made while its 8x8 path
       was built, with the last of them on the present logic.
   * - Synthesis of the whole transform unit
     - The run of wv_tq alone (``make build/syn_registers/wv_tq/run.json SYNTH_SDC=syn/registers.sdc
       SYNTH_DIR=build/syn_registers``) was stopped by the build machine after 21 minutes, when it ran out
       of memory at 12.6 GB. The unit was synthesized in parts instead, and every part meets 1,667 ps
       between registers (synthesis document, section 3.2). Paths between the parts end at black boxes
       and are not timed by these runs.
   * - Synthesis of the whole top
     - The run of ``wv_venc_top`` has given no result. The last run was stopped after 36 minutes at
       11.3 GB, still in its main build step, when less than 3 GB of the 23 GB build machine were left
       (synthesis document, section 3.6). It did not hold the motion estimation unit. This is the second
       attempt. The release of the reset from the synchronizer to the flops of every unit is therefore
       timed only unit by unit, from the synchronizer output at the unit's port, and the top's reset tree
       is not timed.
   * - Stage E cycles with sub-pel refinement
     - The motion estimation unit takes a mean of 7,973 busy cycles per SB in ``me_model_smooth``
       (largest 8,024), within the stage's 8,000 by only 27 cycles (Motion Estimation Unit document,
       section 10). Intra estimation runs beside it.
   * - Coefficient rate timing
     - Trial synthesis of wv_tq_rate alone with the port budgets of the top (``make
       build/syn/wv_tq_rate/run.json``) missed 1,667 ps by 3 ps on the end of block of a beat into the
       ready queue. With ``registers.sdc`` the same RTL meets by 165 ps between registers (synthesis
       document, section 3.2). The run with the port budgets was not repeated.
   * - Layout of wv_tok
     - ``make pnr-wv_tok`` does not route clean. With the macro placer's own arrangement the router left
       1,229 violations, and with the sixteen macros in rows and 4 um halos it still had about 1,800 after
       five iterations, when the run was stopped. The extraction refuses the routed layout for its shorts,
       so no routed slack of wv_tok is given. Most are M4 spacing faults at the pin edges of the
       ``fakeregfile_128x64`` macros (synthesis document, section 4). wv_ctrl, with two macros, and wv_rc
       route clean. Units of 40,000 cells and more are not laid out by ``make pnr``.
   * - Per-layer reads of wv_rc
     - wv_rc reads its three-entry per-layer arrays (for example ``s_ref_q`` and ``fctl_rc_cfg_i``) with a
       two-bit layer index. The descriptor checks refuse a layer above 2, so the reads stay in range, but
       synthesis warns of eleven reads that can pass the end of an array, and ``make eq-wv_rc`` proves the
       routed netlist equal only with any value allowed there (synthesis document, section 5).
   * - Unit port paths at 600 MHz
     - Under the port budgets of the top (500 ps in and out), wv_bsw misses by 81 ps by the estimate of
       synthesis, from the beat FIFO read pointer of its symbol fetch to the output ``bsw_prob_rd_en_o``,
       and wv_lf by 9 ps with ideal clocks, from ``md_lf_mi_data_i`` to its chroma mask. Both meet between
       registers (synthesis document, section 3.1).
   * - Rate-control figures (``make rc-figures``)
     - With the slope classes and the step limit of the Rate Control Unit document, section 3.2, and
       inter blocks, testsrc2 at 640x360 in CBR at 4,000 kbit/s misses the 5% target (-17.40%, Encoder
       Transaction-Level Model, section 5.1). Its frames reach min_qindex 8, the run's own lower limit,
       at frame 13 and then average 87.4% of the budget. The step limit is not the main cause: a copy of
       the model without it, run once, reached qindex 8 three frames earlier and ended 15.88% below. The
       rule was not changed. Six runs at 640x360 were measured again on the present model, all within
       5%. The others were measured on earlier models: the pan's two runs at 1280x720 before the inter
       search charged the first tier's candidate reads (its three-layer run meets by a margin of 0.02%,
       +4.98%, on that model), and the remaining runs before the guard units of the 64-lane prediction
       engine. testsrc2 at 1280x720 in CBR at 16,000 kbit/s misses (-15.63%), because at min_qindex 8 its
       frames average 89.9% of the budget. Five of the 20 runs have not been measured with the present
       rule, all at 1280x720: testsrc2 in CBR at 4,000 and 8,000 kbit/s, and the pan in CBR at 8,000 and
       16,000 kbit/s and in capped VBR.
   * - Mutants without a killing test
     - M24 survives and is listed in ``dv/mutants/open_survivors.txt``. Its fault adds a fifth luma RAM
       whose read data drives nothing, and no proof of it finished, because the proof frontend refuses
       the out-of-range index as an error and, with the error lowered, reading the two copies of
       wv_md_obank did not finish within 300 s. M01 and M43 are waived. The proofs of M32, M47, M49 and
       M64 hold only under input rules that checkers assert in the tests (top-level testbench document,
       section 7.2), and M47 and M49 compare some outputs only where their consumer reads them.
   * - Assertion failures in long top-level runs
     - A concurrent assertion that fails in a top-level test is reported in every later cycle, and the
       run goes on to its watchdog. Mutant row M52 run against ``top_search_64_q40`` wrote a 4 GB log
       in about 9 minutes this way, so the mutant table now runs it against a unit test.
   * - Time of the CI run
     - The CI run holds lint, test, elab, coverage, formal and mutants and must stay under 150 minutes of
       processor time (aim, 30 minutes of wall time on eight cores). It does not. The C models of the
       tests are now built once as shared libraries, the coverage list holds eight top-level tests on a
       Verilator build compiled at -Og, two top-level tests moved to ``make test-search-long`` and three
       sequences lost a frame (Top-Level Testbench document, sections 8.3 and 10). The CI rehearsal
       (section 9 of that document) passed and took 158 minutes of processor time and 23 minutes of wall
       time on the eight-core machine with no other job, 105 minutes of it in the 297 tests of
       ``make test``, so the run is 8 minutes over the limit. The 64x64 frame sequences take
       most of the test time, because every frame costs about 50,000 cycles of setup, encode and write
       phase even with one SB.
   * - Cover points never hit in make coverage
     - The coverage runs reach neither the boolean coder's carry through a run of two 0xFF bytes
       (``wv_bool_enc_chk``, line 277) nor a fixed-partition top-left block of an inner SB with TM, D135,
       D117 or D153 (``wv_md_ctrl_chk``, line 50). Both are listed in ``dv/known_failing.txt``, so the
       target reports them without failing. Two macro models are not instantiated by the top, so the
       figure does not count them. The loop's 8x8 and inter paths are placed in wv_md but not issued to,
       so the transform folder reaches 85.7% of its lines and 79.4% of its branches, while the whole
       design stays at 94.4% and 92.2%.

1.2 Features not built
----------------------

The following features of the requirements are not built yet.

.. list-table:: Features not built
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Chain scheduler and sub-8x8 transform loop of the partition search
     - The option lanes of open 8x8 nodes and VERT beside HORZ run on keyframes and intra-only frames
       only. NONE beside the SPLIT subtree of larger nodes and the interleaving of chains across nodes
       are not built. The short reconstruction loop for 4x4 and 8x8 intra and inter blocks (wv_tq_loop,
       Transform and Reconstruction Unit document, section 1.5) is built, matches the encoder model in its
       unit tests and takes a dependent step in 10 cycles for a 4x4 block and 17 for an 8x8 block. The
       coding walk issues its 4x4 intra blocks to it, but the search walk does not, and the coding walk's
       8x8 and inter blocks still go through the transform unit (Partition and Mode Decision Unit
       document, section 18.1). The design review rows R3-1 and R3-2, which rely on these for the stage's
       budget, are therefore not met. On inter frames every option runs in lane 0, because the
       mode-information store has one working state.
   * - Coding stage beside the search
     - The coding walk takes every block's modes from the decision bank and codes its 4x4 intra blocks
       through the short reconstruction loop, but it still runs after the search walk of the same SB on
       the same block engine, transform block engine and edges. The coding stage that runs beside the
       search of the next SB, with the copies of review finding D-2 and the start rule of D-4, is
       described (Partition and Mode Decision Unit document, section 18.3) but not built.
   * - Prediction engine at 128 samples a cycle
     - Motion-compensated prediction reads one span of 72 bytes a cycle through the span port of wv_me
       from a copy of the window slots that the fill writes beside them, and filters it in 64 lanes
       (section 20.12). It reaches 57.7 samples a cycle on 64x64 blocks and 4.3 on 8x8 blocks, and 24.0
       on the mixed jobs of ``md_mc``. The 128 samples a cycle that the architecture plans (a 16x8 block
       a cycle with a 23x15 reference area) need up to 15 rows of the reference a cycle, which the copy's
       single word a slot does not give, so the copy is not banked by row, the span port is not retired
       and its arbitration and checks remain in wv_me, wv_md and the top. The copy doubles the window RAM of
       motion estimation. wv_me with it meets the clock in synthesis (``make synth``, 268 macros,
       422,140 square micrometres, synthesis document, section 3.1).

1.3 Known weaknesses
--------------------

The following weaknesses were found by the unit designers, the verifiers or the reviews, and are not fixed.

.. list-table:: Known weaknesses
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Detail
   * - Inter guard units of the RTL and the model
     - The inter units of a block are formed twice, by ``inter_units`` in wv_md_inter_pkg and by the
       model's block units, and no unit test compares the two for every shape. A slip in the RTL's shift
       that charged a 64x64 block one source word instead of 256 passed every unit test and was caught
       only by the stream comparison of ``top_inter_pan_fast_192x64``.
   * - Source port of the inter first tier
     - The first tier's source copy yields the shared source port to the transform block engine, so its
       length depends on that engine's reads for the block before. The guard charges
       ``max(w / 16, 1) * h`` cycles for it whatever the sharing, and the unit tests of the first tier
       time it with the port free.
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
       search mode is compared in the unit test tb_md_search with the encoder model's search on
       keyframes without tiles or ROI. The top-level tests compare against the encoder model, which was
       written from the documents only.
   * - Search quality measured on the model only
     - ``make search-quality`` runs the model's pruned search against its exhaustive search, with a worst
       excess of 2.16% at SEARCH_CTRL 0x4E200003. The first tier ranks modes by the open-loop intra
       estimation costs, and rectangles and sub-8x8 shapes estimate a missing mode with the third
       candidate's cost.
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
   * - Boolean coder proof, carry through 0xFF bytes
     - The proof in which a decoder in the harness recovers every bin reaches a carry through two 0xFF
       bytes only after a fixed opening of nine bins (``bool_enc.opening``, depth 20, reached at step
       18). With every bin free it holds to depth 12 (``bool_enc.decode``), which is too shallow for
       that carry. Both let the split take five values only.
   * - Formal depths
     - The shadow port proof (``shadow.ports``) is bounded at 26 cycles and covers one frame. The AXI
       progress bound is combined from the splitter and master proofs, and the read and write channels
       between them are in neither (Formal Proofs, section 3.5).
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
   * - Rate-control grant latency
     - A bucket-mode grant took up to 127 cycles in ``rc_random``, on the serial part of every frame.
   * - Rate-control timing
     - With the slope class and the step limit, wv_rc meets 1,667 ps by 174 ps between registers at
       the slow corner (``make synth SYNTH_TOPS=wv_rc``, Rate Control Unit, section 7.3). The wv_rc
       row of the synthesis document is older.
   * - Rate-control mutants
     - Of the six rows drawn over the lines of the slope classes and the step limit (M65 to M70), the
       three control rows are killed by ``rc_random`` and the three data rows fell on reset values that
       are proved equivalent. No row lies on the slope class comparisons or on the limit of 24. The
       three proofs are one-step inductions, and a killed row run under them ends with an induction
       counterexample, not a failed base case, so ``prove.py --control`` does not accept it as a
       control and none is run by ``make mutant-proofs``.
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
       prob_adapt, and the cost tables take 863 cycles of setup. Both count against the 30,000-cycle
       serial remainder of a frame.
   * - Reference slot size check
     - An inter frame whose LAST, GOLDEN or ALTREF slot holds a buffer of another size ends with
       CONFIG_ERROR. Every size change makes a keyframe that refreshes all eight slots, so no legal
       sequence reaches the check, and no test does.
   * - Hidden frames that refresh no slot
     - The check stream shows a hidden frame through a show_existing_frame header of a slot it
       refreshes. A hidden frame with refresh_frame_flags 0 is compared with the model only.
   * - Random sequences
     - The random descriptor sequences of the top-level tests are drawn by bash's RANDOM from a fixed
       seed, so another bash version can draw other sequences. Each run prints the seed and keeps its
       description in the test's output folder.
   * - Repeated logic in the short loop
     - The 8x8 path of the short reconstruction loop repeats parts of the 4x4 path: the quantizer
       constants stage (``wv_tq_loop8`` against ``wv_tq_loop``), the edge substitution and DC sums of the
       predictor (``wv_tq_loop_pred8`` against ``wv_tq_loop_pred``), and the stage structure of the 8-point
       forward and inverse passes (``wv_tq_loop_fwd8`` and ``wv_tq_loop_inv8``). One module parameterized
       by size would serve each pair. They were left apart because the loop misses the clock and its
       stages are still to be reworked.
   * - Simulator consistency checks
     - ``make test`` runs the simulator with its own consistency checks off (Tools of the project, section 3),
       which took the processor time of ``top_kf_64_p1_q40`` from 90 s to 35 s. Assertions, ``$error``,
       ``$fatal`` and ``unique case`` violations were seen to behave the same on a small case only.
       ``SIM_CHECK=on`` runs the tests with the checks.
   * - Stop during a search walk
     - ``md_stop_search`` stops a frame in the middle of a search walk and checks the fixed-partition
       frame after it against the unit reference. At the top level, ``top_inter_stop_search_64x64``
       stops a searched inter frame during its walk and compares the two searched inter frames after
       it with the model. No test stops a keyframe or intra-only frame during its search walk.
   * - Motion estimation logic held twice
     - The coarse and refined selections share one capture and step module (wv_me_sel_step), and the
       integer search and the sub-pel engine take their clamped slot row from wv_me_pkg::slot_row. The
       strip reach clamp and the slot wrap of a row are still formed in separate copies in the sub-pel
       engine and the span reader for mode decision.
   * - Source bank order on inter frames
     - Each source bank goes to intra estimation, then to motion estimation, then to mode decision, so
       on inter frames mode decision takes an SB only after wv_me has copied it, and wv_me's pace
       (up to 8,024 busy cycles per SB in its unit tests) joins stage E's. In ``top_seq_inter_io_128``
       (128x128, four SBs, 20 % stalls) the encode phase of the two inter frames took 40,665 and 43,431
       cycles, against 34,893 for the keyframe and 34,945 for the intra-only frame. The SB pace of
       larger inter frames with wv_me running has not been measured.
   * - MV field checks at the top level
     - The top-level testbench checks, from the bus alone, that each frame writes every entry of its
       SBs exactly once into one buffer of the pool that it does not read, that entries outside the
       frame and every entry of keyframes and intra-only frames are zero, and that window and MV
       field reads occur on inter frames only (Top-Level Testbench, section 2.4). The field of every
       committed inter frame is also compared with the model's. The read checks have not been shown to
       fail on a planted fault.
   * - Netlist from power-up
     - The first synthesis run of wv_md warned that, started from unknown values, the netlist can give
       an unknown ``md_prob_cost_en_o`` from the intra predictor's ``filt_tx_q``, which now has a reset.
       Outside rtl/md, rtl/tq, rtl/me and rtl/rc, the registers of clocked blocks without reset were
       searched for use in an expression that drives a valid, ready, enable, state, count or last
       signal, and each one found was read. Those that reach such a signal were given a reset: the
       predictor's last-beat flag, the load word and stage-B beat record of intra estimation, the bin
       counts of the symbol expander, the frame-end item of the probability engine, and the count
       address and stage-A record of the tokenizer. A register that reaches control only through
       other logic can be missed by this search. In rtl/md it found the frame configuration of
       wv_md_seq (SB counts, tile columns, search and pruning flags), which feeds its state machine
       and was not changed because that unit is being changed elsewhere. The other registers it
       found in rtl/md, rtl/tq and rtl/me were not read. Registers that sit in a block with reset but
       are missing from its reset branch were not searched. Synthesis has not been rerun, and no
       netlist has been simulated from unknown values.
   * - Short reconstruction loop area
     - The loop synthesizes to 718,797 cells and 89,228 square micrometres (``make synth
       SYNTH_TOPS=wv_tq_loop``), six times the area it had with its 4x4 path alone. The 8x8 path holds
       32 copies of the 8-point networks, each forming the DCT and the ADST side by side, and 64 quantizer
       lanes, so that a whole block passes each stage in one cycle.
   * - Loop results against the decoder
     - The unit tests of the short reconstruction loop compare every output with the encoder model, whose
       inverse transforms follow the ffmpeg decoder. No test runs the loop's output through the decoder,
       because mode decision does not use the loop yet.
   * - Loop inverse passes outside the specification's range
     - The 8x8 inverse passes of the loop regroup the decoder's 32-bit sums, so they equal the decoder
       only while no sum overflows 32 bits, and the 4x4 and 8x8 quantizers leave out the 16-bit limit.
       The loop's own levels stay far inside both ranges, and its bound checkers assert the coefficient
       and dequantized ranges, but levels from elsewhere must not be fed to it.
   * - Loop stop during an 8x8 command
     - ``clear_i`` drops the buffered beats of a partly taken 8x8 command, but ``tq_loop_stop`` clears
       only between commands, so no test stops the loop in the middle of an 8x8 command's beats.
   * - Simulator crash
     - One run with memory tracing ended in a crash of the simulator's foreign code. It was not
       reproduced.
   * - Inter first tier in the coding walk
     - On inter frames every block of the coding walk runs the inter first tier again, because the
       reference MV list gives the contexts and vector difference of its item and the mode-information
       store takes the block as it ends. Only the kind of the block comes from the decision bank, and the
       bound assertion of wv_md_srch_chk compares the reference, inter mode and vector of that first tier
       with the bank's. The first tier's prediction work is spent twice.
   * - Decision bank check
     - No unit test compares the decision bank with the model's search decisions directly. The bank is
       checked through the streams of the search tests, which code from it, and by the assertion above
       on inter frames.
   * - Short loop command timing
     - The loop command is driven from the read selects of two queues in the transform block engine
       (neighbours and source beat) into the loop's prediction, where the loop alone met its port budget
       with 43 ps to spare. wv_md has not been synthesized with the loop, the decision bank or the new
       queues.
   * - Loop files of the fixed-partition unit test
     - tb_md.f names the short loop's files and the RAM FIFO of the inter prediction
       (wv_tq_ram_fifo) one by one, because the transform stand-in of that testbench takes the module
       name wv_tq. A module added to the loop must be added to that list.
