=====================================
Transform and reconstruction (wv_tq)
=====================================

1. Design
=========

The transform unit takes one transform block at a time from mode decision,
forms the residual, applies the forward 2-D transform, quantizes, dequantizes,
runs the decoder's inverse transform, adds the prediction and returns the
reconstruction, the quantized levels, the end of block, the squared error and
a rate. Every result is defined below as integer arithmetic, so that the
encoder model can match it bit for bit.

Blocks travel in raster order, 32 samples a beat. A block of N x N samples
takes max(1, N*N/32) beats. A 4x4 block is one beat whose lanes 16 to 31 are
unused (zero on the outputs). Several requests may be in flight, and every
output comes back in request order.

Blocks of 16x16 and 32x32 take the long path, and blocks of 4x4 and 8x8 take
the short path of section 1.2. Both compute the results of sections 3 to 6.

1.1 Long path
-------------

The long path is a chain of 32-lane stages with four transpose buffers::

  residual -> row fwd -> T -> col fwd -> T -> quant -> dequant
           -> row inv -> T -> col inv -> T -> recon, SSE

Each stage takes one beat a cycle and holds it while its output is not taken.
A beat holds 32 / N whole rows (or columns, after a transpose), so every 1-D
pass works inside the beat. The forward passes multiply each lane's matrix row
against its vector and add the products in wide integers, with 16 multipliers
a lane. The 32-point DCT folds its inputs first (``x[n] + x[31-n]`` for even
rows, ``x[n] - x[31-n]`` for odd rows), which keeps its sums exact. Only the
exact sums of section 3 matter, so any other exact evaluation of them gives the
same result. The inverse passes follow the decoder's butterfly network in
eight steps, which alternate between multiplication (with its rounding) and
addition.

Each step of the long path is cut into pipeline stages that fit the clock of
600 MHz. The stages of each part are given in the following table.

==================  ======  ===================================================
Part                Stages  Work
==================  ======  ===================================================
Forward pass        5       inputs and folded 32-point inputs, products, sums
                            of four products, sums of pairs, final sum with
                            rounding shift and saturation
Quantizer           10      magnitude and step lookups, rounded magnitude, two
                            partial products of the reciprocal, their sum,
                            level and dequantized value, 16-bit limit and
                            signs, scan position, largest position of four
                            lanes, of sixteen lanes, running end of block
Inverse pass        12      each of the four multiply steps in two stages (the
                            two products of each output, then their sum and
                            rounding), each of the four add steps in one
==================  ======  ===================================================

The quantizer puts its level beat into the level FIFO ten cycles after the
coefficient beat enters it when nothing stalls. Consumers of the levels see only this delay
change with the stage count, because every stage and FIFO of the path passes
beats by valid and ready.

Each transpose buffer has 32 banks of 64 words by 16 bits (wv_ram_1r1w) and
holds two blocks, so that one block is written while the previous one is
read. Element (r, c) of a block is stored in bank ``((r + c) mod N) + N * (r
mod G)`` at row ``r / G``, where G is the number of rows in a beat (4, 4, 2, 1
for N = 4, 8, 16, 32). Every written and every read beat then touches each
bank once. A block is read out once its last beat is written.

The source and prediction of every beat wait in a RAM FIFO of 256 beats until
the reconstruction of that beat arrives. The levels leave through a RAM FIFO
of 64 beats, and the end of block waits in a FIFO of 64 blocks for the squared
error of its block.

1.2 Short path
--------------

The short path (wv_tq_short) holds a whole 4x4 or 8x8 block in one word of
64 lanes, so every transpose is wiring and no transpose memory is needed. The
first beat of an 8x8 block waits in a register, and the block enters with its
second beat. Each forward pass multiplies every lane's matrix row against its
vector with 8 multipliers a lane, and each inverse pass runs the decoder's
butterfly stages of section 5. The stages are listed in the following table.

========  ==============================================================
Stage     Work
========  ==============================================================
1         residual, steps, reciprocals and rounding terms of qindex
2 to 4    row forward transform: products, sum, rounding shift
5 to 7    column forward transform: products, sum, rounding shift
8 to 11   rounded magnitude, reciprocal product, level and dequantized
          value, 16-bit limit and signs
12 to 17  row inverse transform (a 4x4 block uses 12 and 13 only)
18 to 23  column inverse transform (a 4x4 block uses 18 and 19 only)
24 to 26  reconstruction and clip, squares, two half sums
========  ==============================================================

A 4x4 block leaves each inverse pass after two stages. To keep the order
and to avoid a collision where the paths rejoin, a 4x4 block enters no
earlier than nine stage advances after the last 8x8 block. The stages advance
together and stall only when an output queue is full or the kept samples of
the arriving block are not yet read.

The levels leave stage 11 for a RAM FIFO of 32 blocks. It must hold the
levels of every block behind the quantizer, because the consumer takes the
levels of a block only after the outputs of every older block. The source and
prediction wait in a RAM FIFO of 32 blocks, and the reconstruction and result
in queues of 8 blocks each. These queues let short blocks finish behind a long
block without holding up the beats of later blocks. The end of block is found
in stages 12 and 13 and in the first column inverse stage.

1.3 Output order
----------------

Each output port keeps a queue of 32 entries with the path and size of every
request taken, and takes its beats from the path at the head of that queue,
so the two paths never reorder the outputs. A result from the short path is
not shown before the last recon beat of its block is on offer.

1.4 Rate path
-------------

The rate of section 6.1 is computed by wv_tq_rate from the level beats as the
two paths deliver them in request order. The beats then wait for the
consumer in a RAM FIFO of 64 beats of their own, so a consumer that takes
levels block by block never holds up the rate of a later block. A raster pass takes
one beat a cycle. It forms every position's token and energy, its context
from the energies of its own beat and of the last row of the beat before, and
the sign and extra-bit costs, which depend on the level alone. Token and
context are written into a store in scan order, whose wiring is fixed for
each size and scan, and the end of block is found in the same stage. The
more-coefficients rule and the end of block need the whole block, so a scan
pass then reads the store 32 scan positions a cycle, up to the chunk that
holds the end of block, looks up each position's components among the six
contexts of its band, and sums the terms of section 6.1.

The store has four buffers of 7 bits a position. Three hold any block and the
fourth holds blocks of 4x4 and 8x8 only. A block takes the lowest free buffer
that fits at its first beat and frees it when its last chunk is read, so a
4x4 block holds a buffer for four cycles and the raster pass keeps one block
a cycle.

The components of two slices are held in registers of 36 contexts each, and
both are dropped at every frame start (``fctl_tq_frame_start_i``), because a
new frame has new tables. A block is given a held slice before its scan
pass. A block whose slice is not
held waits for a load of the slot no waiting block uses, six band reads of the
probability engine, which takes nine cycles. The load is started as soon as
the request is taken, so it is hidden when the request runs far enough ahead
of its levels. The rate joins the result in request order. The paths' level
output is held while no buffer is free or the FIFO is full, and the result of
a block is offered only once its rate is ready.

2. Interface
============

The ports are listed in the following table. All handshakes are valid and
ready. The request comes first, then the beats of its block.

=======================  ===  ================  ==========================================
Port                     Dir  Type              Meaning
=======================  ===  ================  ==========================================
clk_i                    in   logic             clock
rst_ni                   in   logic             asynchronous reset, active low
fctl_tq_stop_i           in   logic             drop every block in flight
fctl_tq_frame_start_i    in   logic             new cost tables, drop the held slices
md_tq_req_valid_i        in   logic             request valid
tq_md_req_ready_o        out  logic             request accepted
md_tq_req_i              in   wv_tq_req_t       size, type, qindex, chroma, nz_ctx,
                                                  is_inter, tag
md_tq_beat_valid_i       in   logic             source and prediction beat valid
tq_md_beat_ready_o       out  logic             beat accepted
md_tq_src_i              in   [32][7:0]         source samples, lane 0 first in raster
md_tq_pred_i             in   [32][7:0]         prediction samples, same order
tq_md_rec_valid_o        out  logic             recon beat valid
md_tq_rec_ready_i        in   logic             recon beat accepted
tq_md_rec_o              out  [32][7:0]         reconstructed samples
tq_md_coef_valid_o       out  logic             level beat valid
md_tq_coef_ready_i       in   logic             level beat accepted
tq_md_coef_o             out  [32][15:0]        quantized levels, two's complement
tq_md_rsp_valid_o        out  logic             result valid
md_tq_rsp_ready_i        in   logic             result accepted
tq_md_rsp_o              out  wv_tq_rsp_t       tag, eob, SSE, rate
tq_prob_cost_en_o        out  logic             cost table read (Probability Engine Unit,
                                                  section 7.4)
tq_prob_cost_addr_o      out  [6:0]             slice*6 + band
prob_tq_cost_i           in   [1187:0]          six contexts of components
=======================  ===  ================  ==========================================

The request fields nz_ctx (above nonzero plus left nonzero, 0 to 2) and
is_inter (0 for the intra token tables) serve the rate only.

In a 4x4 beat the source and prediction lanes 16 to 31 are ignored. The level
beats of a block leave ahead of its recon beats, and the result
leaves after the last recon beat. The level output holds 64 beats (two 32x32
blocks), so the consumer must drain the level port without waiting for the
recon port of the same block. A stop pulse empties every stage and FIFO in one
cycle, and no output is valid in the cycle after it. Requests and beats sent
after the stop start a new block.

3. Residual and forward transform
=================================

3.1 Residual
------------

The residual is ``x = src - pred`` per sample, in -255 to 255.

3.2 Separable transform
-----------------------

The forward transform runs on rows first, with the horizontal kind, and then
on columns, with the vertical kind. The kinds follow wv_tx_type_e.

=============  ==========  ==========
wv_tx_type_e   Vertical    Horizontal
=============  ==========  ==========
TX_DCT_DCT     DCT         DCT
TX_ADST_DCT    ADST        DCT
TX_DCT_ADST    DCT         ADST
TX_ADST_ADST   ADST        ADST
=============  ==========  ==========

TX_32X32 always uses the DCT in both directions, whatever the type field
holds.

Each 1-D transform of length N is a matrix product
``y[k] = sum over n of T[k][n] * x[n]`` for k and n in 0 to N-1, computed
exactly in wide integers. The row pass gives
``t[r][k] = (y + 4096) >> 13`` and the column pass gives
``c[k][j] = (y + (1 << (S - 1))) >> S``, where ``>>`` is an arithmetic shift
(floor) and S follows from the size. The row results t stay within
-16320 to 16320.

=========  ==  ====
Size       S   Scale of c against the orthonormal 2-D transform
=========  ==  ====
4x4        13  8
8x8        14  8
16x16      15  8
32x32      17  4
=========  ==  ====

The coefficient is then saturated to -32767 to 32767. For 8-bit residuals the
bound is never reached, and the largest value is 32640 (DC of a flat 255
block).

3.3 Matrices
------------

The matrices are built from the 14-bit cosine constants of the VP9
specification. ``C(m)`` is the value of ``16384 * cos(m * pi / 64)``, taken
from the table below for m in 0 to 32 and extended to every integer by
``C(-m) = C(m)``, ``C(m + 128) = C(m)`` and ``C(64 - m) = -C(m)``.

The following table gives C(m) for m in 0 to 32.

=====  =====  =====  =====  =====  =====  =====  =====  =====
m      0      1      2      3      4      5      6      7
C(m)   16384  16364  16305  16207  16069  15893  15679  15426
m      8      9      10     11     12     13     14     15
C(m)   15137  14811  14449  14053  13623  13160  12665  12140
m      16     17     18     19     20     21     22     23
C(m)   11585  11003  10394  9760   9102   8423   7723   7005
m      24     25     26     27     28     29     30     31
C(m)   6270   5520   4756   3981   3196   2404   1606   804
m      32
C(m)   0
=====  =====  =====  =====  =====  =====  =====  =====  =====

The matrices are then:

* DCT of length N: ``T[0][n] = 11585`` and, for k above 0,
  ``T[k][n] = C((2n + 1) * k * 32 / N)``.
* ADST of length 8 and 16:
  ``T[k][n] = C(32 - (2n + 1) * (2k + 1) * 16 / N)``, which is
  ``16384 * sin((2n + 1)(2k + 1) pi / 4N)``.
* ADST of length 4: ``T[k][n] = P((n + 1) * (2k + 1))``, where
  ``P(j) = 16384 * (2 sqrt 2 / 3) * sin(j pi / 9)`` is taken from the table
  below, with ``P(j) = -P(j - 9)`` for j from 10 to 17 and ``P(j) = P(j - 18)``
  above.

The following table gives P(j) for j in 0 to 9.

=====  ====  ====  ====  =====  =====  =====  =====  ====  ====  ====
j      0     1     2     3      4      5      6      7     8     9
P(j)   0     5283  9929  13377  15212  15212  13377  9929  5283  0
=====  ====  ====  ====  =====  =====  =====  =====  ====  ====  ====

4. Quantization
===============

The step sizes come from the dc_qlookup and ac_qlookup tables of the VP9
specification for 8-bit video (package wv_quant_pkg, functions dc_q and ac_q)
at the request's qindex. The frame header must code delta_q_y_dc,
delta_q_uv_dc and delta_q_uv_ac as zero, so luma and chroma use the same
steps, and the chroma field of the request is kept for later use. Raster
position 0 uses ``q = dc_q(qindex)`` and every other position ``q =
ac_q(qindex)``. For a 32x32 block ``K = 2``, otherwise ``K = 1``.

For each coefficient c:

1. ``a = |c|`` and ``v = K * a + ((q * R) >> 7)``, where R is 48 at position 0
   and 40 elsewhere.
2. ``L = (v * M(q)) >> 16``, where ``M(q) = floor(65536 / q)``.
3. If ``L * q`` exceeds ``32767 * K + (K - 1)`` (32767, or 65535 for 32x32),
   L is reduced by one. This keeps every dequantized value within 16 bits, as
   the specification requires of a conforming stream. It happens only at
   coefficients close to the saturation bound.
4. The level is L with the sign of c (0 stays 0).

No level exceeds 16383 (the bound is reached only by 32x32 blocks at qindex
0), which is within the range of the DCT_VAL_CATEGORY6 token. M(q) never
exceeds 16384.

5. Dequantization and inverse transform
=======================================

The inverse path follows the decoder exactly. The dequantized coefficient is
``d = sign(L) * ((|L| * q) >> (K - 1))``, which is the decoder's product
divided by two with truncation toward zero for 32x32.

The 2-D inverse is the 2D inverse transform process of the VP9 Bitstream and
Decoding Process Specification, with its 1-D inverse DCT and ADST processes,
computed as the ffmpeg VP9 decoder computes them. The row transforms
(horizontal kind) run first on each coefficient row, and the column
transforms (vertical kind) follow. Each 1-D transform works in 32-bit
integers and rounds with ``(x + (1 << 13)) >> 14`` where those processes do.
The final value is ``(o + (1 << (B - 1))) >> B`` with B = 4, 5, 6 and 6 for
4x4, 8x8, 16x16 and 32x32.

For values out of the specification's range (a stream that does not conform)
the unit follows the ffmpeg VP9 decoder. The output of each 1-D pass is
wrapped to 16 bits, two's complement, before it is used further. The unit's
own levels never produce such values, so this rule only matters for a test
that feeds the inverse directly.

The DC-only shortcut of the decoders, which applies when eob is 1, gives the
same result as the full inverse and needs no special case.

6. Reconstruction, error and end of block
=========================================

The reconstruction is ``recon = clip(pred + r, 0, 255)`` per sample. The
squared error is the sum over the N x N samples of ``(src - recon)^2``.

The end of block eob is one plus the largest scan position that holds a
nonzero level, or 0 when every level is zero. The scan for each size and type
is the one of the VP9 specification, as follows.

=========  ===============  ==========
Size       Type             Scan
=========  ===============  ==========
32x32      any              default
4 to 16    TX_DCT_DCT       default
4 to 16    TX_ADST_ADST     default
4 to 16    TX_ADST_DCT      row
4 to 16    TX_DCT_ADST      col
=========  ===============  ==========

6.1 Rate
--------

The rate of the result is the cost of the block's tokens in 1/256 bit, as the
tokenizer would code them if the block is not skipped, taken from the
coefficient components of the frame's bit-cost tables (Probability Engine
Unit, section 7). It is defined on the levels of section 4, with N the block
size, the scan of this section (position c holds raster index scan[c]) and
the end of block eob.

The token of a level of magnitude a is ZERO (0), ONE (1), TWO (2), THREE (3),
FOUR (4), CAT1 (5 to 6), CAT2 (7 to 10), CAT3 (11 to 18), CAT4 (19 to 34),
CAT5 (35 to 66) or CAT6 (67 and above). Its energy is 0 for ZERO, 1 for ONE,
2 for TWO, 3 for THREE and FOUR, 4 for CAT1 and CAT2, and 5 for CAT3 to CAT6.

The band of a position follows its scan position c. The bands of positions
0 to 15 of a 4x4 block are 0, 1, 1, 2, 2, 2, 3, 3, 3, 3, 4, 4, 4, 5, 5, 5.
In larger blocks position 0 is band 0, positions 1 to 2 band 1, 3 to 5 band
2, 6 to 9 band 3, 10 to 20 band 4 and every later position band 5.

The context of position 0 is the request's nz_ctx. For c above 0, let the
raster index scan[c] lie at row r and column k. Its two neighbours are the
position to its left (r, k - 1) and the position above it (r - 1, k), chosen
as follows: the left one twice when r is 0, the above one twice when k is 0,
and otherwise the left one twice for the row scan (TX_ADST_DCT below 32x32),
the above one twice for the column scan (TX_DCT_ADST below 32x32), and one of
each for the default scan. The context is ``(1 + e1 + e2) >> 1``, where e1 and
e2 are the energies of the levels at the two neighbours. Position eob, when
it exists, takes its band and context by the same rules.

The components come from slice ``(tx_size*2 + chroma)*2 + is_inter`` at the
band and context of each position. The rate is the sum of the following
terms, saturated to 2^20 - 1 (1,048,575):

* for every position c below eob, the token cost without the
  more-coefficients bit (zero for ZERO, nonzero + one for ONE, nonzero +
  above_one + tail[t - TWO] for TWO and above);
* for every position c below eob where c is 0 or the level at c - 1 is
  nonzero, the component more;
* when eob is below N*N, the component eob at position eob (for eob 0 this
  is band 0 at context nz_ctx);
* for every nonzero level, 256 for the sign;
* for every CAT token, the cost of its extra bits. The value a minus the
  category's base (5, 7, 11, 19, 35, 67) is coded most significant bit first
  on the number of bits of the following table, each bit at its fixed
  probability p with the costs T(p) for a zero and T(256 - p) for a one.

========  ====  ==================================================
Token     Bits  Probabilities, first bit first
========  ====  ==================================================
CAT1      1     159
CAT2      2     165, 145
CAT3      3     173, 148, 140
CAT4      4     176, 155, 140, 135
CAT5      5     180, 157, 141, 134, 130
CAT6      14    254, 254, 254, 252, 249, 243, 230, 196, 177, 153,
                140, 133, 130, 129
========  ====  ==================================================

The rate is computed for every block, whatever final_pass holds. A block
that mode decision codes as skipped costs none of it, and the skip flag's
own cost is read from the tables.

The unit testbench builds the cost tables of the default context in a
wv_prob_cost beside the unit and checks the rate of every result against the
encoder model's rate of the same levels, with random chroma, nz_ctx and
is_inter on every block outside tq_perf.

7. Performance
==============

Throughput and latency are measured by the unit testbench (make target test,
entry tq_perf) with every output ready. Latency runs from the cycle the
request is taken, with the beats offered back to back, to the cycle the
result is valid. Throughput is taken between the first and the last result of
a run of back-to-back blocks of one size and counts the N x N samples of each
block.

The following table gives the measured figures.

=========  ===============  ===========================
Size       Latency, cycles  Throughput, samples a cycle
=========  ===============  ===========================
4x4        22               16.0
8x8        30               32.0
16x16      97               32.0
32x32      217              32.0
=========  ===============  ===========================

The measurement runs every block on one slice of the cost tables. The result
of a 4x4 block waits two cycles for its rate, which sets its latency. A
4x4 block fills only half a beat, so 16 samples a cycle is its bound. In a
mixed stream a 4x4 block behind an 8x8 block waits for the gap of section
1.2, and its result then follows the result of the 8x8 block closely.

Mode decision with this unit spends the mean cycles per SB given in the
following table, on fixed partitions of a 128x128 frame (make target test,
entries md_tq_p<size>_128x128). The specification's budget for stage M is a
mean of 8,000 cycles per SB with no SB above 12,000.

==========  ================
Fixed size  Cycles per SB
==========  ================
64x64       6,914
32x32       3,349
16x16       4,709
8x8         5,989
4x4         12,837
==========  ================

The 4x4 partition misses the mean budget and the 12,000 cycle bound, because
each of the four sub-blocks of a BLOCK_4X4 waits for the reconstruction and
the rate of the one before, and mode decision then makes its rate and
distortion choice (Partition and Mode Decision Unit document, section 10).
