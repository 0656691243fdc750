================================
Motion estimation (wv_me)
================================

1. Design
=========

Motion estimation runs in stage E beside intra estimation, one SB ahead of
mode decision. For every inter frame it keeps a search window of each
enabled reference (LAST, GOLDEN, ALTREF) in SRAM, fills it from the
reference's recon buffer through the memory engine, and searches every SB
in two integer levels followed by a sub-pel refinement. For each reference
and each block shape from 64x64 to 8x8 it writes the best vector and its
cost into a two-bank candidate table that mode decision reads.

The unit contains the following parts:

* three window fill engines, one per reference, each driving its own window
  client of the memory engine, with the edge replication and the 4x4
  decimation of every luma row written;
* three windows, each a ring of 64-column slots held in single-port RAMs,
  with a decimated copy of every slot in a 1R1W RAM;
* the MV field reader, which fetches the co-located entry of the previous
  frame for each SB;
* a local source store of the SB's luma, in full resolution and decimated;
* the integer search: a span reader with the clamp of section 3.5, an array
  of 1,024 absolute differences, the sums per 8x8 block, the shape sums and
  the best-vector selection;
* the sub-pel engine of 128 samples a cycle with the VP9 regular 8-tap
  filters;
* the candidate table of two banks.

All pixel rules below are exact, and the C++ reference of the unit test
follows them bit for bit. Vectors are (row, column) pairs. Inside the
integer search they are in full pels, in the sub-pel search in quarter pels,
and in the candidate table in eighth pels as VP9 codes them.

2. Ports
========

The ports of wv_me are listed in the following table. Every read port has
a latency of one cycle unless its row says otherwise.

==============================  ===  ==================  ==============================================
Port                            Dir  Type                Meaning
==============================  ===  ==================  ==============================================
clk_i                           in   logic               clock
rst_ni                          in   logic               asynchronous reset, active low
fctl_me_stop_i                  in   logic               drop the frame, return to idle
fctl_me_pipe_start_i            in   logic               start the fills and the first SB of a frame
fctl_me_enc_cfg_i               in   wv_frame_cfg_t      frame configuration
me_fctl_done_o                  out  logic               pulse after the last SB of the frame
win<r>_mem_rd_cmd_valid_o       out  logic               window fill command of reference r
mem_win<r>_rd_cmd_ready_i       in   logic               command accepted
win<r>_mem_rd_cmd_o             out  wv_dma_cmd_t        address and beats
mem_win<r>_rd_valid_i           in   logic               fill beat valid
win<r>_mem_rd_ready_o           out  logic               fill beat accepted, always high
mem_win<r>_rd_data_i            in   wv_dma_rdata_t      fill beat
mvf_mem_rd_cmd_valid_o          out  logic               MV field command
mem_mvf_rd_cmd_ready_i          in   logic               command accepted
mvf_mem_rd_cmd_o                out  wv_dma_cmd_t        address, one beat
mem_mvf_rd_valid_i              in   logic               MV field beat valid
mvf_mem_rd_ready_o              out  logic               MV field beat accepted, always high
mem_mvf_rd_data_i               in   wv_dma_rdata_t      MV field beat
mem_me_src_valid_i              in   logic               a source bank is held for the unit
mem_me_src_bank_i               in   [1:0]               index of that bank
me_mem_src_done_o               out  logic               pulse, the bank is released
me_mem_src_addr_o               out  [10:0]              {bank, word} read address
me_mem_src_en_o                 out  logic               read enable
mem_me_src_data_i               in   [127:0]             source word
md_me_win_done_i                in   logic               pulse, mode decision left an SB's windows
me_md_cand_valid_o              out  logic               a candidate bank is full
me_md_cand_bank_o               out  logic               index of that bank
md_me_cand_done_i               in   logic               pulse, mode decision released the bank
md_me_cand_addr_i               in   [10:0]              {bank, reference, entry} read address
md_me_cand_en_i                 in   logic               read enable
me_md_cand_data_o               out  wv_me_cand_t        entry
md_me_win_rd_valid_i            in   logic               window span read of mode decision
me_md_win_rd_ready_o            out  logic               span read accepted
md_me_win_rd_i                  in   wv_me_span_req_t    reference, plane, x and y of the span
me_md_win_rd_valid_o            out  logic               span data valid, three cycles after accept
me_md_win_rd_data_o             out  [71:0][7:0]         span, clamped as in section 3.5
==============================  ===  ==================  ==============================================

``<r>`` is ``last``, ``golden`` or ``altref``, and these ports connect to
the memory engine's clients 1 to 3 of the same names. The MV field port
connects to read client 4. The unit reads frame_type, ref_enable, ref_buf,
ref_width, ref_height, base_qindex, width, height, sb_cols, sb_rows,
recon_base, recon_buf_size, mvf_base, mvf_buf_size, mvf_rd_buf and
use_prev_mvs of the configuration, and holds them from
fctl_me_pipe_start_i to the end of the frame.

The source port has the form of the intra estimation unit's. In the block,
wv_me is the second consumer of each source bank: intra estimation
releases the bank first, then wv_me reads the 256 luma words and releases
it to mode decision. The unit reads luma words 0 to 255 in increasing order.

3. Windows
==========

3.1 Geometry
------------

A reference is searched only when the frame is an inter frame and its bit
of ref_enable is set. Each reference's window is a ring of slots. A slot
holds one strip, which is 64 luma columns wide and starts at column
``x0 = 64 * c`` for strip column c of SB row r. The rows of the slot start
at ``y0 = 64 * r - MARGIN``. An SB in column k uses the strips k - REACH to
k + REACH of its row, limited to 0 to C - 1, where
``C = ceil(ref_width / 64)``. The figures are given in the following table.

=========  =====  =====  ======  ==========  ===========  ============  ==============
Reference  Slots  REACH  MARGIN  Luma rows   Chroma rows  Decim. rows   Luma and chroma
=========  =====  =====  ======  ==========  ===========  ============  ==============
LAST       7      2      56      176         88           44            118,272 bytes
GOLDEN     5      1      40      144         72           36            69,120 bytes
ALTREF     5      1      40      144         72           36            69,120 bytes
=========  =====  =====  ======  ==========  ===========  ============  ==============

Slot row j holds reference row ``y0 + j`` and chroma slot row j holds
chroma row ``y0 / 2 + j``. The margins cover every vector of sections 5 to
7 with the taps of the sub-pel filter, so every block that the unit
evaluates lies inside the strips its SB uses.

3.2 Ring
--------

Each fill engine walks the strips of the frame in order: SB row 0, strips 0
to C - 1, then SB row 1, and so on. The strip with index g in this order
goes into slot ``g mod SLOTS`` and the slot's tag is set to its x0 and y0
when its last chroma row has been written. The strip g may be fetched only when
the strip g - SLOTS that held the slot before has been released.

Strips are released in order. When mode decision leaves SB (r, k), given by
a pulse of md_me_win_done_i for each SB in raster order, the released count
becomes ``r * C + C`` if k = C - 1, and ``r * C + max(0, k - REACH + 1)``
otherwise. The fill therefore runs ahead across the end of an SB row and
fetches the first strips of the next row while the last SBs of the row are
still being searched, because their own strips past the right edge are
never fetched.

An SB (r, k) may start its search when every enabled reference has filled
strip ``r * C + min(C - 1, k + REACH)``.

3.3 Memory layout
-----------------

The window of a reference is held in three kinds of RAM, listed below. A
word of 512 bits holds 64 bytes, byte i in bits 8i + 7 to 8i.

======================  ======================  =================  ========================================
RAM                     Instances               Words x bits       Word
======================  ======================  =================  ========================================
luma slot               one per slot, 1 port    rows x 512         row j, byte i is column x0 + i
chroma                  one per reference       slots x rows x 512 slot s row j at s * rows + j, interleaved
                                                                   U and V pairs, byte i is byte x0 + i
decimated slot          one per slot, 1R1W      rows / 4 x 128     row v, byte u is decimated column u
======================  ======================  =================  ========================================

3.4 Edge replication and decimation
-----------------------------------

The fill replaces every luma byte of column ``ref_width`` or beyond by the
byte of column ``ref_width - 1`` of the same row before the row is written,
so the stored row and its decimation see the clamped pixels. Chroma bytes
past the edge are written as they arrive and are never read.

While a strip's luma rows are written, the fill forms its decimated copy.
Decimated pixel (u, v) of the strip covers luma columns x0 + 4u to x0 + 4u
+ 3 and rows y0 + 4v to y0 + 4v + 3, and is

``D(u, v) = (sum of the 16 pixels + 8) >> 4``

where a row at ref_height or beyond is replaced by row ref_height - 1.
ref_height is even, so when ``ref_height mod 4`` is 2 the last frame row is
counted three times in its group. Rows above the frame are never fetched,
and a decimated row that lies wholly outside the frame is not written.

3.5 Clamped reads
-----------------

Every read of the reference, by the search, the sub-pel engine or mode
decision, clamps its coordinates to the reference's true size as the
decoder's prediction does. A luma pixel at (x, y) is read from column
``min(max(x, 0), ref_width - 1)`` and row ``min(max(y, 0), ref_height -
1)``. A decimated pixel at (U, V) is read from column
``min(max(U, 0), ceil(ref_width / 4) - 1)`` and row
``min(max(V, 0), ceil(ref_height / 4) - 1)``. A chroma pair clamps to
``ceil(ref_width / 2)`` pairs and ``ceil(ref_height / 2)`` rows. After the
clamp the strip is found from the column and the slot from the ring, so no
pixel outside the frame is ever fetched or read.

A span read of mode decision names the reference, the plane (0 luma, 1
chroma) and the signed x and y of its first byte, and returns 72 bytes of
one row. Luma bytes follow the luma clamp. Chroma bytes are U and V pairs,
so byte 2i + p is component p of pair ``x / 2 + i``, clamped as above.

4. Fill
=======

4.1 Commands
------------

Each strip is fetched as one command per row, luma rows first, then chroma
rows, each in increasing row order. With ``stride = 64 * C`` and the buffer
base ``B = recon_base + ref_buf * recon_buf_size``, the commands are given
in the following table.

=======  ==================================  ========================================  ======================================
Plane    Rows                                Address                                   Beats
=======  ==================================  ========================================  ======================================
luma     max(0, y0) to min(ref_height - 1,   B + y * stride + x0                       ceil(min(64, ref_width - x0) / 16)
         y0 + rows - 1)
chroma   max(0, y0 / 2) to min(ceil(         B + stride * 64 * R + y * stride + x0     ceil(min(64, 2 * ceil(ref_width / 2)
         ref_height / 2) - 1, y0 / 2 +                                                 - x0) / 16)
         rows / 2 - 1)
=======  ==================================  ========================================  ======================================

R is ``ceil(ref_height / 64)``. A strip never holds more than 176 luma and
88 chroma commands, and the fill keeps at most 16 rows of beats in flight,
which is the read buffer of its client.

4.2 Flow
--------

The three fill engines run independently. Each starts at
fctl_me_pipe_start_i with strip 0 and continues while the ring allows
(section 3.2). A strip is written row by row as the beats arrive. Missing
beats of a row at the right edge are filled by the replication of section
3.4 before the row is written. The slot is tagged when its last chroma row
has been written.

4.3 MV field
------------

For SB (r, k) the reader fetches one beat at
``mvf_base + mvf_rd_buf * mvf_buf_size + (64 * r * C' + 8 * k) * 8``,
where C' is sb_cols, which is the entry of the 8x8 block at mi row 8r and
mi column 8k. Its low eight bytes are the entry, laid out as in the
following table. The MV field writer of stage P uses the same layout.

=======  ===========  ==============================================
Bytes    Field        Meaning
=======  ===========  ==============================================
0 to 1   mv_row       signed, eighth pels
2 to 3   mv_col       signed, eighth pels
4        ref_frame    0 intra, 1 LAST, 2 GOLDEN, 3 ALTREF
5 to 7   reserved     zero
=======  ===========  ==============================================

The beat of SB n + 1 is requested when SB n starts. No beat is requested
when use_prev_mvs is 0.

5. Predictors
=============

Each reference has a list of predictors in full pels, formed when its SB
starts, in the following order:

1. the left SB's vector: the integer 64x64 result of this reference for SB
   (r, k - 1), when k is above 0;
2. the co-located vector: when use_prev_mvs is 1 and the entry's ref_frame
   is not 0, each component v of the entry becomes ``(v + 4) >> 3`` with an
   arithmetic shift;
3. the zero vector.

Each predictor is clamped, row and column separately, to the limits below,
and a predictor equal to an earlier one after the clamp is dropped. LAST
searches every predictor left, and GOLDEN and ALTREF search only the first.
The first predictor is also P0, the vector that the MV cost of section 6.5
is taken against.

=========  =============  ==============
Reference  Row clamp      Column clamp
=========  =============  ==============
LAST       -16 to 16      -32 to 32
GOLDEN     -16 to 16      -16 to 16
ALTREF     -16 to 16      -16 to 16
=========  =============  ==============

6. Integer search
=================

6.1 Source
----------

The luma of the SB is copied from the source bank into the local store.
S(x, y) is the source pixel at column x and row y of the SB, which the
source bank already replicates past the frame edge. The decimated source is
``S'(u, v) = (sum of S(4u + i, 4v + j) for i, j in 0 to 3 + 8) >> 4`` for u
and v in 0 to 15.

6.2 Coarse level
----------------

For each predictor p of the reference, in list order, the coarse center is
``c = (p + 2) >> 2`` per component, with an arithmetic shift, in decimated
units. The coarse level evaluates the offsets d with rows from DY0 to DY1
and columns from DX0 to DX1 around c, given in the following table. The
vector of an offset is ``4 * (c + d)`` in full pels.

=========  ===========  ============  ====================================
Reference  Rows         Columns       Full-pel range about the center
=========  ===========  ============  ====================================
LAST       -8 to 7      -16 to 15     rows -32 to 28, columns -64 to 60
GOLDEN     -4 to 3      -4 to 3       rows and columns -16 to 12
ALTREF     -4 to 3      -4 to 3       rows and columns -16 to 12
=========  ===========  ============  ====================================

For the vector w = c + d in decimated units, the SAD of a 32x32 quadrant q
(q = 2 * qy + qx) is the sum over u and v in 0 to 7 of
``|S'(8qx + u, 8qy + v) - D(16k + 8qx + u + w.col, 16r + 8qy + v + w.row)|``,
read with the decimated clamp of section 3.5, and the SAD of the 64x64 is
the sum of the four. The coarse cost of a shape is
``(SAD << 4) + MVCOST(16 * w - 4 * P0)``, the difference taken in quarter
pels. Five best coarse vectors are kept: the 64x64 first, then the
quadrants 0 to 3.

6.3 Refinement
--------------

The refinement takes the five best coarse vectors as centers, in the order
above, and evaluates the full-pel offsets with rows and columns from -4 to
3 on LAST, and from -2 to 1 on GOLDEN and ALTREF. At each vector it forms
the SAD of every 8x8 block of the SB:

``SAD8(bx, by) = sum over x and y in 0 to 7 of |S(8bx + x, 8by + y) -
P(64k + 8bx + x + v.col, 64r + 8by + y + v.row)|``

with P read through the luma clamp of section 3.5. The SAD of a block shape
is the sum of the 8x8 SADs it covers, for the ten shapes 64x64, 64x32,
32x64, 32x32, 32x16, 16x32, 16x16, 16x8, 8x16 and 8x8, which gives 169
blocks. The cost of a block is ``SAD + MVCOST(4 * v - 4 * P0)``.

6.4 Order and ties
------------------

Every level visits its centers in list order and, for each center, the rows
of offsets in increasing order and the columns in increasing order within a
row. A vector replaces the best of a block only when its cost is strictly
lower, so among equal costs the first visited stays. A vector visited twice
gives the same cost and changes nothing. The coarse best of each shape
starts empty and takes the first vector visited. The refined best of each
block starts empty likewise, and its result is the integer vector and cost
of the block.

6.5 MV cost
-----------

The MV cost of a difference d in quarter pels is

``MVCOST(d) = (LAMBDA * (RATE[class(|d.row|)] + RATE[class(|d.col|)])) >> 2``

with ``LAMBDA = 2 + ((5 * base_qindex) >> 6)`` and class(m) the number of
bits of m (0 for m = 0, 1 for 1, 2 for 2 and 3, up to 10 for 512 to 1,023).
The rate table, in quarter bits, is given in the following table.

=====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==
Class  0   1   2   3   4   5   6   7   8   9   10
=====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==
RATE   4   12  16  20  24  32  40  48  56  64  72
=====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==

No difference of the search reaches 1,024 quarter pels.

6.6 Widths
----------

An 8x8 SAD takes 14 bits and a shape SAD 20 bits. MVCOST is at most 756,
so every cost, coarse or refined, is at most 1,045,236 and fits the 20-bit
cost field without saturation. Vectors in full pels take 8 bits signed per
component, and in eighth pels 14 bits.

7. Sub-pel refinement
=====================

7.1 Blocks
----------

The sub-pel refinement runs on the square blocks: on LAST for every 64x64,
32x32, 16x16 and 8x8 block (85 blocks) at half and quarter pel, and on
GOLDEN and ALTREF for the 64x64 and the four 32x32 blocks at half pel only.
Every other block keeps its integer result. Each block starts from its own
integer vector v and cost, with the vector in quarter pels ``q = 4 * v``.

7.2 Prediction
--------------

The prediction of an N x N block at SB offset (bx, by) with the vector q in
quarter pels is the VP9 decoder's prediction with the regular 8-tap filter.
The integer part is ``q >> 2`` with an arithmetic shift, and the phase is
``4 * (q & 3)`` in the sixteenth-pel table. The three phases that occur use
the taps below.

=====  ===================================
Phase  Taps 0 to 7
=====  ===================================
4      -1, 4, -16, 112, 37, -11, 4, -1
8      -1, 6, -19, 78, 78, -19, 6, -1
12     -1, 4, -11, 37, 112, -16, 4, -1
=====  ===================================

With x = 64k + bx + (q.col >> 2) and y = 64r + by + (q.row >> 2), a block
with both phases nonzero is filtered horizontally first, over the rows y -
3 to y + N + 3:

``H(i, j) = clip((sum over t of TAP_col[t] * P(x + j + t - 3, y + i) + 64) >> 7)``

and then vertically:

``Pred(i, j) = clip((sum over t of TAP_row[t] * H(i + t - 3, j) + 64) >> 7)``

where clip limits to 0 to 255 and P reads through the luma clamp of section
3.5. A block with only one phase nonzero takes that single pass on P. The
cost of q is ``SAD(S, Pred) + MVCOST(q - 4 * P0)``.

7.3 Search
----------

The half-pel step evaluates ``q + (2a, 2b)`` and the quarter-pel step
evaluates ``qh + (a, b)`` around the best half-pel vector qh, each for
(a, b) in the order (-1, -1), (-1, 0), (-1, 1), (0, -1), (0, 1), (1, -1),
(1, 0), (1, 1), where a is the row. A vector replaces the best only when
its cost is strictly lower. The result is the best vector and its cost
after the last step of the block.

8. Candidate table
==================

The table has two banks, used in ring order, one bank per SB. Inside a
bank the entry address is ``{reference, index}`` with reference 0 for LAST,
1 for GOLDEN and 2 for ALTREF, and the index of a block at column x and row
y of its shape, counted in blocks of that shape, is given below.

=======  =====================
Shape    Index
=======  =====================
64x64    0
64x32    1 + y
32x64    3 + x
32x32    5 + 2y + x
32x16    9 + 2y + x
16x32    17 + 4y + x
16x16    25 + 4y + x
16x8     41 + 4y + x
8x16     73 + 8y + x
8x8      105 + 8y + x
=======  =====================

Each entry is a wv_me_cand_t of 49 bits, laid out as shown below.

========  ========  ============================================
Bits      Field     Meaning
========  ========  ============================================
[13:0]    mv_col    column, eighth pels
[27:14]   mv_row    row, eighth pels
[47:28]   cost      cost of section 6 or 7
[48]      valid     the reference was searched
========  ========  ============================================

Entries of a reference that is not searched read as zero. Indices 169 to
255 are never written. A bank is handed to mode decision
(me_md_cand_valid_o) when every searched reference has written its 169
entries, and it is written again only after md_me_cand_done_i.

9. Window port schedule
=======================

Every luma slot RAM and every chroma RAM has one port, shared by a fixed
schedule of four cycles, counted from reset by a free-running counter. The
search and the sub-pel engine of stage E own cycles 0, 1 and 2, and mode
decision's span reads own cycle 3. The fill writes a luma slot in any
cycle, because no reader uses the slot that is being filled, and writes the
chroma RAM in cycles 0 to 2, where stage E never reads chroma. The
decimated RAMs are 1R1W and serve the coarse level alone.

The worst-case waits are listed in the following table.

=======================  =============================================
Requester                Worst-case wait for its port
=======================  =============================================
stage E search           1 cycle (cycle 3)
mode decision span read  3 cycles
fill, luma               none
fill, chroma             1 cycle
=======================  =============================================

10. Cycle accounting
====================

The integer search reads one clamped span of 71 pixels a cycle for the
refinement, which feeds 16 positions (8 columns by 2 rows of offsets) of
64 absolute differences each, and one span of 47 decimated pixels a cycle
for the coarse level, which feeds 64 positions (32 columns by 2 rows) of 16
each. A refinement pass covers two offset rows in 65 span reads, and a
coarse pass covers two offset rows in 17 reads. The budget of an SB with
all three references searched and three distinct LAST predictors is given
below.

===========================================  ========================  ==========
Step                                         Count                     Cycles
===========================================  ========================  ==========
Source copy and decimation                   256 words                 260
Coarse, LAST                                 3 x 8 passes x 17         408
Coarse, GOLDEN and ALTREF                    2 x 4 passes x 17         136
Refinement, LAST                             5 x 4 passes x 65         1,300
Refinement, GOLDEN and ALTREF                2 x 5 x 2 passes x 65     1,300
Refinement at three cycles of four           2,600 x 4 / 3             867 more
Table writes of the last reference           169                       169
Sub-pel, LAST and half pel on the others     plan figure               about 2,300
Total                                                                  about 6,740
===========================================  ========================  ==========

The stage's budget is 8,000 cycles per SB, and intra estimation runs beside
the unit on its own data. The sub-pel figure is the plan's estimate for an
engine of 128 samples a cycle and has not been measured.

11. Stop and reset
==================

fctl_me_stop_i drops every fill, search and bank in the cycle after it and
returns the unit to idle. No source bank is released and no candidate bank
is handed over after a stop. Beats of commands granted before the stop are
dropped by the memory engine, so none arrive afterwards. While the unit is
in reset no command is valid and no port is ready.

12. Verification
================

The unit testbench dv/units/me drives fctl_me_pipe_start_i with frames of a
few SBs, serves the fill and MV field clients from a memory model holding
three reference frames in the recon layout of the interface specification,
models the source bank, releases the windows and candidate banks after
random delays, and reads every candidate entry. The checks that need no
reference are the fill addresses and beat counts of section 4.1, the slot
tags, and the ring wrap at an SB row change. The contents of every window
row and decimated row are compared with the memory model.

The C++ reference (dv/units/me/me_ref.cc) is written from this document by
the verifier and is reached through DPI. The DPI functions are listed
below.

==================================================================  =========================================
Function                                                            Use
==================================================================  =========================================
me_ref_frame_dpi(width, height, kind, seed, qindex, ref_enable,     builds the source, three references and
use_prev_mvs)                                                       the MV field of one frame
me_ref_ref_word_dpi(ref, plane, x16, y, output bit [127:0])         16 bytes of a reference at byte 16 * x16
                                                                    of row y, in the recon layout
me_ref_src_word_dpi(sb_col, sb_row, word, output bit [127:0])       source bank word
me_ref_mvf_entry_dpi(mi_col, mi_row, output bit [63:0])             MV field entry
me_ref_sb_dpi(sb_col, sb_row)                                       runs the model on one SB, raster order
me_ref_entry_dpi(ref, index, output int mv_row, output int          expected entry, returns valid
mv_col, output int cost)
==================================================================  =========================================

13. Status
==========

What the RTL of the unit holds today is listed in this section, and
everything else in it is specified but not built.

The unit is being built and has no RTL yet.
