===========================================
Partition and mode decision (wv_md)
===========================================

1. Design
=========

Mode decision is stage M of the superblock pipeline. For every SB in raster
order it takes a source bank and a candidate bank, waits for a free output
bank, walks the partition tree in decode order, chooses the intra modes of
every block closed loop through the predictor (wv_intra_pred) and the
transform unit (wv_tq), and fills the output bank with items, quantized
levels, loop filter information and the unfiltered reconstruction. It owns
the line buffers that carry reconstructed pixels and contexts from one SB
row to the next, so the P stage reads no line buffer.

This revision codes keyframes with a fixed partition (FRAME_CTRL.fixed_part,
64x64 down to 4x4). Partition search, inter candidates, the reference MV
list and the budget guard are not built yet.

The unit is built from the modules in the following table.

================  ==============================================================
Module            Role
================  ==============================================================
wv_md             top level, line buffer RAMs, predictor and transform instances
wv_md_ctrl        SB sequencer, partition walker, block decisions, items
wv_md_cmd         transform block commands of the current block
wv_md_ctx         above and left entropy contexts
wv_md_txb         transform blocks through prediction and transform
wv_md_edge        reconstructed edges of one plane (three instances)
wv_md_obank       output banks, their ring and the recon writer
================  ==============================================================

The transform block engine takes commands into an in-order queue of eight.
When a command is taken, its neighbours are gathered from the working edges
and sent to the predictor, and its request is sent to the transform unit.
The engine then reads the source words of each queued block in turn, pairs
predicted and source beats into the transform unit, and, at the head of the
queue, takes the recon beats, levels and result. Recon beats update the
working edges when the command asks for it. A block is complete when its
result, its last recon beat and its last level beat have all been taken,
because the transform unit may present the result first.

A 64x64 block runs its passes one after the other: the three luma
candidates, the luma winner, then the three chroma candidates and the chroma
winner, each pass over its four luma (or one U and one V) transform blocks,
and one transform block in flight at a time. Smaller blocks have one
transform block per plane and candidate, so they run in rounds of
independent commands. An evaluation round issues the three luma candidates,
and with the first sub-block also the U blocks and then the V blocks of the
three chroma candidates, back to back. For transform blocks of at most two
beats, the second and third candidate of a plane replay the source beats of
the first from a small cache instead of reading the source bank again.

For blocks of 8x8 and BLOCK_4X4, whose transform blocks have at most two
beats, the engine keeps the recon beats, level beats, SSE and eob of every
command of an evaluation round in one of nine slots (RAMs behind the 1R1W
wrapper). The final round then replays the winners' slots through the same
path that transform results take, so the working edges, the recon and level
stores and the items see exactly what a second pass would have given, with
no prediction or transform in between. A final round issues the luma winner, and with the
last sub-block also the U and V winners. Only final rounds and the passes of
a 64x64 block write the working edges, so the working edges equal the
committed ones throughout an evaluation round. Both orders give exactly the
decisions of section 4.

The edge store keeps, per plane, the SB's above row and left column as they
arrived from the line buffer and from the SB to the left, the bottom-most
reconstructed pixel of every column and the right-most of every row, and the
bottom-right pixel of every 4x4 unit. A working copy follows the candidate
being tried. It is restored from the committed copy at the start of every
pass and committed after the final pass.

2. Interface
============

The ports are listed in the following table. Every bank read port returns
data one cycle after its enable.

=========================  ===  =========================  ==================================================
Port                       Dir  Type                       Meaning
=========================  ===  =========================  ==================================================
clk_i                      in   logic                      clock
rst_ni                     in   logic                      asynchronous reset, active low
fctl_md_stop_i             in   logic                      drop the frame, clear every bank and return to idle
fctl_md_pipe_start_i       in   logic                      start the frame's SBs
fctl_md_enc_cfg_i          in   wv_frame_cfg_t             encode shadow, sampled at pipe start
md_fctl_done_o             out  logic                      pulse when the last SB of the frame is finished
mem_md_src_valid_i         in   logic                      a source bank is full
mem_md_src_bank_i          in   [1:0]                      that bank
md_mem_src_done_o          out  logic                      release of the bank, pulse
md_mem_src_addr_o          out  [10:0]                     {bank, word} read address
md_mem_src_en_o            out  logic                      read enable
mem_md_src_data_i          in   [127:0]                    source word
ie_md_cand_valid_i         in   logic                      a candidate bank is full
ie_md_cand_bank_i          in   logic                      that bank
md_ie_cand_done_o          out  logic                      release of the bank, pulse
md_ie_cand_addr_o          out  [9:0]                      {bank, entry} read address
md_ie_cand_en_o            out  logic                      read enable
ie_md_cand_data_i          in   [83:0]                     candidate entry (wv_ie_cand_t)
md_tok_bank_valid_o        out  logic                      an output bank is ready for the tokenizer
md_tok_bank_o              out  logic                      that bank
tok_md_bank_done_i         in   logic                      release by the tokenizer
tok_md_item_addr_i         in   [10:0]                     {bank, item}
tok_md_item_en_i           in   logic                      item read enable
md_tok_item_data_o         out  [127:0]                    item
tok_md_coef_addr_i         in   [8:0]                      {bank, word}
tok_md_coef_en_i           in   logic                      level read enable
md_tok_coef_data_o         out  [511:0]                    32 levels, lane 0 in bits 15:0
md_lf_bank_valid_o         out  logic                      an output bank is ready for the loop filter
md_lf_bank_o               out  logic                      that bank
lf_md_bank_done_i          in   logic                      release by the loop filter
lf_md_mi_addr_i            in   [6:0]                      {bank, 8x8 index}
lf_md_mi_en_i              in   logic                      filter information read enable
md_lf_mi_data_o            out  wv_lf_mi_t                 filter information
lf_md_rec_addr_i           in   [9:0]                      {bank, word}
lf_md_rec_en_i             in   logic                      recon read enable
md_lf_rec_data_o           out  [127:0]                    recon word, source bank layout
=========================  ===  =========================  ==================================================

The tokenizer and the loop filter take every output bank in ring order, each
on its own, and a bank is free again once both have released it. A consumer
may release only a bank it holds and may read only that bank.

3. Partition walk
=================

The tree is walked in decode order. A node of level l (0 for 64x64 up to 3
for 8x8) at mi position (r, c) has ``hbs = 4 >> l`` (0 for 8x8) and

* has_rows = ``r + hbs < mi_rows``,
* has_cols = ``c + hbs < mi_cols``.

A node whose origin lies outside the frame is not visited. A visited node
takes PARTITION_NONE when its size is at most the fixed size and it has both
rows and columns, and PARTITION_SPLIT otherwise. SPLIT is therefore chosen
in every forced case (missing rows, missing columns or both), HORZ and VERT
never occur, and a node below the fixed size, which only a forced split
creates, is coded whole when it can be. With fixed_part 4x4 every 8x8 node
is split and codes one BLOCK_4X4 block with four sub-block modes. An 8x8
node always has rows and columns.

The partition code of a node follows from has_rows and has_cols as the
wv_part_code_e comments give it. Its context is formed as the ffmpeg decoder
forms it: ``ctx = bsl * 4 + above + 2 * left`` with bsl the item field
(0 for 64x64), ``above = (apc[c] >> (3 - bsl)) & 1`` and
``left = (lpc[r & 7] >> (3 - bsl)) & 1``. Note that this numbers the
contexts from 64x64, in the order of ffmpeg's probability tables, where the
VP9 specification numbers them from 8x8. After each block, the above and
left partition contexts over the block's mi extent (the whole extent, also
past the frame edge) take the values in the following table.

==========  ======
Block       Value
==========  ======
64x64       0x0
32x32       0x8
16x16       0xC
8x8         0xE
BLOCK_4X4   0xF
==========  ======

4. Mode decision rule
=====================

4.1 Luma
--------

Every block uses the largest transform for its size (32x32 for 64x64
blocks). The three IE candidates of the block are tried in IE order. For
candidate k, every luma transform block of the block that starts inside the
frame (x below 8 * mi_cols and y below 8 * mi_rows) is predicted in raster
order through wv_intra_pred with mode k and passed through wv_tq. Each
transform block predicts from the reconstruction of the earlier transform
blocks of the same candidate, and from the committed reconstruction outside
the block. The distortion D(k) is the sum of the ``sse`` results of wv_tq
over those transform blocks. The winner is the candidate with the least
D(k), and a tie goes to the earlier candidate. Candidates are evaluated even
when two of them carry the same mode.

A BLOCK_4X4 block is decided one 4x4 sub-block at a time in the order 0 to
3, each with the three candidates of its own 4x4 position and a single
transform block. The winner of sub-block s is committed before sub-block
s + 1 is tried.

4.2 Chroma
----------

The uv mode is chosen after the luma mode, with the three chroma candidates
of the block in IE order. For candidate k, the U transform block and then
the V transform block at the block's chroma origin are predicted and
reconstructed, and D(k) is the sum of their ``sse``. The least D(k) wins,
ties to the earlier candidate. A BLOCK_4X4 block uses the chroma candidates
of its 8x8 position. The uv transform size is TX_4X4 for blocks of 8x8 and
below, and otherwise half the luma block size, at most TX_32X32, so every
block has one transform block per chroma plane.

4.3 Committed result
--------------------

The reconstruction, levels and eobs of a block are exactly those of its
winning candidates. skip is 1 when every coded transform block of the block
in every plane has eob 0. A skipped block carries no transform block items.
Its levels, which are all zero, are still written to the level store.

The transform type of a luma block of 4x4 to 16x16 follows its mode (its
sub-block mode for BLOCK_4X4) by the table below, as the decoder assigns it.
Luma 32x32 and every chroma block use TX_DCT_DCT.

==================================  ===============
Mode                                wv_tx_type_e
==================================  ===============
DC_PRED, D45_PRED                   TX_DCT_DCT
V_PRED, D117_PRED, D63_PRED         TX_ADST_DCT
H_PRED, D153_PRED, D207_PRED        TX_DCT_ADST
D135_PRED, TM_PRED                  TX_ADST_ADST
==================================  ===============

The qindex of every request is seg_qindex[0] when segmentation is enabled
and base_qindex otherwise. Segment ids are 0.

5. Neighbours of a transform block
==================================

The predictor receives raw reconstructed pixels and the counts of those that
exist, and applies the decoder's substitutions itself (see the intra
estimation unit document, section 2). For a transform block of size N at
plane position (x, y), with the plane's frame edges ``W = 8 * mi_cols >> ss``
and ``H = 8 * mi_rows >> ss``, the request carries the values in the
following table.

==================  =================================================================
Field               Value
==================  =================================================================
above               pixels (x + i, y - 1) for i = 0 to 2N - 1
above_avail         0 without a row above, else min(N + E, W - x)
left                pixels (x - 1, y + i) for i = 0 to N - 1
left_avail          0 without a column to the left, else min(N, H - y)
above_left          pixel (x - 1, y - 1)
==================  =================================================================

E is 4 for a 4x4 luma transform block that is not in the right column of
its block (sub-blocks 0 and 2 of a BLOCK_4X4), and 0 otherwise. A row above
exists unless y is 0 in the first SB row. A column to the left exists
unless x is 0 at the first SB column of a tile. Every pixel is the
unfiltered reconstruction as it stands when the transform block is
predicted, so above-right pixels come from transform blocks that precede
it. The above-left pixel of a transform block at the top-left corner of an
SB comes from the SB row above. It is the last pixel of the above row that
the SB to the left read at its start, so it is latched before that SB
overwrites the pixel row of the line buffer.

6. Contexts
===========

Every context is formed from state that is reset at frame start (above
arrays) and at the start of each SB row of a tile (left arrays), as the
decoder resets it. Reset values are 0 for partition, skip and nonzero
contexts and DC_PRED for modes.

* skip_ctx is the above skip flag plus the left skip flag of the block's
  top-left mi. After the block both arrays take its skip flag over its mi
  extent.
* The keyframe mode contexts of a block of 8x8 or more are the mode of the
  4x4 column above its left column and of the 4x4 row to the left of its top
  row, both in field [0] of above_mode and left_mode. A BLOCK_4X4 carries
  one pair for each sub-block, taken inside the block where the neighbour
  is a sub-block of its own. After the block the above modes of its 4x4
  columns take the modes of its bottom row, and the left modes of its 4x4
  rows take the modes of its right column.
* nz_ctx of a transform block is ``a + l``, where a is the OR of the above
  nonzero flags over the transform block's 4x4 columns that lie inside the
  frame, and l likewise for its rows. After a coded transform block the
  flags over its columns and rows inside the frame take ``eob > 0``. Flags
  outside the frame stay 0. A skipped block leaves every flag of its extent
  at 0, which is what its zero eobs give.

7. Output bank
==============

7.1 Items
---------

Items are written in decode order from word 0 and end with ITEM_SB_END. For
every visited node the walker writes an ITEM_PARTITION, also when its code is
PART_CODE_NONE. A coded block follows as one ITEM_BLOCK, then, unless the
block is skipped, one ITEM_TXB per coded transform block: luma in raster
order, then U, then V. Every reserved bit is 0. The fields that need a word
beyond the package comments are listed in the following table.

=================  ============================================================
Field              Value
=================  ============================================================
part.bsl           node level, 0 for 64x64 to 3 for 8x8
block.sub_mode     winning luma modes of sub-blocks 0 to 3, all four equal
                   for a block of 8x8 or more
block.tx_size      luma transform size
block.uv_mode      winning chroma mode
block.ref_frame    REF_INTRA, with mv 0 and seg_id 0
txb.row4, col4     4x4 position inside the SB plane (0 to 15 luma, 0 to 7
                   chroma)
txb.eob            eob reported by wv_tq
=================  ============================================================

7.2 Levels
----------

The level store holds 6,144 levels in 192 words of 32 (Y from level 0, U
from 4096, V from 5120). The levels of a transform block sit contiguously in
raster order of the block, from ``plane base + 16 * m``, where m is the
Morton index of the block's top-left 4x4 unit inside the SB plane (column
bit 0 in bit 0, row bit 0 in bit 1, and so on). A 4x4 block fills half a
word, and a larger block whole words.

7.3 Loop filter information and recon
-------------------------------------

Each of the 64 8x8 units of the SB holds a wv_lf_mi_t in raster order, with
level = cfg.lf_level, skip_inter = 0, the luma transform size and the size of
the block that covers it. Units outside the frame hold no defined value.

The recon store has the layout of a source bank. Every pixel of a coded
transform block is written, and pixels outside every coded transform block
are undefined.

8. Candidate bank
=================

Entries are read at the addresses of the intra estimation unit document,
section 5. For a block of 8x8 or more, the luma entry of the block and then
the chroma entry of the block are read. For a BLOCK_4X4, the four luma 4x4
entries in sub-block order and then the chroma entry of its 8x8 are read.
Only the three modes of an entry are used.

9. Line buffers
===============

The unit owns two line buffers, each read at the start of an SB in rows
below the first and written at its end. The pixel row holds, per SB column,
eight 16-byte words: luma columns 0 to 63 in words 0 to 3, U in words 4 and
5, V in words 6 and 7 (512 words for 4096 columns). The context row holds,
per SB column, the above partition, skip, mode and nonzero contexts
(wv_md_ctx_row_t, 136 bits, 64 entries). The left contexts, the SB's left
pixel column and the above-left corner are kept in flops.

The mode information rows that inter prediction needs (mi rows 8r-3 to 8r-1
with references, MVs, transform sizes and segments) are not built yet.

10. Stop
========

A pulse on fctl_md_stop_i returns the sequencer to idle, drops the
transform block in flight, empties the predictor, the transform unit and
the recon writer, and marks both output banks free and unheld. No input
bank is released by the stop, because their owners clear them on the same
pulse. The next frame starts from pipe start with no state of the stopped
one, since every context that the first SB row and the first SB of a tile
read is reset.

11. Performance
===============

The cycles that the stage spends on each SB (from taking its banks to
releasing them, with the output banks always free) are given in the
following table, as printed by the tests named. The specification's budget
for stage M is a mean of 8,000 cycles per SB with no SB above 12,000.

==========  =====================================  =====================================
Fixed size  Transform stand-in, mean per SB        wv_tq, mean per SB
            (make test, md_p<size>_128x128)        (make test, md_tq_p<size>_128x128)
==========  =====================================  =====================================
64x64       2,220                                  6,901
32x32       2,145                                  3,332
16x16       2,060                                  4,644
8x8         3,825                                  5,604
4x4         6,969                                  11,044
==========  =====================================  =====================================

With wv_tq, the fixed partition of 4x4 misses the mean budget, while it
stays under the 12,000 cycle bound. Its cycles follow the latency of an
evaluation round through the predictor and the transform unit (20 cycles
from request to result for a 4x4 transform block on the transform unit's
short path), and a BLOCK_4X4 needs four rounds in sequence, because each
sub-block predicts from the winner of the one before.

The gather of the neighbours runs in the cycle a command is taken, from
the working edges through a 64-way byte selection into the predictor's
input register. The unit has not been synthesized or timed at 600 MHz.

12. Verification
================

The unit testbench (tb_md) drives a source bank model, a candidate bank
model and a consumer that reads every item, the levels of every transform
block item, the 64 filter entries and every recon word of each output bank,
and compares them with a C++ reference written from this document
(md_ref.cc). The reference walks the tree recursively on a frame buffer, so
its neighbours come from the frame and not from an edge store. The tests in
the following table are run by make test and pass in the simulator. The
transform stand-in (wv_tq_standin.sv) quantizes each residual sample with a
power-of-two step and is modelled exactly by the reference. The wv_tq
variants check against the transform unit's own reference (tq_ref.cc).

============================  =========================================================
Test                          Checks
============================  =========================================================
md_p<size>_64x64              one SB, every fixed size
md_p<size>_128x128            2x2 SBs, corner modes forced at every SB's first block
md_p<size>_72x40              two partial SBs, forced splits at both frame edges
md_tq_p<size>_72x40           as above through wv_tq
md_tq_p<size>_128x128         as above through wv_tq
md_stop                       stop with a bank held and an SB in flight, then a frame
md_tiles                      four tile columns at 1024x72, corner modes forced
md_p4_16x16                   the smallest frame
md_p16_24x200                 a frame one SB column wide
============================  =========================================================

The same testbench builds and passes in Verilator for every stand-in test
above and for the wv_tq tests at 72x40. The wv_tq tests at 128x128 were run
in the simulator only. The testbench reaches the unit's internal
state only to count its busy cycles.

Assertions in wv_md_ctrl_chk, wv_md_txb_chk and wv_md_obank_chk cover the
request handshakes, bank ownership, the source credit and the walker's
range.
