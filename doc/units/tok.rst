=====================================
Tokenizer and counts (wv_tok)
=====================================

1 Design
========

The tokenizer turns each superblock of the M-to-P bank into symbol records
for the bitstream writer and counts every adaptable symbol of the frame. It
reads the bank's items in order and walks each transform block in scan
order. Every syntax element and every coefficient token passes one shared
pipeline, so records leave in exactly the order the decoder reads them. The
pipeline takes one record a cycle, also across item and transform-block
boundaries, and stalls only while the bank of the next superblock is
awaited.

The records of a superblock go to the symbol region of its tile through the
memory engine's ``sym`` write client. Records are packed four to a 128-bit
beat, lane 0 in bits [31:0]. The count store observes the same record
stream and updates the count words of each record.

2 Items and the records they give
=================================

Items are read from address 0 of the bank until ``ITEM_SB_END``. The
records of each item are listed below in the order they are written.

.. list-table::
   :header-rows: 1

   * - Item
     - Records
   * - ``ITEM_PARTITION``
     - One ``SYM_PARTITION`` with ctx[3:0] = item ctx, ctx[5:4] = code and
       value = partition, unless code is ``PART_CODE_NONE``. The partition is
       counted in every case.
   * - ``ITEM_BLOCK``
     - ``SYM_SEG_ID`` (only when ``seg_enable``), ``SYM_SKIP``,
       ``SYM_INTRA_INTER`` (inter frames only), then the y modes and
       ``SYM_UV_MODE`` of an intra block, or the records of section 2.4 for
       an inter block.
   * - ``ITEM_TXB``
     - The coefficient records of section 3.
   * - ``ITEM_SB_END``
     - None. On the last superblock of a tile in the frame's last SB row a
       ``SYM_TILE_END`` record follows.

The ``ref`` bit of the coefficient context is taken from the ``ref_frame``
field of the last ``ITEM_BLOCK`` (1 unless ``REF_INTRA``).

2.1 Records
-----------

Every record is 32 bits: kind in bits [3:0], ctx in bits [15:4] and value in
bits [31:16]. The kinds, their fields and the count word each one increments
(section 5) are given below. A record carries the syntax element and its
context only. The writer takes the probabilities from the frame type, as
Bitstream Writer Unit, section 4, gives.

.. list-table::
   :header-rows: 1
   :widths: 20 8 36 18 18

   * - Kind
     - Code
     - ctx
     - value
     - Count word
   * - ``SYM_PAD``
     - 0
     - 0
     - 0
     - none
   * - ``SYM_PARTITION``
     - 1
     - [3:0] partition context, [5:4] edge code
     - partition
     - 579 + ctx[3:0]
   * - ``SYM_SKIP``
     - 2
     - skip context 0 to 2
     - skip
     - 576 + ctx
   * - ``SYM_KF_Y_MODE``
     - 3
     - above mode * 10 + left mode
     - intra mode
     - none
   * - ``SYM_UV_MODE``
     - 4
     - y mode (0 to 9)
     - intra mode
     - 603 + 2 * ctx + value / 5
   * - ``SYM_SEG_ID``
     - 5
     - 0
     - segment id
     - 623 + value / 5
   * - ``SYM_COEF``
     - 6
     - section 3
     - absolute level
     - ctx[9:0]
   * - ``SYM_EOB``
     - 7
     - section 3
     - 0
     - ctx[9:0]
   * - ``SYM_TILE_END``
     - 8
     - 0
     - 0
     - none
   * - ``SYM_Y_MODE``
     - 9
     - size group 0 to 3
     - intra mode
     - 595 + 2 * ctx + value / 5
   * - ``SYM_INTRA_INTER``
     - 10
     - intra_inter context 0 to 3
     - 1 for an inter block
     - 625 + ctx
   * - ``SYM_REF_FRAME``
     - 11
     - [2:0] single_ref context of node 0, [5:3] of node 1
     - reference (1 LAST, 2 GOLDEN, 3 ALTREF)
     - section 5.1
   * - ``SYM_INTER_MODE``
     - 12
     - inter mode context 0 to 6
     - inter mode
     - 639 + ctx
   * - ``SYM_MV``
     - 13
     - 0 joint, 1 row, 2 column
     - joint, or the signed component
     - section 5.1

Kind 14 (``SYM_TX_SIZE``) is reserved and never written. Intra
modes are numbered in the specification's order (DC 0, V 1, H 2, D45 3,
D135 4, D117 5, D153 6, D207 7, D63 8, TM 9).

2.2 Keyframes and intra-only frames
-----------------------------------

The y modes of a block are ``SYM_KF_Y_MODE`` records with ctx =
above_mode * 10 + left_mode and value = mode. A block of 8x8 or larger gives
one record from entry 0 of the above, left and sub-block mode fields.
``BLOCK_4X4`` gives four records for sub-blocks 0 to 3, ``BLOCK_4X8`` two for
sub-blocks 0 and 1, and ``BLOCK_8X4`` two for sub-blocks 0 and 2, each from
its own entry. The ctx of ``SYM_UV_MODE`` is entry 0 of the sub-block modes
for blocks of 8x8 and larger and entry 3 for smaller blocks.

2.3 Inter frames
----------------

An inter frame codes the block's ``SYM_INTRA_INTER`` after ``SYM_SKIP``. Its
value is 1 when the block's ``ref_frame`` is not ``REF_INTRA``. Its context
is formed from two availability flags and two neighbour flags:

* A is 1 when the block has a mi row above it in the frame, that is when the
  superblock is not in SB row 0 or mi_row is not 0;
* L is 1 when the block has a mi column to its left in its tile, that is
  when the superblock is not the first of its tile in its SB row or mi_col
  is not 0;
* a is 1 when the above neighbour is intra (``block.above_inter`` is 0), and
  l likewise from ``block.left_inter``.

The context is a + l + (a AND l) when A and L are both 1, 2 * a when only A
is 1, 2 * l when only L is 1, and 0 when neither is. The two neighbour flags
come from mode decision, which writes them as 0 while it codes intra blocks
only, so every context is then 3, 2 or 0.

The y modes are ``SYM_Y_MODE`` records with ctx = the size group and value =
mode, in the order of section 2.2, from the ``sub_mode`` entries only. The
size group is given below. Every sub-block mode of a block below 8x8 is
coded with group 0.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Block size
     - Size group
   * - ``BLOCK_4X4``, ``BLOCK_4X8``, ``BLOCK_8X4``
     - 0
   * - ``BLOCK_8X8``, ``BLOCK_8X16``, ``BLOCK_16X8``
     - 1
   * - ``BLOCK_16X16``, ``BLOCK_16X32``, ``BLOCK_32X16``
     - 2
   * - ``BLOCK_32X32``, ``BLOCK_32X64``, ``BLOCK_64X32``, ``BLOCK_64X64``
     - 3

``SYM_UV_MODE``, ``SYM_PARTITION``, ``SYM_SKIP``, ``SYM_SEG_ID`` and the
coefficient records are formed as on keyframes. On keyframes and intra-only
frames every block is coded as intra whatever its ``ref_frame``.

2.4 Inter blocks
----------------

A block of an inter frame whose ``ref_frame`` is not ``REF_INTRA`` is an
inter block. It is 8x8 or larger, and its sub-block and uv mode fields are
not coded. After its ``SYM_INTRA_INTER`` of 1 it gives the records below in
the order listed, and then its coefficient records.

.. list-table::
   :header-rows: 1
   :widths: 20 30 30 20

   * - Record
     - ctx
     - value
     - Written
   * - ``SYM_REF_FRAME``
     - ``ref_p1_ctx`` in [2:0], ``ref_p2_ctx`` in [5:3]
     - ``ref_frame`` (1 to 3)
     - always
   * - ``SYM_INTER_MODE``
     - ``mode_ctx``
     - ``inter_mode`` (NEARESTMV 0, NEARMV 1, ZEROMV 2, NEWMV 3)
     - always
   * - ``SYM_MV``
     - 0
     - joint = 2 * (row != 0) + (column != 0)
     - NEWMV
   * - ``SYM_MV``
     - 1
     - ``mvd.row``
     - NEWMV with a nonzero row
   * - ``SYM_MV``
     - 2
     - ``mvd.col``
     - NEWMV with a nonzero column

The joint values follow the specification (0 zero, 1 column only, 2 row
only, 3 both). A component value is the 16-bit two's complement of the
vector difference in eighth pels. It must be even, because the frame header
codes allow_high_precision_mv 0, and its magnitude must lie between 2 and
16384. The 14-bit ``mvd`` fields of the block item reach 8192 at most, so
the tokenizer never gives class 10, which the writer still codes. The writer and the count store split a component v into the fields
below, with z = abs(v) - 1.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - sign
     - 1 when v is negative
   * - class k
     - 0 when z < 16, otherwise floor(log2(z)) - 3 (1 to 10)
   * - offset o
     - z for class 0, otherwise z - 2^(k+3)
   * - integer d
     - o >> 3, the class0 bit for class 0, otherwise k bits
   * - fraction f
     - (o >> 1) AND 3, coded on the class0_fp tree of d for class 0 and on
       the fp tree otherwise
   * - hp
     - o AND 1, which is 1 for every even v and is not coded

The ``ref`` bit of the coefficient context of an inter block is 1 (section
2).

3 Coefficient tokens
====================

A transform block of side n (4, 8, 16 or 32) is walked over scan positions
c = 0 up to eob, or up to eob - 1 when eob = n * n. The scan is the
specification's default scan for ``TX_DCT_DCT`` and ``TX_ADST_ADST``, the row
scan for ``TX_ADST_DCT`` and the column scan for ``TX_DCT_ADST``, taken from
the scan package that the transform unit shares (wv_scan_pkg). A 32x32
block always uses the default scan. The level at scan position c, with
raster index rc = scan[c] inside the block (row i = rc / n, column
j = rc mod n), is read from the coefficient store at level offset
base + 16 * m + rc. The plane base is 0 for Y, 4096 for U and 5120 for V,
and m is the Morton index of the block's first 4x4 unit, with the bits of
row4 above the bits of col4 at every level. Word = offset / 32 and
lane = offset mod 32. The level at scan position eob - 1 must be nonzero.

Each position c below eob gives one ``SYM_COEF`` with value = absolute level,
ctx[11] = 1 when the level is negative, and ctx[10] = 1 when the previous
position of the block gave a zero level. Position eob, when it is below
n * n, gives one ``SYM_EOB``. A block with eob = 0 therefore gives a single
``SYM_EOB``.

The context index of both kinds is
((tx_size * 2 + ptype) * 2 + ref) * 6 + band) * 6 + ctx, with ptype 0 for
luma and 1 for chroma. The band of position c is given below.

.. list-table::
   :header-rows: 1

   * - Transform
     - Band 0
     - Band 1
     - Band 2
     - Band 3
     - Band 4
     - Band 5
   * - 4x4
     - 0
     - 1, 2
     - 3 to 5
     - 6 to 9
     - 10 to 12
     - 13 to 15
   * - Larger
     - 0
     - 1, 2
     - 3 to 5
     - 6 to 9
     - 10 to 20
     - 21 and above

At c = 0 the ctx is the item's ``nz_ctx``. Otherwise ctx =
(1 + E(a) + E(b)) >> 1, where E is the energy class of the level already
coded at a raster position of the same block, and a and b are the neighbours
of rc. When i > 0 and j > 0, a is above (rc - n) and b is left (rc - 1) for
the default scan, both are left for the row scan, and both are above for the
column scan. When only i > 0 both are above, and when only j > 0 both are
left. The energy class of a level is 0 for 0, 1 for 1, 2 for 2, 3 for 3 and
4, 4 for 5 to 10, and 5 for 11 and above.

4 Symbol regions
================

Tile t writes region t of the frame's symbol half, at byte address
``sym_base + t * R`` with R = ``sym_half_size >> tile_cols_log2``. Tile t
holds the superblock columns from (t * sb_cols) >> tile_cols_log2 up to the
next tile's start. A write pointer in beats is kept per tile and cleared at
frame start.

Records of consecutive superblocks of one tile share beats. When a
superblock is the last of its tile in its SB row, the open beat is filled
with ``SYM_PAD`` and written, so the next superblock in raster order starts
a new beat. The writer must therefore skip ``SYM_PAD`` at any lane. Write
commands cover at most 16 beats and never more than one tile.

A command that would take a tile's pointer past R / 16 beats is not issued.
``tok_fctl_overflow_o`` is pulsed once, the beats queued for the frame are
dropped, and the tokenizer waits for ``fctl_tok_stop_i``.

``tok_bsw_tile_beats_o[t]`` holds the beats written to region t, including
the one holding ``SYM_TILE_END``. It is valid from the ``tok_fctl_done_o``
pulse until the next ``fctl_tok_pipe_start_i``. The done pulse follows the
last data beat handed to the memory engine.

5 Count store
=============

Counts are kept as 24-bit fields, five to a 120-bit word. Field f occupies
bits [24 * f + 23 : 24 * f]. Every word reads as zero after
``fctl_tok_pipe_start_i``. The word and field each record increments are
given below.

.. list-table::
   :header-rows: 1

   * - Words
     - Contents
     - Field
   * - 0 to 575
     - Coefficient context index (``SYM_COEF``, ``SYM_EOB``)
     - 0 zero level, 1 level 1, 2 level 2 or more, 3 EOB token, 4 EOB
       branch (every record without ctx[10], which includes every ``SYM_EOB``)
   * - 576 to 578
     - Skip, by skip context
     - skip value
   * - 579 to 594
     - Partition, by partition context
     - partition
   * - 595 to 602
     - Y mode by size group, two words a group (inter frames), at
       595 + 2 * group
     - mode mod 5 in word mode / 5
   * - 603 to 622
     - UV mode by y mode, two words a y mode, at 603 + 2 * y mode
     - uv mode mod 5 in word uv mode / 5
   * - 623 to 624
     - Segment id
     - id mod 5 in word id / 5
   * - 625 to 628
     - intra_inter, by context
     - value
   * - 629 to 638
     - single_ref, word 629 + 2 * context + node
     - bit value
   * - 639 to 645
     - Inter mode, by context
     - NEARESTMV 0, NEARMV 1, ZEROMV 2, NEWMV 3
   * - 646
     - MV joint
     - joint
   * - 647 to 672
     - MV component c (0 vertical, 1 horizontal) at 647 + 13 * c + w: sign
       (w 0), class (w 1 to 3), class0 (w 4), bits (w 5 to 9), class0_fp
       (w 10 and 11, by class0 value), fp (w 12)
     - sign, class0 and fp: value. Class: class mod 5 in w = 1 + class / 5.
       Bit j with value v: field 2 * (j mod 2) + v in w = 5 + j / 2
   * - 673 to 1023
     - Reserved
     -

A coefficient record increments field 4 and its level or EOB field in one
write. These are the decoder's counting rules: every token counts its level
class, the EOB branch counts each more-coefficients bin that is coded (so
never the position after a zero token), and a block that fills all n * n
positions counts no EOB. Partitions and uv modes are counted on every
frame, y modes and intra_inter only on inter frames, where they are coded
with the frame context. The frame end of keyframes and intra-only frames
reads the coefficient and skip words, and the frame end of inter frames also
reads the words from 579 to 672 (Probability Engine Unit, sections 4.3 and
4.5). Counts do not saturate. A 24-bit
field holds every count of a 4096x2304 frame.

5.1 Inter counts
----------------

The counts of inter blocks follow the decoder, which counts each syntax
element it reads. The increments of each record are listed below, with
B = 647 + 13 * c for component c (0 row from ctx 1, 1 column from ctx 2) and
the fields of section 2.4.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Record
     - Increments (word, field)
   * - ``SYM_REF_FRAME``
     - (629 + 2 * ctx[2:0], value != LAST), and when value is not LAST also
       (630 + 2 * ctx[5:3], value == ALTREF)
   * - ``SYM_INTER_MODE``
     - (639 + ctx, value)
   * - ``SYM_MV`` joint
     - (646, joint)
   * - ``SYM_MV`` component, every class
     - (B, sign) and (B + 1 + k / 5, k mod 5)
   * - ``SYM_MV`` component, class 0
     - (B + 4, d) and (B + 10 + d, f)
   * - ``SYM_MV`` component, class k of 1 to 10
     - (B + 5 + j / 2, 2 * (j mod 2) + bit j of d) for each j from 0 to
       k - 1, and (B + 12, f)

The decoder also counts hp, as 1 when the bit is not read, which is always
the case here. The store keeps no hp count, because the hp probabilities are
never adapted. A component record updates up to eight words at once, so the
words 629 to 672 are held in registers beside the count RAM, and the read
port returns them with the same latency.

The probability engine reads the store through the port below. The read
data follow one cycle after the enable. The port may be used only while the
tokenizer is idle, from ``tok_fctl_done_o`` until the next
``fctl_tok_pipe_start_i``.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
   * - ``prob_tok_cnt_en_i``
     - 1
     - in
   * - ``prob_tok_cnt_addr_i``
     - 10
     - in
   * - ``tok_prob_cnt_data_o``
     - 120
     - out

6 Stop
======

``fctl_tok_stop_i`` clears the pipeline, the record and beat queues and the
frame state within two cycles. No write command is issued after it. The
count store is left as it was and is cleared by the next frame start.

7 Ports
=======

The ports other than the count port of section 5 are given below. Read
ports of the M-to-P bank have one cycle of latency.

==============================  =====  ==========================================
Port                            Dir    Meaning
==============================  =====  ==========================================
``fctl_tok_pipe_start_i``       in     Frame start, clears pointers and counts
``fctl_tok_enc_cfg_i``          in     Encode shadow
``fctl_tok_stop_i``             in     Drops the frame
``tok_fctl_done_o``             out    Pulse after the last beat was handed over
``tok_fctl_overflow_o``         out    Pulse when a region would overflow
``md_tok_bank_valid_i``         in     A full bank is offered
``md_tok_bank_i``               in     Its index
``tok_md_bank_done_o``          out    Pulse releasing the bank
``tok_md_item_en_o``, addr      out    Item read, {bank, item}
``md_tok_item_data_i``          in     128-bit item
``tok_md_coef_en_o``, addr      out    Level read, {bank, word}
``md_tok_coef_data_i``          in     32 levels of 16 bits
``tok_mem_wr_cmd_*``            out    ``sym`` write commands
``tok_mem_wr_*``                out    ``sym`` write data, full strobes
``tok_bsw_tile_beats_o``        out    Beats per tile, section 4
==============================  =====  ==========================================

8 Verification
==============

``make test`` runs the testbench ``dv/units/tok/tb_tok.sv`` in four cases,
in the simulator and in Verilator. The C++ reference ``dv/units/tok/tok_ref.cc``
builds random superblocks (partition items of every code, blocks of every
size with random skip, modes, segment ids and references, and transform
blocks of every size, type and plane with eob 0, full and random) and
tokenizes them by sections 2 to 5. Its scan tables are typed in apart from
the RTL's scan package, by ``dv/units/tok/gen_tok_scan_tables.py``. Blocks carry random positions inside the
superblock and random neighbour flags. On keyframes one block in five has
a reference other than ``REF_INTRA``. On inter frames half of the blocks of
8x8 and larger are inter blocks with random references, inter modes and
contexts, and their NEWMV differences cover every joint, both signs and
every class from 0 to 9.

================  =============================================================
Test              Checks
================  =============================================================
``tok_random``    Four frames (1, 2 and 4 tiles, with and without segment ids)
                  under write back-pressure. Every beat of every region, the
                  beat counts and all 1,024 count words are compared. The
                  frame written without back-pressure must reach 0.9 records
                  a cycle while an item waits (0.96 is logged).
``tok_inter``     Three inter frames (1, 2 and 4 tiles, with and without
                  segment ids) between two keyframes, compared as in
                  ``tok_random``, which checks the intra_inter contexts at SB
                  row 0, at tile starts and inside superblocks, the records
                  of inter blocks and the count words 629 to 672. The test
                  fails unless every reference, inter mode and joint, and
                  every class from 0 to 9 with both signs, occurs.
``tok_overflow``  A 2 KB symbol half overflows. The pulse must come once, no
                  write may leave the region, stop must end all traffic, and
                  the next frame must pass.
``tok_stop``      A stop while beats are being written must end all traffic,
                  and the next frame must pass.
================  =============================================================

The checker bound to wv_tok (``dv/sva/wv_tok_chk.sv``) asserts the write
client handshakes, single result pulses, count reads only while no record
flows, one tile per open beat, that y mode, intra_inter and inter records
fit the frame type, and that every component record is even, nonzero and at
most 16384 in magnitude. It runs in every simulation of the unit and of the top.

A stop can cut a write command whose data are only partly handed over. The
memory engine must then drop that command.
