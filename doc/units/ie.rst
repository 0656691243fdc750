===============================
Intra estimation (wv_ie)
===============================

1. Design
=========

Intra estimation runs in stage E, one SB ahead of mode decision. For every
square luma block from 4x4 to 64x64 and for every chroma block, it predicts
all ten VP9 intra modes open loop from source pixels, measures each
prediction by SATD, adds a fixed rate per mode and keeps the three cheapest
modes. Mode decision reads the three candidates per block from a two-bank
candidate table and re-ranks them closed loop.

The unit contains the following parts:

* a local copy of the SB source, loaded once from the source bank;
* a line buffer holding the bottom source row of the SB row above, and a
  register copy of the right source column of the SB to the left;
* a block sequencer that walks every transform block of the SB, assembles its
  edges and reads its source pixels 32 a beat;
* five intra predictors (wv_intra_pred) and five SATD units working in
  lockstep on one transform block, so that every block passes twice, with
  modes 0 to 4 in the first pass and modes 5 to 9 in the second;
* the cost unit, which adds the rate, sums transform blocks into blocks,
  selects three candidates and writes the candidate table.

The predictor is decoder exact and is shared with mode decision, which
instantiates it on reconstructed pixels (section 2).

2. Intra predictor (wv_intra_pred)
==================================

2.1 Operation
-------------

The predictor takes one request per transform block and returns the
prediction in raster order, 32 pixels a beat. A block of N x N pixels takes
max(1, N*N/32) beats, and a 4x4 block is one beat whose lanes 16 to 31 are
zero. Requests are accepted back to back, one per cycle when the block has one
beat, and the beats of successive requests follow each other without gaps.
The first beat leaves five cycles after its request is accepted when the
output is not stalled.

The predictor has five pipeline stages: request capture, edge substitution,
edge sums for DC in four partial sums per side, filtered edges with the DC
value, and beat output. The source index of every lane is formed one cycle
ahead, beside the beat counter, so that the output stage holds only the pixel
select and the TM sum.

The predictor applies the edge substitution of the VP9 decoder itself. The
caller supplies the pixels and counts them (section 2.3), and never fills in
127, 129 or repeated pixels.

2.2 Ports
---------

The ports are listed in the following table.

====================  ===  ==================  ============================================
Port                  Dir  Type                Meaning
====================  ===  ==================  ============================================
clk_i                 in   logic               clock
rst_ni                in   logic               asynchronous reset, active low
clear_i               in   logic               drops every request and beat in flight
req_valid_i           in   logic               request valid
req_ready_o           out  logic               request accepted
req_mode_i            in   wv_pred_mode_e      intra mode, DC_PRED to TM_PRED
req_tx_size_i         in   wv_tx_size_e        transform size
req_above_i           in   [63:0][7:0]         row above, from the block's first column
req_above_avail_i     in   [6:0]               pixels of req_above_i that exist
req_left_i            in   [31:0][7:0]         column to the left, top to bottom
req_left_avail_i      in   [5:0]               pixels of req_left_i that exist
req_above_left_i      in   [7:0]               pixel above and left of the block
pred_valid_o          out  logic               beat valid
pred_ready_i          in   logic               beat accepted
pred_o                out  [31:0][7:0]         predicted pixels, lane 0 first
pred_last_o           out  logic               last beat of the block
====================  ===  ==================  ============================================

2.3 What the caller supplies
----------------------------

The caller supplies, for a transform block of N x N pixels whose first pixel
is at column x and row y of its plane, unfiltered reconstructed pixels as the
decoder holds them when it predicts this block. The following definitions are
used:

* ``W`` is the decoded plane width aligned to 8 luma pixels (MiCols * 8 for
  luma and MiCols * 4 for chroma), and ``H`` is the aligned height likewise.
* The row above exists when y is above 0 in the frame. Tile columns do not
  limit it.
* The column to the left exists when x is not the first column of the
  block's tile column.
* ``R`` is 4 when N is 4 and the transform block is not in the rightmost
  transform column of its block, and 0 otherwise. For a luma BLOCK_4X4 the
  block is the 8x8 it belongs to, so R is 4 for the left 4x4 column. For
  chroma the block is the chroma block (a 4x4 chroma transform of an 8x8 luma
  block has R = 0).

The ports then hold the following values.

==================  ==========================================================
Port                Value
==================  ==========================================================
req_above_i         pixel (y - 1, x + j) in entry j, for j below
                    req_above_avail_i. Other entries are ignored.
req_above_avail_i   0 when the row above does not exist, otherwise
                    min(W - x, N + R)
req_left_i          pixel (y + i, x - 1) in entry i, for i below
                    req_left_avail_i. Other entries are ignored.
req_left_avail_i    0 when the column to the left does not exist, otherwise
                    min(H - y, N)
req_above_left_i    pixel (y - 1, x - 1) when both the row above and the
                    column to the left exist. Ignored otherwise.
==================  ==========================================================

Every pixel is taken before loop filtering, so at the top of an SB row the
row above comes from the copy kept before the loop filter ran. The decoder
predicts no transform block that starts at column W or beyond, or at row H or
beyond, so the rule never meets a count below 1. Above-right pixels (entries N to N + 3 of a 4x4 transform) always lie
inside the columns of the block that is being predicted, so they are decoded
before it, whether they belong to the block above or to the transform block
above and right inside the same block.

2.4 Edge substitution
---------------------

The predictor forms the edges of the block as follows, where ``a`` is the
above count after limiting it to 8 for 4x4 and to N for larger transforms,
and ``l`` is the left count limited to N:

* Above pixel j, for j from 0 to 2N - 1, is req_above_i[min(j, a - 1)], or 127
  for every j when a is 0. Transforms larger than 4x4 therefore repeat pixel
  N - 1 for their above-right half.
* Left pixel i is req_left_i[min(i, l - 1)], or 129 when l is 0.
* The above-left pixel is req_above_left_i when a and l are both nonzero, 129
  when only a is nonzero, and 127 when a is 0.
* DC_PRED averages both edges when both exist, only the existing one when one
  exists, and gives 128 when neither exists.

The directional modes, V_PRED, H_PRED and TM_PRED then follow the VP9
specification on these edges. D45_PRED gives above pixel 2N - 1 at the
positions where row plus column is 2N - 2 or more. The fills give, for every
mode, the result that the decoder gets by replacing the mode (for example a
TM_PRED block without a left column is predicted as V_PRED).

3. Intra estimation interface
=============================

The ports of wv_ie are listed in the following table. The source read port
and the candidate read port have a latency of one cycle.

=======================  ===  ===================  =======================================
Port                     Dir  Type                 Meaning
=======================  ===  ===================  =======================================
clk_i                    in   logic                clock
rst_ni                   in   logic                asynchronous reset, active low
fctl_ie_stop_i           in   logic                drop the frame, return to idle
fctl_ie_pipe_start_i     in   logic                first SB of a frame may start
fctl_ie_enc_cfg_i        in   wv_frame_cfg_t       frame configuration
ie_fctl_done_o           out  logic                pulse after the last SB of the frame
mem_ie_src_valid_i       in   logic                a source bank is full
mem_ie_src_bank_i        in   [1:0]                index of that bank
ie_mem_src_done_o        out  logic                pulse, the bank is released
ie_mem_src_addr_o        out  [10:0]               {bank, word} read address
ie_mem_src_en_o          out  logic                read enable
mem_ie_src_data_i        in   [127:0]              source word, one cycle after the enable
ie_md_cand_valid_o       out  logic                a candidate bank is full
ie_md_cand_bank_o        out  logic                index of that bank
md_ie_cand_done_i        in   logic                pulse, mode decision released the bank
md_ie_cand_addr_i        in   [9:0]                {bank, entry} read address
md_ie_cand_en_i          in   logic                read enable
ie_md_cand_data_o        out  wv_ie_cand_t         entry, one cycle after the enable
ie_prob_cost_en_o        out  logic                cost table read enable
ie_prob_cost_addr_o      out  [15:0]               cost table address
prob_ie_cost_i           in   [15:0]               cost entry, two cycles after the enable
=======================  ===  ===================  =======================================

The unit reads only mi_cols, mi_rows, sb_cols, sb_rows and tile_cols_log2 of
the configuration, and holds them from fctl_ie_pipe_start_i to the end of the
frame. It releases each source bank in the cycle after the last word of the
bank is sampled from mem_ie_src_data_i, which is before its estimation starts.

4. Cost rule
============

4.1 Transform blocks
--------------------

Each block is predicted transform block by transform block from source
neighbours, with the transform size min(block size, 32) for luma. A chroma
block is a single transform block (4x4 chroma for an 8x8 luma block up to
32x32 chroma for a 64x64 luma block). Luma 4x4 blocks are BLOCK_4X4 blocks.

The prediction of a transform block follows section 2, with source pixels in
place of reconstructed ones. Its inputs are taken as the decoder would take
them for a block of that size at that position, so the counts of section 2.3
hold with W and H from mi_cols and mi_rows. The row above the SB comes from
the source row above it and the column left of the SB from the source column
left of it. Source pixels past the frame edge are those of the source bank,
which repeats the last column and row.

A transform block whose first column is at W or beyond, or whose first row is
at H or beyond, is never decoded. Its SATD counts as 0.

4.2 SATD
--------

The residual is ``r = source - prediction`` per pixel. Its SATD uses
unnormalized Hadamard transforms with entries of +1 and -1:

* A 4x4 transform block takes the 4x4 Hadamard transform ``C = H4 r H4``, and
  its SATD is ``(sum of |C| + 1) >> 1``.
* A larger transform block is divided into 8x8 sub-blocks. Each takes the
  8x8 Hadamard transform ``C = H8 r H8``, contributes ``(sum of |C| + 2) >> 2``,
  and the SATD of the transform block is the sum of these contributions.

The order of the Hadamard rows does not change the result.

4.3 Block cost
--------------

The cost of mode m for a block is the sum of the SATD of its transform
blocks, plus RATE[m]. For a 64x64 block this sums the four 32x32 transform
blocks, and for a chroma block it sums the U block and the V block.

RATE[m] is the mode's entry in the frame's bit-cost tables (Probability
Engine Unit, section 7), shifted right by 6 bits, which gives quarter bits.
Stage E runs ahead of mode decision, so the final modes of the blocks above,
of the left SB and of the blocks of the same SB are not known. Every block
therefore takes one fixed context:

* a luma block uses the y mode entry at context 0 (address 18432 + m), which
  on an intra frame is the keyframe context with DC_PRED above and DC_PRED to
  the left, and on an inter frame is size group 0;
* a chroma block uses the uv mode entry after y mode DC_PRED (address 20032
  + m).

The unit reads these twenty entries through its cost port when
fctl_ie_pipe_start_i is asserted, one a cycle, and holds them for the frame.
The reads end within 22 cycles, long before the first cost is formed, because
the first SB copies its source bank for 384 cycles first.

Costs are 24-bit unsigned and never saturate, because the largest possible
cost is about 2.1 million. RATE[m] is at most 224 (an entry of 14,336).

4.4 Candidates
--------------

The three modes of lowest cost are kept, in increasing cost. Two equal costs
are ordered by the lower mode number first.

5. Candidate table
==================

The table has two banks of 512 entries, used in ring order, one bank per SB.
The entry address inside a bank is given in the following table, where x and
y are the block's column and row inside the SB, counted in blocks of its own
size in its own plane.

=====================  ===========================  ==================
Block                  Chroma block (U and V)       Entry
=====================  ===========================  ==================
luma 4x4                                            y * 16 + x
luma 8x8                                            256 + y * 8 + x
luma 16x16                                          320 + y * 4 + x
luma 32x32                                          336 + y * 2 + x
luma 64x64                                          340
(of luma 8x8)          4x4                          344 + y * 8 + x
(of luma 16x16)        8x8                          408 + y * 4 + x
(of luma 32x32)        16x16                        424 + y * 2 + x
(of luma 64x64)        32x32                        428
=====================  ===========================  ==================

Entries 341 to 343 and 429 to 511 are not written. Each entry is a
wv_ie_cand_t (package wv_ie_pkg) of 84 bits, laid out as shown below.

========  =============  =======================
Bits      Field          Meaning
========  =============  =======================
[3:0]     cand[0].mode   best mode
[27:4]    cand[0].cost   its cost
[31:28]   cand[1].mode   second mode
[55:32]   cand[1].cost   its cost
[59:56]   cand[2].mode   third mode
[83:60]   cand[2].cost   its cost
========  =============  =======================

A bank is handed to mode decision (ie_md_cand_valid_o) once all 426 entries
of the SB are written, and it is written again only after md_ie_cand_done_i.

6. Operation
============

6.1 SB sequence
---------------

An SB starts when a source bank is offered and a candidate bank is free. The
unit reads the eight line buffer words of its SB column, copies the 384 words
of the source bank into eight local RAM banks, releases the source bank, and
writes the bottom luma and chroma rows of the SB into the line buffer in
place of the row it has just read. The right column of the SB is kept for
the next SB in the row.

Every source word is registered as it arrives, and the copy banks, the line
buffer and the right column are written from that register one cycle later.
The port then drives no write select directly, which leaves room for the hold
delay that layout adds on input paths. The walk starts in the cycle after the
last copy write, one cycle after the source bank is released. The SB edges
and sizes are captured in the cycle after the SB starts, so that
mem_ie_src_valid_i drives only the load control. The configuration registers
follow fctl_ie_enc_cfg_i while the unit is idle, so fctl_ie_pipe_start_i
drives only the state.

The block sequencer then walks the transform blocks in the following order:
luma 4x4, 8x8, 16x16 and 32x32, then chroma 4x4, 8x8, 16x16 and 32x32. Inside
a size the blocks go in raster order, and each chroma position runs its U
block and then its V block. Every transform block runs its two passes back to
back. Its row above and column to the left come from the SB neighbours at the
SB edge, and otherwise from the bottom rows and right columns of the blocks of
the same size already walked, which the sequencer captures from the source
beats of the second pass. The SB is done, and its candidate bank is handed to
mode decision, when all 426 entries have been written.

6.2 Stop
--------

fctl_ie_stop_i clears the sequencer, the predictors, the SATD and cost
pipelines, the beat FIFO and both candidate banks in the cycle after it, and
the unit returns to idle. No source bank is released and no candidate bank
is handed over after a stop. A new frame starts with fctl_ie_pipe_start_i.

6.3 Throughput
--------------

The unit spends 385 cycles copying the source bank, with the 8 line buffer
reads overlapped and one cycle for the source word register, and then
streams the transform blocks. Every transform block takes two passes of
max(1, N*N/32) beats at one beat a cycle. With 256 + 64 + 16 + 4 luma and
2 * (64 + 16 + 4 + 1) chroma transform blocks this is 2,048 beats per SB,
followed by a pipeline drain of about 23 cycles. The SATD unit takes eight
stages from residual to result: input, row transforms, column sums, sub-block
merge, magnitudes in sums of four, sums of two frequencies, sub-block sums and
the block total.

The figure measured by the test ie_random of make test is given in the
following table. It counts from fctl_ie_pipe_start_i to ie_fctl_done_o over
a frame of six SBs, including up to 20 idle cycles per SB in the source bank
model, and divides by the number of SBs.

==============================  ==============  ==========
Figure                          Budget          Measured
==============================  ==============  ==========
Cycles per SB, stage E share    about 3,000     2,328
==============================  ==============  ==========

7. Verification
===============

The testbenches are in dv/units/ie and their C++ reference model is
dv/units/ie/ie_ref.cc. The model is written from the VP9 specification,
ffmpeg's decoder behaviour (its edge preparation and its predictors) and
sections 2 and 4 of this document. It takes the decoder's own variables
(row above present, column to the left present, right neighbour decoded,
pixels up to the aligned frame edge) and prepares the edges as the decoder
does, so the caller rule of section 2.3 is checked by the testbench that
converts those variables into port values. The tests are listed in the
following table.

===========  ==========  =====================================================
Test         Testbench   Checks
===========  ==========  =====================================================
ie_pred      tb_ie_pred  Every mode, size and availability combination with
                         full and truncated edges, then 3,000 random requests
                         with saturating pixels in some, under random output
                         back-pressure. Every beat and pred_last_o are
                         compared with the model.
ie_random    tb_ie       A 136x72 random frame (six SBs, partial SBs on the
                         right and at the bottom). Every written entry of
                         every SB is read through the candidate port and
                         compared with the model, with random delays on both
                         bank handshakes.
ie_synth     tb_ie       A 130x70 frame of ramps, stripes, edges and flat
                         areas with two tile columns (a tile starts at SB
                         column 1), after a stop in the middle of the first
                         SB of an aborted frame.
ie_wide      tb_ie       A 320x136 synthetic frame of 15 SBs in four tile
                         columns (tiles start at SB columns 0 to 3).
ie_reset     tb_ie       A reset in the middle of the first SB, with every
                         port checked quiet during reset, then a 136x72
                         random frame started in the first cycle after it.
===========  ==========  =====================================================

In every test the cost port is served by a model of two cycles of latency
whose twenty entries are random (0 now and then, up to 14,336), and every
other address reads 0. The testbench checks that each frame start makes
exactly twenty reads, and the reference takes the rates from the entries.

The bound checkers (wv_intra_pred_chk, wv_ie_chk, wv_ie_cost_chk) check the
request and beat handshakes, the beats per block of the predictor, the source
bank reads and releases, that no copy bank is read before the last word of
the SB is written, the lockstep of the five predictor and SATD units,
the alignment of source and prediction beats, the selection slot of the
64x64 block, the number of table writes, the twenty rate reads after a frame
start and that no cost is formed while they run.

8. Known limitations
====================

* The unit meets 600 MHz between registers in ``make synth`` with 156 ps to
  spare (synthesis document). Its worst path runs from the merged SATD
  column sums into the sums of four magnitudes.
* Each SATD unit keeps 256 column sums and 256 merged sums in flops, which
  makes the five SATD units the larger part of the unit's registers. A
  time-multiplexed column transform would be smaller.
* A testbench prints its final line whatever the bound checkers reported. A
  failed assertion still makes the simulator exit with 1, which fails the
  test.
