===========================================
Partition and mode decision (wv_md)
===========================================

1. Design
=========

Mode decision is stage M of the superblock pipeline. For every SB in raster
order it takes a source bank and a candidate bank, waits for a free output
bank, chooses the partition tree and the mode of every block (an intra
mode, or on inter frames also a reference and a vector, section 20), runs
the chosen blocks through the predictor (wv_intra_pred) or the motion
compensation engine and the transform unit (wv_tq), and fills the output
bank with items, quantized levels, loop filter information and the
unfiltered reconstruction. It owns the line
buffers that carry reconstructed pixels and contexts from one SB row to the
next, so the P stage reads no line buffer.

The unit has two modes, selected by FRAME_CTRL.fixed_part. With fixed_part
0 the partition is searched (sections 3 to 9). With fixed_part 1 to 5 every
block takes the descriptor's size within the frame-edge rules, and only the
modes are decided (section 10). The search weighs every option by
distortion plus lambda times rate (section 4) in two tiers. The first tier
ranks the candidate modes of a block by the intra estimation cost plus
the table rate, and only the best one of each block goes through the
transform unit. Pruning and a budget guard, both controlled by
SEARCH_CTRL, bound the work. The search runs in two walks of the SB. The
search walk evaluates the options of every node and records the winner of
each node with the modes of its blocks in the decision bank (section 1.3).
The coding walk then visits the chosen tree only and codes it into the
output bank with the modes that the bank holds.

The unit is built from the modules in the following table.

================  ==============================================================
Module            Role
================  ==============================================================
wv_md             top level, line buffer RAMs, predictor and transform instances
wv_md_seq         SB sequence, input banks, line buffer loads and stores
wv_md_ctrl        fixed-partition walker and block decisions
wv_md_walk        node position and frame edges, shared by both walkers
wv_md_seg         ROI segment map, legal options, segment lambdas and counts
wv_md_srch        search and coding walks, node stack, decisions and lanes
wv_md_node        option order, pruning and guard of the current node
wv_md_dbank       decision bank, node partitions and block modes of two SBs
wv_md_blk         one block of the search: both tiers, rates and cost
wv_md_tier        first-tier ranking of a merged candidate list
wv_md_chain       transform block chains of a block, one per plane
wv_md_sctx        search contexts with their per-level and lane copies
wv_md_item        item words
wv_md_cmd         transform block commands of the current block
wv_md_ctx         above and left entropy contexts
wv_md_rd          mode cost reads and the rate-distortion choice of a candidate
wv_md_txb         transform blocks through prediction and transform
wv_md_edge        reconstructed edges of one plane (three instances)
wv_md_edge_write  one recon beat written into a plane's edges
wv_md_edge_lane   an option lane's copy of an 8x8 node's edges
wv_md_edge_copy   start and best edges of one node level
wv_md_obank       output banks, their ring and the recon writer
wv_md_ipath       inter path: port sharing, inter transform blocks, prediction mux
wv_md_inter       inter candidates of a block and their first tier
wv_md_mc          motion-compensated prediction, one span row a cycle
wv_md_mc_filt     64 lanes of the 8-tap filter
wv_md_mi          mode-information store of the reference MV list
wv_md_mvref       reference MV list and inter contexts
================  ==============================================================

The transform block engine takes commands into an in-order queue of eight.
When a command is taken, its neighbours are gathered from the working edges
and sent to the predictor, and its request is sent to the transform unit.
The engine then reads the source words of each queued block in turn, pairs
predicted and source beats into the transform unit, and, at the head of the
queue, takes the recon beats, levels and result. A block is complete when
its result, its last recon beat and its last level beat have all been
taken, because the transform unit may present the result first.

The 4x4 intra transform blocks of the coding walk, luma and chroma, go
through the short reconstruction loop (wv_tq_loop, Transform and
Reconstruction Unit document, section 1.5) instead, which wv_md places
beside the engine. Such a command sends no predictor or transform request.
Its neighbours are gathered from the working edges as it is taken, like a
predictor request, and wait with its mode, type, qindex and back fields in a
queue of eight until the engine has read its source beat. The loop then
takes the whole block as one command. The loop cannot be stalled, so its
levels with the end of block and its reconstruction wait in queues of eight
until the block reaches the head of the in-order queue, where they are
taken like the beats of the transform unit. The edges, the nonzero flags,
the items, the level store and the recon therefore see the blocks in the
same order as before. The loop gives no squared error or rate, which only
the search uses, so the result of such a block carries 0 for both. Larger
transform blocks, the transform blocks of an inter block, and every block
of the search walk and of the fixed-partition mode stay on the predictor
and the transform unit.

A plane of loop blocks issues its next transform block without waiting for
the result of the one before. A neighbour group of the loop command (above,
above right, left, above left) that lies in an earlier transform block of
the same block and plane names that block by its back field, the number of
loop commands between the two, and the loop takes the group from its
history, so the stale pixels gathered from the edges are not used. A
plane of a block holds at most 2x2 transform blocks, and the chain keeps
the loop command number of each one it has issued. Neighbours outside the
block are complete before
the block starts, because the walker starts a block only once the one
before it has ended. The item of a loop block carries the nonzero context
of section 12 formed as its result returns: each of the two flags is that
of the earlier transform block of the block when the neighbour lies in it,
and otherwise the flag outside the block as it stood at issue.

1.1 Search engine
-----------------

The search walk holds one stack entry for each level from 64x64 to 8x8.
An entry keeps the node's option in progress and the options still to
try, the least cost so far with its option, the running cost and units of
the option in progress, the costs of NONE and SPLIT and the skip of NONE
for pruning, the allowance A and the count S of the guard, and for a SPLIT
the allowance As with the units spent by the children entered so far.
The node position is a Morton index of its first 8x8 unit, so the next
node after a finished one follows from the index and the level.

Above 8x8, options are evaluated one after the other in the order of
section 7.1. An open 8x8 node of the search walk runs its four options at
once in four block engines (section 18.1). Each block goes through
wv_md_blk. It reads every
candidate entry of the block and both skip rates in its first cycles,
ranks the first tier (section 5) one coded position at a time, and hands
each winner to wv_md_chain as soon as it is known. Each plane is a chain
of its own there, because a transform block predicts from its own plane
and reads only its own plane's nonzero flags. A plane issues its next
transform block once its previous result is back, so up to three are in
flight, and luma starts while the first tier still ranks the later
positions of a sub-8x8 block and the chroma list. The coding walk issues
in item order (luma, then U, then V), because results return in issue
order. The block returns its J and its skip flag, and the walker charges
its units. A SPLIT above 8x8 pushes its first visited child, and a
finished child adds its cost and units to the parent's option before the
next child is entered.

The state that an option changes is the reconstruction held in the working
edges of wv_md_edge (the above row, the left column and the corner cells
of each plane) and the contexts of wv_md_sctx. Both keep, for each of
levels 1 to 3, a start copy taken when a node of that level is entered and
a best copy taken when an option becomes the least cost. An option changes
the edges only over its node's columns, rows and 4x4 cells, so an edge
copy (wv_md_edge_copy) holds just that square, and a load writes it back
over the working edges. The context copies hold the whole above and left
arrays. An option other than the first starts from the start copy, and a
node whose winner is not the last option tried loads the best copy before
the walk moves on. Level 0 needs no best copy, because the coding walk
starts again from the SB's start: the edges take it from their committed
copy, which they keep until the end of the SB, and the contexts from their
level 0 start copy. The winner of every node and the modes of its blocks
are written into the decision bank as the node ends (section 1.3).

The coding walk restores the SB's start state and visits the chosen tree
with one option per node. Its blocks go through lane 0 of the block
engine, which now writes the items, the levels, the recon and the filter
information. A block of the coding walk reads no candidate and ranks
nothing. It takes its luma modes, its uv mode and, on inter frames, its
kind from the bank, forms the mode contexts of its coded positions from
the neighbours' modes and its own, and issues its transform blocks at
once. An inter block runs its one inter pass with no trial pass before it,
and an intra block of an inter frame its one intra pass. Because every
block sees the state the decoder sees, the transform results equal those
of the search walk, so no scratch of items, levels or recon is kept for
the losing options. The price is that the chosen blocks pass through the
transform unit a second time (section 18.1).

On inter frames the inter first tier of every block still runs in the
coding walk, because the reference MV list gives the inter contexts and
the coded vector difference of the item, and the mode-information store
takes the block as it ends. Its choice is not used. The reference, inter
mode and vector that the block codes come from that first tier, and a
bound assertion (wv_md_srch_chk) checks that they equal the ones in the
bank.

The guard arithmetic of section 9.2 uses shifts and adds (W[3] = 5 is
4 + 1) on 20-bit counts, which give the results of the 17-bit rule and
leave room for the counts of an SB without the guard. The pruning test
compares ``Jnone << 4`` with ``(Jsplit << 4) - (Jsplit << 1)``. The
partition rate of an option is read as the option starts and its cost is
added three cycles later, while the first block runs, and the product of
a block's cost is registered in a cycle of its own.

1.2 Fixed-partition engine
--------------------------

In the fixed-partition mode a 64x64 block runs its passes one after the
other (the three luma candidates, the luma winner, then the three chroma
candidates and the chroma winner), one transform block in flight at a time.
Smaller blocks run in rounds of independent commands, and the results of
an evaluation round for transform blocks of at most two beats are kept in
slots and replayed as the final round, so the working edges, the stores and
the items see exactly what a second pass would have given.

1.3 Decision bank
-----------------

The decision bank (wv_md_dbank) holds, for each of two SBs, the partition
chosen at every node and the modes of the blocks of the chosen option.
Node n of an SB has index 0 for the 64x64 node, 1 + z[5:4] for a 32x32
node, 5 + z[5:2] for a 16x16 node and 21 + z for an 8x8 node, where z is
the Morton index of the node's first 8x8 unit. The partitions are held in
flops, 85 entries of 2 bits for each SB. The blocks are held in a RAM
wrapper of 256 words of 104 bits, word {bank, n}, which maps to eight
64x64 register files because it passes 4,096 bits. The words of one SB are
listed in the following table.

=========================  ===========================================================
Node and chosen option     Word
=========================  ===========================================================
above 8x8, NONE            block 0 is the block, block 1 is 0
above 8x8, HORZ or VERT    block 0 is the top or left half, block 1 the bottom or
                           right half, or 0 when the node has no rows or no columns
above 8x8, SPLIT           0, the child nodes hold the blocks
8x8, any option            block 0 is the one block of section 3.2, block 1 is 0
=========================  ===========================================================

Block 0 is held in bits 51 to 0 of the word and block 1 in bits 103 to 52.
The fields of a block (wv_md_dec_blk_t) are given in the following table,
with bit positions inside the block.

==========  ======  ==================================================================
Field       Bits    Value
==========  ======  ==================================================================
uv_mode     3:0     chroma mode of an intra block, 0 for an inter block
ymode[k]    7:4 to  luma mode of 4x4 position k = 0 to 3, at bits 4k + 7 to 4k + 4
            19:16   (section 3.2 for sub-8x8 blocks, all four equal above), 0 for an
                    inter block
mv.col      33:20   vector column of an inter block in eighth pels, else 0
mv.row      47:34   vector row of an inter block in eighth pels, else 0
inter_mode  49:48   inter mode of an inter block, else 0
ref_frame   51:50   reference of an inter block, REF_INTRA (0) for an intra block
==========  ======  ==================================================================

The search walk keeps the blocks of the option in progress and of the best
option so far for each level, the blocks of each lane of an 8x8 node and
the two blocks of VERT in lane 3 at 16x16 and 32x32 nodes. As a node ends,
its partition and the blocks of its winner are written at its index. The
coding walk reads the word of a node as it enters the node, and the word
stays on the RAM's output until the next node is entered, one cycle later
at the earliest. Every node of the chosen tree was visited by the search
walk of the same SB, so no word is read before it is written. Both walks of
an SB use the bank that bank_q selects, which turns over as the SB commits.
A coding stage that runs beside the search of the next SB will read the
other bank.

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
md_prob_cost_en_o          out  logic                      cost table read enable
md_prob_cost_addr_o        out  [15:0]                     cost table entry
prob_md_cost_i             in   [15:0]                     cost in 1/256 bit, two cycles after the enable
tq_prob_cost_en_o          out  logic                      coefficient cost read of the transform unit
tq_prob_cost_addr_o        out  [6:0]                      its slice and band
prob_tq_cost_i             in   [BAND_W-1:0]               its components, as the transform unit document gives
md_prob_seg_count_o        out  [143:0]                    block count of each segment, segment 0 in bits 17:0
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
may release only a bank it holds and may read only that bank. The cost
entries are those of the Probability Engine Unit document, section 7, and
the cost port may be read at any time between pipe start and the frame's
done pulse.

Every transform request carries nz_ctx (section 12) and is_inter, which is
1 for the transform blocks of an inter block (section 20.7). The ports to
the motion estimation unit are listed in section 20.11.

3. Partition tree and frame edges
=================================

3.1 Nodes
---------

The tree is searched and coded in decode order. A node of level l (0 for
64x64 up to 3 for 8x8) at mi position (r, c) has ``hbs = 4 >> l`` (0 for
8x8) and

* has_rows = ``r + hbs < mi_rows``,
* has_cols = ``c + hbs < mi_cols``.

A node whose origin lies outside the frame is not visited. The options of a
visited node are given in the following table. An 8x8 node always has rows
and columns.

=========================  ============================  =========================
has_rows, has_cols         Options                       Partition code
=========================  ============================  =========================
1, 1                       NONE, HORZ, VERT, SPLIT       PART_CODE_FULL
0, 1                       HORZ, SPLIT                   PART_CODE_HORZ
1, 0                       VERT, SPLIT                   PART_CODE_VERT
0, 0                       SPLIT                         PART_CODE_NONE
=========================  ============================  =========================

3.2 Blocks of an option
-----------------------

Above 8x8, NONE codes one block of the node's size. HORZ codes the top
half (2N x N) and, when has_rows is 1, the bottom half at ``r + hbs``. VERT
codes the left half (N x 2N) and, when has_cols is 1, the right half at
``c + hbs``. SPLIT visits the four child nodes of level l + 1 in the order
top-left, top-right, bottom-left, bottom-right.

At 8x8 every option codes exactly one block: NONE BLOCK_8X8, HORZ
BLOCK_8X4, VERT BLOCK_4X8 and SPLIT BLOCK_4X4. Sub-8x8 blocks code the
modes of their 4x4 positions as follows, where position k is 0 top-left, 1
top-right, 2 bottom-left and 3 bottom-right.

=============  ======================  ============================
Block          Coded modes, in order   Mode of every position
=============  ======================  ============================
BLOCK_8X4      m0, m2                  m1 = m0, m3 = m2
BLOCK_4X8      m0, m1                  m2 = m0, m3 = m1
BLOCK_4X4      m0, m1, m2, m3          own
=============  ======================  ============================

3.3 Transform blocks
--------------------

Every block uses its largest transform. The luma transform is the largest
square of at most 32x32 that fits in the block, and the chroma transform
is the largest square that fits in the chroma block (BLOCK_8X8 and below
have a 4x4 chroma block). The luma transform blocks of a block are
visited in raster order, then the U blocks in raster order, then the V
blocks. A transform block whose first column is at or past the plane's
frame width ``8 * mi_cols >> ss`` or whose first row is at or past
``8 * mi_rows >> ss`` is not coded, predicted or charged. The transform
type of a luma block of 4x4 to 16x16 follows its mode (the mode of its 4x4
position in a sub-8x8 block) by the table below. Luma 32x32 and every
chroma block use TX_DCT_DCT.

==================================  ===============
Mode                                wv_tx_type_e
==================================  ===============
DC_PRED, D45_PRED                   TX_DCT_DCT
V_PRED, D117_PRED, D63_PRED         TX_ADST_DCT
H_PRED, D153_PRED, D207_PRED        TX_DCT_ADST
D135_PRED, TM_PRED                  TX_ADST_ADST
==================================  ===============

The qindex of every request of a block is seg_qindex[s] of the block's
segment s (section 3.5) when seg_enable is 1, and base_qindex otherwise.

3.4 Partition context
---------------------

The partition context of a node is formed as the ffmpeg decoder forms it:
``ctx = bsl * 4 + above + 2 * left`` with bsl the node level (0 for
64x64), ``above = (apc[c] >> (3 - bsl)) & 1`` and
``left = (lpc[r & 7] >> (3 - bsl)) & 1``. Note that this numbers the
contexts from 64x64, in the order of ffmpeg's probability tables. When a
node is coded with NONE, HORZ or VERT, or is an 8x8 node, the above
partition context over the node's mi columns and the left one over its mi
rows (the whole extent, also past the frame edge) take the values of the
following table, by the size of the node's first block.

============  =====  =====
First block   Above  Left
============  =====  =====
BLOCK_64X64   0x0    0x0
BLOCK_64X32   0x0    0x8
BLOCK_32X64   0x8    0x0
BLOCK_32X32   0x8    0x8
BLOCK_32X16   0x8    0xC
BLOCK_16X32   0xC    0x8
BLOCK_16X16   0xC    0xC
BLOCK_16X8    0xC    0xE
BLOCK_8X16    0xE    0xC
BLOCK_8X8     0xE    0xE
BLOCK_8X4     0xE    0xF
BLOCK_4X8     0xF    0xE
BLOCK_4X4     0xF    0xF
============  =====  =====

3.5 Segments
------------

With cfg.seg_enable 1 every 8x8 unit of the frame belongs to a segment.
Rectangle r of the frame configuration (r = 0 to roi_count - 1, in 8x8
units with exclusive ends) contains the unit at mi position (row, col)
when ``x0 <= col < x1`` and ``y0 <= row < y1``. The unit takes segment
r + 1 of the highest-numbered rectangle that contains it, and segment 0
when none does. Rectangles from roi_count up are ignored. Segmentation
stays enabled when no unit lies inside any rectangle, and every block is
then in segment 0. With seg_enable 0 every unit is in segment 0 and the
rules below change nothing. The loop filter level is the frame's for every
segment.

The segment of a block is the segment of its first 8x8 unit. A block must
not span two segments, so every in-frame 8x8 unit that a block covers
must have the same segment, and units outside the frame are disregarded.
An option of a node above 8x8 is legal only when it is legal by the frame
edges (section 3.1) and none of the blocks it codes (section 3.2) spans two
segments. NONE is thus illegal when the node's in-frame units are not all
in one segment, HORZ when the top half or, with has_rows 1, the bottom half
is mixed, and VERT when the left half or, with has_cols 1, the right half
is mixed. SPLIT is always legal, and every option of an 8x8 node is legal
because a sub-8x8 block lies in one 8x8 unit. The partition code of a node
is still the one of section 3.1, so the segments change only which options
are tried, never the partition rate of an option.

The search takes as its first option the first legal one in the order
NONE, HORZ, VERT, SPLIT, and then evaluates SPLIT, HORZ and VERT as section
7.1 gives, leaving out every illegal option. A first option SPLIT above 8x8
has U = 0 for the guard, so such a node is always open. A closed node
(section 9) evaluates this first option only. Pruning (section 8) applies
only at nodes whose first option is NONE. In the fixed-partition mode
(section 10) a node takes NONE only when NONE is legal by the rule above,
and SPLIT otherwise.

Every block uses the lambda of its segment: ``rdmult[s]`` and
``satd_lambda[s]`` follow section 4.1 with dcq taken from the qindex of
segment s (seg_qindex[s], or base_qindex with seg_enable 0). The first
tier of a block uses satd_lambda[s], and its J (section 4.3) and the Jy and
Juv of the fixed-partition mode use rdmult[s]. The partition term Jp of a
node uses the rdmult of the segment of the node's first 8x8 unit. Every
ITEM_BLOCK carries the block's segment in seg_id.

wv_md_seg builds the segment map of each SB from the rectangles in five
registered steps: the rows and columns of the SB inside each rectangle,
the segment of each 8x8 unit, then the legal options of the 16x16, the
32x32 and the 64x64 nodes. The sequencer holds the SB's first fetch until
the map is complete, five cycles after the SB position changes. The rdmult and
satd_lambda of all eight segments are computed at pipe start, one segment
a cycle through one quantizer lookup and multiplier. The qindex and lambda
of the current block and the rdmult of the current node are registered
from the map a cycle after the walker's position changes, before the
block's first transform request or cost product. The seg_id of a block
item is taken from the map at the item's position as it is written.
In trial synthesis at the slow corner (``make build/syn/wv_md_seg/run.json``)
wv_md_seg alone takes 7,431 cells, 1,375 of them registers, and meets the
1,667 ps clock by 243 ps in the synthesis estimate. Its longest path is the
seg_id patch from the item data in to the item data out, which adds to the
item write path of the walkers.

At the frame's done pulse the unit holds, on md_prob_seg_count_o, the
number of ITEM_BLOCK items written in the frame for each segment (18 bits
each). The counts are cleared at pipe start and stay stable until the next
pipe start. With seg_enable 0 they are all 0 except segment 0.

4. Rate and distortion
======================

4.1 Lambda
----------

All arithmetic is on unsigned integers of the widths given, with no
saturation unless stated. Let dcq be the luma DC quantizer step of the
frame's qindex (the dc_qlookup table of the Transform and Reconstruction
Unit document, 11 bits). The two multipliers are fixed at pipe start,
one pair for each segment when segmentation is enabled (section 3.5):

* ``rdmult = (dcq * dcq * 59) >> 4`` (23 bits), the second-tier multiplier,
* ``satd_lambda = ((dcq * 11) >> 10) + 2`` (5 bits), the first-tier multiplier.

4.2 Rate terms
--------------

Rates are in 1/256 bit and are read from the cost port at the entries in
the following table. The mode contexts are those of section 12.

====================  ====================================  ===============================================
Term                  Entry                                 Applies to
====================  ====================================  ===============================================
Y mode m              18432 + (above * 10 + left) * 16 + m  every coded mode of the block (section 3.2)
UV mode m             20032 + y * 16 + m                    the block, with y the mode of position 3
Partition p           20192 + ctx * 4 + p                   a node with PART_CODE_FULL
Edge partition        20288 + ctx * 4 + e                   a node with PART_CODE_HORZ (e 0 HORZ, 1 SPLIT)
                                                            or PART_CODE_VERT (e 2 VERT, 3 SPLIT)
Skip s                20256 + skip_ctx * 2 + s              the block
Coefficients          rate field of the wv_tq result        every coded transform block, when skip is 0
====================  ====================================  ===============================================

A node with PART_CODE_NONE has a partition rate of 0.

4.3 Costs
---------

The distortion D of a block is the sum of the ``sse`` results of its coded
transform blocks in all three planes (32 bits). Its rate R is the sum of its
Y mode, UV mode and skip terms and, when skip is 0, the rate fields of
every coded transform block of the block (24 bits). The cost of the block
is

``J = ((R * rdmult + 128) >> 8) + (D << 7)``

with the product 47 bits wide and J 48 bits wide. The partition term of a
node option is ``Jp = (Rp * rdmult + 128) >> 8`` with Rp its partition
rate (16 bits). Sums of J are 48 bits wide and cannot overflow.

5. First tier
=============

5.1 Candidates
--------------

The candidates of a block come from the IE candidate table (section 14),
as given in the following table. An entry lists three modes with their
costs. Where a block takes two entries A and B, its list is the three modes
of A in order followed by the three modes of B in order. A mode that
appears earlier in the list is removed from every later place (merging), so
a block has one to six candidates, in list order.

=====================  ==============================  ==============================
Block                  Luma entries                    Chroma entries
=====================  ==============================  ==============================
NONE above 8x8         the node's own                  the node's own
HORZ top, bottom       children 0 and 1, 2 and 3       children 0 and 1, 2 and 3
VERT left, right       children 0 and 2, 1 and 3       children 0 and 2, 1 and 3
BLOCK_8X8              the 8x8 node's own              the 8x8 node's own
BLOCK_8X4 m0, m2       4x4 at 0 and 1, 2 and 3         the 8x8 node's own
BLOCK_4X8 m0, m1       4x4 at 0 and 2, 1 and 3         the 8x8 node's own
BLOCK_4X4 mk           4x4 at k                        the 8x8 node's own
=====================  ==============================  ==============================

Children are the node's four quadrants in the order of section 3.2, and
their entries are those of blocks of the next level (the 4x4 entries for an
8x8 node). The chroma entry of a block is the one the IE table gives for
its luma size.

5.2 Cost and ranking
--------------------

For a candidate mode m of a list built from entries E (one or two), the
estimate is ``S(m) = sum over E of s_E(m)``, where ``s_E(m)`` is the cost
that E gives for m, or the cost of E's third candidate when m is not among
E's modes (24 bits each, 25 bits summed). The first-tier cost is

``C1(m) = (S(m) << 8) + satd_lambda * Rm``

(34 bits), where Rm is the Y mode term of m for a luma candidate and the UV
mode term of m for a chroma candidate. The candidate of least C1 wins, and
a tie goes to the earlier candidate in list order.

Luma is ranked first. A sub-8x8 block ranks its coded modes one after the
other in the order of section 3.2, each with the mode contexts that the
earlier winners give (section 12). The chroma list is then ranked with y
the luma winner of position 3.

6. Second tier
==============

The luma winner and then the chroma winner of every block go through the
transform unit, in the order of section 3.3. Each transform block is
predicted from the reconstruction as it stands when it is reached (section
11), so it sees the earlier transform blocks of its own block. Its request
carries the nz_ctx of section 12.

skip is 1 when every coded transform block of the block has eob 0. R, D and
J of the block then follow section 4.3. A skipped block keeps its
reconstruction (the prediction plus the zero residual) and its zero levels.

7. Partition decision
=====================

7.1 Search
----------

The first option of a visited node is its cheapest legal partition: NONE
when it has rows and columns, HORZ when it lacks rows, VERT when it lacks
columns, and SPLIT when it lacks both. Segments may rule out some of these
(section 3.5). A node evaluates its first option,
then SPLIT, then HORZ, then VERT, leaving out the options that are not
legal, that pruning drops (section 8) or that the guard leaves out
(section 9). The cost of an option is its Jp plus the J of each of its
blocks, or, for SPLIT above 8x8, Jp plus the cost of each visited child
node. The cost of a node is the least cost among its evaluated options. A
tie goes to the earlier option in the order NONE, HORZ, VERT, SPLIT,
whatever the order of evaluation.

Every evaluation sees exactly the state that the decoder would have after
decoding, in decode order, every block that was decided before the node,
followed by the blocks that the same option placed before it inside the
node. The state contains the reconstruction of all three planes and the
above and left partition, skip, mode and nonzero contexts. The options of
one node are therefore independent of each other. Only which options are
evaluated depends on the order of section 7.1, and the RTL may run them in
any order or at once as long as it evaluates exactly that set. The winning
option's blocks, levels, reconstruction and contexts become the state for
the next node.

7.2 Exhaustive mode
-------------------

SEARCH_CTRL with prune_en 0 and guard_en 0 is the exhaustive mode, in which
every legal option of every node is evaluated with the same candidates and
tiers. It is the reference for the search-quality target. The model must
also run it for any descriptor whatever its SEARCH_CTRL, as a separate
measurement.

8. Pruning
==========

Pruning applies when SEARCH_CTRL.prune_en is 1, at nodes with both rows
and columns (PART_CODE_FULL) whose first option is NONE (section 3.5) and
that the guard has not closed. It drops
options by the results of the options evaluated before them:

* When the block of NONE has skip 1, SPLIT, HORZ and VERT are dropped.
* Otherwise SPLIT is evaluated, and HORZ and VERT are dropped when
  ``(Jnone << 4) < 14 * Jsplit``, with Jnone and Jsplit the costs of those
  two options (section 7.1, 48 bits, products 52 bits). A SPLIT that the
  guard left out has no cost, and HORZ and VERT are then not dropped by
  this rule.

NONE is never pruned. At an 8x8 node NONE is BLOCK_8X8, SPLIT is
BLOCK_4X4, and HORZ and VERT are BLOCK_8X4 and BLOCK_4X8.

The rules were chosen on search-quality runs of the encoder model changed
to these rules (640x360 and 1280x720 keyframes of testsrc2, mandelbrot,
smptebars and noise at qindex 40, 100 and 180). They stayed within 1.1% of
the exhaustive search's total cost and cut the work units of an SB from a
mean of about 46,900 to about 20,600 at 640x360 and 17,500 at 1280x720.
Rules on the IE costs alone were tried and missed the 3% target by far,
because the IE costs do not see what smaller transforms gain.

9. Budget guard
===============

9.1 Units
---------

The guard counts work units, not cycles, so its result is the same whatever
the memory timing. A block that goes through the second tier charges 2
units for its first tier plus, for every coded transform block in every
plane, the latency of the transform unit for its size given below.

========  =====
Size      Units
========  =====
4x4       20
8x8       30
16x16     85
32x32     205
========  =====

The units U of an option with no node below it (NONE, HORZ and VERT above
8x8, every option at 8x8) are the sum over its blocks. They depend only on
the node's position. U of a SPLIT above 8x8 is not defined, and U of the
SPLIT of a node without rows and columns is taken as 0.

On an inter frame a block of 8x8 or larger also charges the inter units
of section 20.10, so U still depends only on the node's position and the
frame's enabled references.

9.2 Allowance
-------------

When SEARCH_CTRL.guard_en is 1 every SB starts with an allowance of
``A = guard_limit`` units for its 64x64 node. A node with allowance A is
open when ``A >= U`` of its first option, and closed otherwise. An open
node keeps the count S of the units charged by its options so far, which
starts at 0. Allowances and counts are 17 bits wide and never negative.

An open node evaluates its options in the order of section 7.1. An option
with no node below it, other than the first, is evaluated only when
``A - S >= U`` of that option as it is reached, and left out otherwise. A
SPLIT above 8x8 gets ``As = max(A - S, 0)`` as it is reached. Its visited
children are entered in order, and the child entered when m visited
children remain (m = 4 down to 1, this one included, counting the children
whose origin lies inside the frame) gets ``(max(As - spent, 0) * W[m]) >>
4`` with W[4] = 4, W[3] = 5, W[2] = 8 and W[1] = 16, where spent is the
units charged so far by the earlier children of this SPLIT. The units
charged by an option are those of every block evaluated inside it, in
every option of every node below it, closed nodes included.

A closed node evaluates only its first option, whose child nodes, for a
SPLIT, are all closed too. A closed node is not pruned. Each of its blocks
takes the first-tier winners of luma and chroma and goes through the
second tier as usual, and its units are charged like any others. With
guard_en 0 every node is open and no option is left out by the guard.

On the same runs, prune_en 1 with guard_en 1 and a guard_limit of 20,000
stayed within 1.7% of the exhaustive search with no
SB above 20,000 units, and a guard_limit of 16,000 missed the 3% target
(up to 4.6%). 20,000 is therefore the production setting.

10. Fixed-partition mode
========================

With fixed_part 1 to 5 a visited node takes PARTITION_NONE when its size is
at most the fixed size, it has both rows and columns and its in-frame units
lie in one segment (section 3.5), and PARTITION_SPLIT otherwise. SPLIT is therefore chosen in every forced case,
HORZ and VERT never occur, and a node below the fixed size, which only a
forced split creates, is coded whole when it can be. With fixed_part 5
every 8x8 node is split into a BLOCK_4X4. SEARCH_CTRL is ignored.

Modes are chosen by the second tier over every candidate instead of the
first tier. The three modes of the block's own entry are tried in entry
order (a BLOCK_4X4 tries each sub-block's own entry, one sub-block at a
time in the order 0 to 3, each committed before the next). For candidate k
every luma transform block is predicted, transformed and reconstructed, and

``Jy(k) = ((Ry(k) * rdmult + 128) >> 8) + (Dy(k) << 7)``

where Ry(k) is the Y mode term of the mode plus the rate fields of its luma
transform blocks and Dy(k) the sum of their ``sse``. The least Jy wins, a
tie going to the earlier candidate, so two equal modes give the result that
one would. The three chroma modes of the block's chroma entry are then
tried on the U and then the V transform block (the chroma entry of the
8x8 for a BLOCK_4X4), with Juv(k) formed likewise
from the UV mode term (y the luma winner of position 3) and the rate and
sse of both blocks. Skip, reconstruction and items then follow section 6.

11. Neighbours of a transform block
===================================

The predictor receives raw reconstructed pixels and the counts of those that
exist, and applies the decoder's substitutions itself (see the Intra
Estimation Unit document, section 2). For a transform block of size N at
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

E is 4 for a 4x4 transform block, of either plane, that is not in the right
column of its block in that plane, and 0 otherwise. This gives above-right
pixels to the left column of a BLOCK_4X4 and to the left 4x4 of a
BLOCK_8X4 in luma, and to the left 4x4 of every 16x8 chroma pair in
chroma. A row above exists unless y is 0 in the first SB row. A column to
the left exists unless x is 0 at the first SB column of a tile. Every
pixel is the unfiltered reconstruction of the evaluation's state (section
7.1), so above-right pixels come from transform blocks that precede it. The
above-left pixel of a transform block at the top-left corner of an SB comes
from the SB row above. It is the last pixel of the above row that the SB to
the left read at its start, so it is latched before that SB overwrites the
pixel row of the line buffer.

12. Contexts
============

Every context is formed from state that is reset at frame start (above
arrays) and at the start of each SB row of a tile (left arrays), as the
decoder resets it. Reset values are 0 for partition, skip and nonzero
contexts and DC_PRED for modes.

* skip_ctx is the above skip flag plus the left skip flag of the block's
  top-left mi. After the block both arrays take its skip flag over its mi
  extent.
* The mode contexts (above, left) of a coded mode are the above mode of its
  4x4 column and the left mode of its 4x4 row, where a neighbour inside the
  same sub-8x8 block is that block's mode at the neighbouring position.
  After the block the above modes of its 4x4 columns take the modes of its
  bottom row, and the left modes of its 4x4 rows take the modes of its right
  column.
* nz_ctx of a transform block is ``a + l``, where a is the OR of the above
  nonzero flags over the transform block's 4x4 columns that lie inside the
  frame, and l likewise for its rows. While a block is evaluated, its
  earlier transform blocks set the flags over their columns and rows inside
  the frame to ``eob > 0`` (each candidate of the fixed-partition mode
  starts again from the flags at the block's start). After the block the flags over its extent take
  these values, or 0 when the block is skipped. Flags outside the frame
  stay 0.

The nz_ctx of the final coding of a transform block is the one that its
item carries. It equals the nz_ctx of its evaluation, because the winning
option's state is the one that evaluation saw.

13. Output bank
===============

13.1 Items
----------

Items are written in decode order of the chosen tree from word 0 and end
with ITEM_SB_END. Every visited node writes an ITEM_PARTITION, also when its
code is PART_CODE_NONE. Each coded block follows as one ITEM_BLOCK, then,
unless the block is skipped, one ITEM_TXB per coded transform block in the
order of section 3.3. The items of each partition are given in the
following table.

============  ================================================================
Partition     Items after its ITEM_PARTITION
============  ================================================================
NONE          the block
HORZ          top block, then the bottom block when has_rows is 1
VERT          left block, then the right block when has_cols is 1
SPLIT         the items of each visited child node, above 8x8
any, at 8x8   the one block of section 3.2
============  ================================================================

Every reserved bit is 0. The fields that need a word beyond the package
comments are listed in the following table.

=================  ============================================================
Field              Value
=================  ============================================================
part.bsl           node level, 0 for 64x64 to 3 for 8x8
part.partition     chosen option (PARTITION_SPLIT for PART_CODE_NONE)
block.mi_row, col  block origin inside the SB
block.bsize        block size, BLOCK_4X4 to BLOCK_64X64
block.sub_mode     modes of positions 0 to 3 (section 3.2), all four equal
                   for a block of 8x8 or more
block.above_mode   mode context above of positions 0 to 3, [0] for a block
                   of 8x8 or more
block.left_mode    mode context left likewise
block.tx_size      luma transform size
block.uv_mode      chroma mode
block.ref_frame    REF_INTRA for an intra block, section 20.9 for the
                   inter fields
block.seg_id       segment of the block (section 3.5)
txb.row4, col4     4x4 position inside the SB plane (0 to 15 luma, 0 to 7
                   chroma)
txb.eob            eob reported by wv_tq
=================  ============================================================

13.2 Levels
-----------

The level store holds 6,144 levels in 192 words of 32 (Y from level 0, U
from 4096, V from 5120). The levels of a transform block sit contiguously in
raster order of the block, from ``plane base + 16 * m``, where m is the
Morton index of the block's top-left 4x4 unit inside the SB plane (column
bit 0 in bit 0, row bit 0 in bit 1, and so on). A 4x4 block fills half a
word, and a larger block whole words. A skipped block writes its zero
levels.

13.3 Loop filter information and recon
--------------------------------------

Each of the 64 8x8 units of the SB holds a wv_lf_mi_t in raster order, with
level = cfg.lf_level, ref_frame, mv and skip_inter of section 20.9, the
luma transform size and the size
of the block that covers it (for sub-8x8 blocks, BLOCK_8X4, BLOCK_4X8 or
BLOCK_4X4). Units outside the frame hold no defined value. The recon store
has the layout of a source bank. Every pixel of a coded transform block is
written, and pixels outside every coded transform block are undefined.

14. Candidate bank
==================

Entries are read at the addresses of the Intra Estimation Unit document,
section 5. Only the modes are used by the fixed-partition mode. The search
uses modes and costs (cand[k].cost, 24 bits).

15. Line buffers
================

The unit owns two line buffers, each read at the start of an SB in rows
below the first and written at its end. The pixel row holds, per SB column,
eight 16-byte words: luma columns 0 to 63 in words 0 to 3, U in words 4 and
5, V in words 6 and 7 (512 words for 4096 columns). The context row holds,
per SB column, the above partition, skip, mode and nonzero contexts
(wv_md_ctx_row_t, 136 bits, 64 entries). The left contexts, the SB's left
pixel column and the above-left corner are kept in flops.

The mode information rows that the reference MV list reads (mi rows 8r-3
to 8r-1 with references, modes and vectors) are held by the mode-information
store of section 21.1 in a line buffer of its own.

16. SEARCH_CTRL
===============

Descriptor word 44 (Interface Specification, section 5.7) holds prune_en
(section 8), guard_en and guard_limit (section 9). They reach the unit in
the encode shadow at pipe start. The fixed-partition mode ignores them.

17. Stop
========

A pulse on fctl_md_stop_i returns the sequencer to idle, drops the
transform block in flight, empties the predictor, the transform unit, the
short reconstruction loop with the queues of its commands and results, and
the recon writer, and marks both output banks free and unheld. No input
bank is released by the stop, because their owners clear them on the same
pulse. The next frame starts from pipe start with no state of the stopped
one, since every context that the first SB row and the first SB of a tile
read is reset.

18. Cycle accounting
====================

18.1 Search engine
------------------

The transform unit sustains 32 samples a cycle from 8x8 up and 16 for
4x4, with the latencies of section 9.1. The first tier costs no transform
work, because it uses the IE costs and a few rate reads, so every block
sends exactly one luma pass and one chroma pass to the transform unit.
The following table gives the transform work of an exhaustive SB without
frame edges.

===========================  ======================  ==========  ==========
Work                         Samples, luma + chroma  Per cycle   Cycles
===========================  ======================  ==========  ==========
NONE, HORZ, VERT, 64 to 16   9 x 6,144               32          1,728
8x8 NONE                     4,096 + 2,048           32, 16      256
8x4, 4x8 and 4x4             3 x 6,144               16          1,152
===========================  ======================  ==========  ==========

The throughput bound is therefore about 3,100 cycles, and the engine is
far from it, because it is latency bound. A transform block waits for the
result of the one before it in its plane, since it predicts from that
reconstruction and its nonzero context reads that end of block. One step
of a luma chain costs the predictor's five stages, the source reads, the
transform unit's latency and the completion of the result, which is about
30 cycles for a 4x4 block and 60 for an 8x8 block. Inside a block the
three planes run as separate chains and the luma chain starts as soon as
its first mode is ranked, so a block costs about its luma chain, plus
about 30 cycles of ranking, rate and cost, and a few of walk.

The options of a node predict only from the node's outside neighbours,
so they are independent of each other. The engine uses this at the 8x8
nodes of the search walk, which are the most numerous and run the longest
chains (a BLOCK_4X4 is four dependent 4x4 luma blocks). An open 8x8 node
runs its four options in four block engines (lanes) at once, as given in
the following table.

======  ===========  ==============================================================
Lane    Option       State
======  ===========  ==============================================================
0       NONE         the working edges and contexts
1       SPLIT        copies of the node's square of edges and of the contexts
2       HORZ         as lane 1
3       VERT         as lane 1
======  ===========  ==============================================================

Lanes 1 to 3 copy the working state as the node starts (wv_md_edge_lane
keeps the node's columns, rows and 4x4 cells of each plane). A lane
gathers its neighbours from the working edges outside the square and from
its own copy inside, and its recon beats and nonzero flags update only its
own copy. Once every lane is back, the options that the rules of sections
7 to 9 evaluate are compared in lane order with the usual tie rule, and the
winner's copy is loaded into the working state (NONE already holds it).
The node's units are the sum over the evaluated options, so the parent
sees exactly what the sequential walk gives.

At a 16x16 or 32x32 node the guard and pruning have decided whether HORZ
and VERT are evaluated by the time SPLIT ends. When both are, VERT runs in
lane 3 beside HORZ in lane 0, each of its two blocks after the other on
the lane's own copy, whose square covers up to half the SB for this
reason. VERT is compared last, as the order gives, and its copy is loaded
when it wins. On inter frames VERT stays in lane 0, because the blocks of
a 16x16 or 32x32 node may be inter and take their MV lists from the one
mode-info store of the working state. The sub-8x8 lanes are intra only. The node must lie in one segment, because the lanes take
the qindex and lambdas of the walker's current block.

The lanes share the candidate bank and the cost table, which have no way
to stall a reader, so a lane starts only when the lane before it has made
its last rate read (after its chroma ranking). The four partition rates
are read first, one a cycle. The transform block engine takes the
commands of all lanes into its in-order queue, and the walker keeps the
lane of every command in flight to route the results, which return in
order. The guard's choice among the options of an 8x8 node follows from
the node's position, so a lane that the guard leaves out never starts.
Pruning is known only from the results. A lane therefore starts before
NONE or SPLIT has decided whether it is evaluated, and a lane that pruning
drops is cleared at once. Its commands in flight still pass through the
transform unit, but the engine clears their edge update and the walker
marks their results dropped, so the node ends without waiting for them
and no result reaches the next node.

A node is then bound by the ranking of its lanes one after the other
(a step of the first tier takes its candidates plus about five cycles, so
about 130 cycles for the four lanes) and by the BLOCK_4X4 chain, whose
4x4 steps wait behind the other lanes' blocks in the in-order engine and
behind the transform unit's gap after an 8x8 block.

The following are not built, and the specification's budget is not met
without them:

* Above 8x8, NONE, SPLIT and HORZ still run one after the other, and so
  do all options of the 64x64 node. NONE and HORZ are as independent of
  SPLIT as the options of an 8x8 node, but SPLIT's units, which the guard
  needs for HORZ and VERT, are known only at the end of its subtree.
* The short reconstruction loop beside the transform unit (Transform and
  Reconstruction Unit document, section 1.5) takes a dependent 4x4 step in
  10 cycles in its unit test, against about 34 cycles here, but only the
  coding walk uses it (section 1). The 4x4 blocks of the search walk still
  go through the predictor and the transform unit, and a chain still waits
  for the whole result with its rate, because the search needs the rate of
  every block. Using the loop there needs the chains to issue on the
  reconstruction and nonzero flag and the loop's levels to reach the rate
  of the transform unit. It takes 4x4 blocks only, so an 8x8 step is
  unchanged.
* The coding walk runs after the search walk of the same SB on the same
  block engine, and sends every chosen block of 8x8 and larger through the
  transform unit a second time. Section 18.3 gives the step that makes it
  a stage of its own.

The guard charges the transform unit's latencies as if every evaluation
ran alone, so its units overstate the cycles of an 8x8 node run in lanes.
They are unchanged, because the stream must not depend on the engine's
timing.

18.2 Measured
-------------

The cycles of the search walk and the coding walk of each SB (from the
SB's start to the end of its coding walk) are printed for every frame by a
monitor bound into wv_md. The following table gives them at the
production setting of SEARCH_CTRL (prune_en 1, guard_en 1, guard_limit
20,000), with the whole frame's cycles per SB as the top-level testbench
reports them. The specification's budget for stage M is a mean of 8,000
cycles per SB with no SB above 12,000.

==========================  ===================  =========  =========  =============
Test (make target)          Clip                 Walk mean  Walk max   Frame per SB
==========================  ===================  =========  =========  =============
top_search_cycles_642_q100  testsrc2, 642x358    9,796      20,802     11,124
(make test-search-long)
top_search_642_q100         mandelbrot, 642x358  15,453     23,722     17,404
(make test-search-long)
==========================  ===================  =========  =========  =============

Both tests miss the bound of 12,000 cycles, and the means miss the
budget, because only the 8x8 nodes and VERT of the 16x16 and 32x32 nodes
run in parallel (section 18.1). The row of top_search_cycles_642_q100 was
measured with the decision bank and the short reconstruction loop in the
coding walk, whose own mean was 2,162 cycles per SB with at most 4,022.
Before them the test gave 9,999 and 22,350, and 11,333 over the frame. The
row of top_search_642_q100 was measured before them and has not been
repeated. Against the engine that evaluated one
option at a time (10,143 and 24,199 on testsrc2, 15,446 and 25,554 on
mandelbrot) the largest SB fell by 8% and 7% and the means hardly moved.
On testsrc2 most 8x8 nodes code NONE with skip, where the lanes gain
little, and on mandelbrot the guard closes the nodes of the heavy SBs,
which then run their first option alone.

The exhaustive search (prune_en 0, guard_en 0) of the small frames of make
test was measured with the same monitor bound into the top-level testbench,
by ``make build/test/<test>.result <test>_FILES=dv/units/md/tb_top_walk.f``.
The following table gives the walk cycles. The row of top_search_64_q40 was
measured before the decision bank and the short reconstruction loop and has
not been repeated.

===================  ====================  =========  ========  =============
Test                 Clip                  Walk mean  Walk max  Frame per SB
===================  ====================  =========  ========  =============
top_search_64_q40    testsrc2, 64x64       37,404     37,404    65,251
top_search_128_q100  mandelbrot, 128x128   20,370     21,190    29,621
===================  ====================  =========  ========  =============

The monitor also prints the cycles of the coding walk alone, from its first
cycle to the end of the SB's walk. The following table gives them for the
search unit test md_search_72x40 (``make build/test/md_search_72x40.result``,
production setting, two partial SBs) and for top_search_128_q100 (command
above, exhaustive), before the decision bank, with the modes taken from the
bank, with the 4x4 intra blocks through the loop one at a time in a plane,
and with the loop blocks of a plane issued without waiting, which is the
present design.

=========================================  ===================  ===================
Coding walk, mean and largest per SB       md_search_72x40      top_search_128_q100
=========================================  ===================  ===================
first tier ranked again, transform unit    1,599 and 2,583      4,768 and 6,099
modes from the decision bank               1,536 and 2,496      4,444 and 5,646
4x4 blocks through the loop, in turn       1,464 and 2,432      3,868 and 4,782
loop blocks issued without waiting         1,370 and 2,320      3,428 and 4,134
=========================================  ===================  ===================

The coding walk of top_search_128_q100 fell by 28% on the mean and by 32%
on the largest SB, and the whole walk of an SB by about 6%, because the
coding walk is only a fifth of it. The figures of the first row were taken
on the design before these changes with the same monitor.

md_search_tiles_64x64 (``make build/test/md_search_tiles_64x64.result``)
paints every 4x4 unit of one SB on its own base, and its exhaustive search
at qindex 60 codes 33 BLOCK_4X4, 14 BLOCK_8X4, 16 BLOCK_4X8 and one
BLOCK_8X8, so 63 of the 64 8x8 units are coded with 4x4 luma transform
blocks. Its coding walk took 8,656 cycles before these changes and 4,491
with them, against the budget of about 3,500 cycles for an SB of 4x4 blocks
in a coding stage of its own, which is therefore not met. The loop alone
codes such an SB in about 2,000 cycles (Transform and Reconstruction Unit
document, section 7). The difference lies in the walk's node and block
states, the start and end of each block, and the source reads of four
words for each 4x4 block, whose shares have not been measured.

The cycles that the stage spends on each SB in the fixed-partition mode
(from taking its banks to releasing them, with the output banks always
free) are given in the following table, as printed by the tests named.

==========  =====================================  =====================================
Fixed size  Transform stand-in, mean per SB        wv_tq, mean per SB
            (make test, md_p<size>_128x128)        (make test, md_tq_p<size>_128x128)
==========  =====================================  =====================================
64x64       2,232                                  7,490
32x32       2,163                                  3,541
16x16       2,129                                  5,637
8x8         4,078                                  7,077
4x4         8,279                                  12,197
==========  =====================================  =====================================

The fixed partition of 4x4 misses both the mean budget and the 12,000 cycle
bound, because each of the four sub-blocks of a BLOCK_4X4 waits for the
reconstruction and the rate of the one before, and for its Y choice of
section 10 (five cycles from its last result to the winner). The UV choice
runs while the final round issues the Y winner. The short reconstruction
loop does not change these figures, because the fixed-partition engine does
not use it. Each sub-block there chooses among three candidates by their
rates (section 10), and the loop gives no rate, while the final round of a
4x4 block already replays the kept results of its evaluation instead of
sending the block again.

18.3 Coding stage of its own
----------------------------

The next step, not started, makes the coding walk a stage C of its own
that codes SB k from the decision bank while the search walk, as stage S,
decides SB k+1. Stage C gets a block engine of its own that works as lane
0 does in the coding walk today (no first tier and no rates), a transform
block engine of its own with the short reconstruction loop, its own working
edges and contexts, and the output bank. It takes the transform unit before
S whenever both have a block ready. The decision bank is handed over as the
search of SB k ends, and S then writes the other bank.

S must not read state that C changes. Under review finding D-2 of the
design review record, S copies, before it hands over the bank of SB k,
what SB k+1 reads from SB k: the right column of SB k's reconstruction in
the three planes, the left partition, skip, mode and nonzero contexts, and
the mode information of SB k's last mi columns for the MV list. It also
latches, as it starts SB k+1, the above-left corner and the other entries
of the line buffers at SB column k that SB k+1 reads, because C replaces
them as it ends SB k. S then searches SB k+1 from these copies, and C
keeps its own edges, which it takes from the same reconstruction, so both
start SB k+1 from the same state. The line buffers are written by C only.

Under finding D-4, on frames of W SB columns, stages E and S start SB j
only once C has finished SB j - W, so that the row above is complete
before intra estimation and the search read it. This matters only on
frames of at most three SB columns, where the row above would otherwise
still be in C. The decisions then do not depend on the timing of the
stages, and the streams stay equal to the model's.

19. Verification
================

The unit testbench (tb_md) drives a source bank model, a candidate bank
model, a cost table model and a consumer that reads every item, the levels
of every transform block item, the 64 filter entries and every recon word
of each output bank, and compares them with a C++ reference (md_ref.cc).
The reference walks the tree recursively on a frame buffer, so its
neighbours come from the frame and not from an edge store. The cost table
returns a fixed hash of the address, which the reference reads too. The
transform stand-in (wv_tq_standin.sv) quantizes each residual sample with a
power-of-two step and returns a rate made up from its levels and nz_ctx,
and is modelled exactly by the reference. The wv_tq variants check against
the transform unit's own reference (tq_ref.cc). Their transform unit reads
coefficient costs of 0, so its rate is that of the signs and the extra bits
of the CAT tokens, which the reference computes. The
testbench also checks the nz_ctx of every request of a 64x64 block against
the reference, and that every final request carries the nz_ctx of its item.
The reference was written by the unit's designer, and only the fixed
partition mode is modelled by it, segments included.

============================  =========================================================
Test                          Checks
============================  =========================================================
md_mc, md_mc_far,             every predicted sample of the motion compensation
md_mc_gaps, md_mc_stalls      engine against the model's prediction, every phase
                              pair of both planes, every block shape, single
                              components, blocks over all four frame borders, far
                              vectors, idle gaps, held requests and a stalled port,
                              and a span filtered in every cycle back to back,
                              printing the samples a cycle
md_inter, md_inter_edge,      the inter first tier of random blocks against the
md_inter_ties                 testbench's own reading of section 20: merging, window
                              (every span read must lie in the SB's window), rates
                              with MV classes, prediction SAD and ties in list order,
                              and its cycles against the guard's units
md_inter_static_<size>        a searched inter frame whose LAST is the source picture,
                              through the whole unit: every unit of an inter block
                              reconstructs the source, and most units are inter
md_p<size>_64x64              one SB, every fixed size
md_p<size>_128x128            2x2 SBs, corner modes forced at every SB's first block
md_p<size>_72x40              two partial SBs, forced splits at both frame edges
md_tq_p<size>_72x40           as above through wv_tq
md_tq_p<size>_128x128         as above through wv_tq
md_stop                       stop with a bank held and an SB in flight, then a frame
md_stop_search                as md_stop, stopping a search walk before a fixed frame
md_tiles                      four tile columns at 1024x72, corner modes forced
md_p4_16x16                   the smallest frame
md_p16_24x200                 a frame one SB column wide
md_p<size>_128x128_q200       smooth content at qindex 200, sizes 64, 16 and 4
md_p<size>_642x358            both frame edges with odd mi counts, every fixed size
md_p<size>_640x360            a partial last SB row, every fixed size (test-search-long)
md_p<size>_roi_128x128        three ROI rectangles, every fixed size, segment counts
md_p64_roi_72x40              the rectangles over partial SBs
md_tq_p16_roi_128x128         the rectangles through wv_tq
md_roi_stop_search            a search walk under the rectangles, stopped, then a fixed frame
============================  =========================================================

Assertions in wv_md_seq_chk, wv_md_ctrl_chk, wv_md_rd_chk, wv_md_txb_chk
and wv_md_obank_chk cover the request handshakes, bank ownership, the
source credit, the walker's range and the order of cost fetches and
choices. wv_md_srch_chk and wv_md_chain_chk cover the search walk: one
block at a time, no copy of edges or contexts while a block runs, items
only in the coding walk, one transform block in flight a plane, and
results only for blocks in flight. wv_md_lane_chk covers the option lanes:
one start at a time into an idle engine, one reader a cycle on the
candidate and cost ports, a granted command held until taken, every
result routed to the lane of a command in flight, no lane copy while a
lane runs, and a result for every option that the rules evaluate.
wv_md_srch_chk also checks that every block of the coding walk ends with
the decision that the bank holds for it, which on inter frames compares
the reference, inter mode and vector of the inter first tier run again with
those of the search. wv_md_txb_chk covers the loop commands: 4x4 blocks of
the coding walk only, no predictor or transform request for them, their
neighbours present when their source beat is, no overflow of the queues of
the loop's results, and those results taken only by a loop block at the
head. wv_md_chain_chk allows several loop blocks of a plane in flight, at
most six in all.
wv_md_seg_chk checks that an SB starts only with its map complete, that
every transform request carries the qindex of the segment of its own
8x8 unit, and that every block item carries its segment and covers no
second segment inside the frame.

wv_md_mc_chk, wv_md_inter_chk and wv_md_ipath_chk cover the span request
handshake, the prediction jobs, the shared cost and source ports (never two
reads in one cycle), that no prediction job starts before the block's source
copy is complete, that motion estimation is read on inter frames only, that
inter commands come only from a block with an inter candidate, that every
predicted beat has an owner and every transform beat was promised to its job,
and the FIFOs of the inter transform path.

The unit's inter tests check properties and the first tier, and the
second tier's choice is compared with the model by the top-level inter
tests. The top_search tests compare the stream and the recon of every
frame with the encoder model's over exhaustive, pruned and guarded
settings, partial SBs at both frame edges, odd mi counts, two tile columns
and two memory timings.

The search mode has a testbench of its own, tb_md_search, which runs wv_md
with the transform unit itself and compares every output bank with the
encoder model's search. Its reference (md_search_ref.cc) places a keyframe
in a FrameState of the model and codes it with the model's md_encode_frame
at fixed_part 0 under the test's SEARCH_CTRL. The testbench gives the unit
exactly the inputs that the model used, as listed below.

* The source banks hold the model's source, padded by replication.
* The candidate banks hold the model's intra estimation entries, computed
  for every address read, including those that the table leaves unwritten.
* The cost port returns the mode, partition and skip entries of the model's
  cost tables, and the transform unit's cost port the coefficient
  components of the same probabilities, each two cycles after the read.
* SEARCH_CTRL and the qindex are those of the model's frame.

Items, levels, filter information and recon are checked as in tb_md, by the
port signals, bank models and output bank checks that the two testbenches
share (tb_md_harness.svh), each with its own reference lookups. The
expected item and mode information words are packed by the testbench into
the package's types from the model's fields. With probs set, the frame's
coefficient and skip probabilities are drawn at random, so the rates differ
from those of the default tables.

The source is drawn from the seed. Each SB is painted with a random
partition tree, and each leaf is flat, graded, striped or noisy (texture
sets the noise amplitude), so the best shape differs from block to block
and from level to level. With edges set only the SBs of the last SB row and
column are painted, and the others stay flat grey, which prunes at once and
keeps a whole frame short. Every test prints from the reference the number
of nodes of each level that chose each partition, the choices of the nodes
cut by a frame edge, and the closed nodes of the guard, read from the
model's search trace and counted where the last mi row or column cuts the
node. require_parts fails a test when some level has not chosen some
partition type, and require_closed_row and require_closed_col fail it when
no closed node is cut by that frame edge. With check_sbs the frame is
stopped after that many SBs have been checked and released.

The tests of md_search.mk are listed in the following table, with the time
of each run in the simulator, compilation included, on a shared machine.
The production setting is prune_en 1, guard_en 1 and a guard_limit of
20,000. md_search_72x40, md_search_72x40_fallback,
md_search_parts_256x192 and md_search_tiles_64x64 run in make test, and the
others in make test-search-long.

==========================  ====================================================  ======  ======
Test                        Frame and SEARCH_CTRL                                 Time    Result
==========================  ====================================================  ======  ======
md_search_72x40             72x40, qindex 100, production setting                  165 s  pass
md_search_72x40_exh         72x40, qindex 40, random probabilities, exhaustive     187 s  pass
md_search_72x40_prune       72x40, qindex 180, pruning without the guard           226 s  pass
md_search_72x40_guard       72x40, qindex 100, random probabilities, guard at      211 s  pass
                            20,000 without pruning
md_search_72x40_fallback    72x40, guard_limit 1,600, closed nodes at both frame   137 s  pass
                            edges required
md_search_parts_256x192     256x192, qindex 140, pruning without the guard,        110 s  pass
                            every partition type at every level required
md_search_tiles_64x64       64x64, qindex 60, exhaustive, every 4x4 unit painted    71 s  pass
                            on its own base
md_search_642x358           642x358, qindex 140, production setting, edge SBs      155 s  pass
                            painted
md_search_642x358_fallback  642x358, guard_limit 2,000, closed nodes at both       140 s  pass
                            frame edges required
md_search_640x360           640x360, qindex 180, random probabilities,             162 s  pass
                            production setting, edge SBs painted
md_search_640x360_fallback  640x360, guard_limit 4,000, closed nodes at mi row     170 s  pass
                            44 required
md_search_1280x720          1280x720, qindex 100, random probabilities,            246 s  pass
                            production setting, first 28 SBs
md_search_1280x720_exh      1280x720, qindex 100, exhaustive, first 6 SBs          211 s  pass
==========================  ====================================================  ======  ======

A copy of the testbench whose cost port added 3,000 to every DC_PRED y
mode entry, which the reference does not see, failed the run of
md_search_72x40 on three items of SB 1. A copy that added 2,000 to every
full-tree partition entry passed it, because no decision of that frame
changed.

The reference codes keyframes only, with one tile column and no ROI
segments. A stop in the middle of a search walk is exercised by
md_stop_search and md_roi_stop_search. The top_search tests of the
top-level test list compare the stream and the recon of every frame with
the encoder model's, byte for byte, over exhaustive, pruned and guarded
settings, partial SBs at both frame edges, odd mi counts, two tile columns
and two memory timings.

20. Inter blocks
================

20.1 Design
-----------

On an inter frame every block of 8x8 or larger can be coded as an inter
block with one reference and one vector. Sub-8x8 blocks stay intra. The
inter candidates of a block are ranked in the first tier by the luma SAD of
their motion-compensated prediction plus their rate. In the second tier the
best inter candidate and the best intra candidate each go through the
transform unit in luma, and the winner of the two then goes through it in
chroma. The prediction is formed by the motion compensation engine
(wv_md_mc), which reads the reference through the span port of wv_me and
applies the decoder's 8-tap filters. The span port serves mode decision from
its own copy of the window slots (Motion Estimation Unit document, section
3.3). Keyframes and intra-only frames are
coded as before, and nothing in this section applies to them.

A reference R (1 LAST, 2 GOLDEN, 3 ALTREF) is enabled when the frame is an
inter frame, bit R - 1 of cfg.ref_enable is set and the valid bit of the
block's entry of R in the motion estimation candidate table is set. The
motion estimation unit sets the valid bit exactly for the references that
ref_enable names, so the last condition only matters when that unit is
absent. On an inter frame with no enabled reference every block is intra.

20.2 Candidates
---------------

For every enabled reference, in the order LAST, GOLDEN, ALTREF, a block has
the four candidates below, in this order. The vectors are (row, column) in
eighth pels. Every vector that occurs has both components even, because
allow_high_precision_mv is 0 and the motion estimation vectors are in
quarter pels.

============  ================================================================
Mode          Vector
============  ================================================================
NEARESTMV     nearest[R] of the reference MV list of the block for R
NEARMV        near[R] of that list
ZEROMV        (0, 0)
NEWMV         mv_row and mv_col of the candidate table entry of R for the
              block's shape and position (Motion Estimation Unit document,
              section 8)
============  ================================================================

nearest[R] and near[R] are the vectors that the decoder gives a NEARESTMV
and a NEARMV block of that size, position and reference, after its clamp
and precision lowering, and mode_ctx[R] is the decoder's inter mode
context. They are built by the reference MV list (wv_md_mvref) from the
mode information of the neighbours and of the previous frame's MV field.
The decoder's best vector of a block of 8x8 or larger is nearest[R], so a
NEWMV candidate codes ``mvd = v - nearest[R]``.

A candidate is removed when an earlier candidate of the same reference has
the same vector (merging), so a NEWMV equal to NEARESTMV is always removed.
A candidate whose prediction reads a pixel outside the window of section
20.4 is then removed too. What remains is the inter list of the block, with
0 to 12 candidates in the order above.

20.3 Motion compensation
------------------------

The prediction of a block of w x h luma pixels at frame position (X, Y)
with vector v is the decoder's regular 8-tap prediction (interp_filter
EIGHTTAP). For a plane with subsampling s (0 luma, 1 chroma) the block is
``w >> s`` by ``h >> s`` at ``(X >> s, Y >> s)``. With the phase unit
``u = 8 << s`` (in sixteenths of a pixel of the plane, v is in units of
``1 / u`` pixels), the integer part and phase of each component are

* ``ix = (X >> s) + (v.col >> (3 + s))``, ``fx = (v.col << (1 - s)) & 15``,
* ``iy = (Y >> s) + (v.row >> (3 + s))``, ``fy = (v.row << (1 - s)) & 15``,

with arithmetic shifts. Luma phases are therefore 0, 4, 8 and 12, and
chroma phases are even. Every pixel is formed in two passes, horizontal
first, over the rows ``iy - 3`` to ``iy + (h >> s) + 3``:

``H(i, j) = clip((sum over t of F[fx][t] * P(ix + j + t - 3, iy + i) + 64) >> 7)``

``Pred(i, j) = clip((sum over t of F[fy][t] * H(i + t - 3, j) + 64) >> 7)``

for i from 0 to ``(h >> s) - 1`` and j from 0 to ``(w >> s) - 1``, where t
runs from 0 to 7, clip limits to 0 to 255 and P reads the reference plane
with the clamp of the Motion Estimation Unit document, section 3.5 (luma to
ref_width and ref_height, chroma to ``ceil(ref_width / 2)`` and
``ceil(ref_height / 2)``). The decoder skips a pass whose phase is 0, and
phase 0 has the single tap 128, so the two-pass form gives the decoder's
pixels for every phase. The taps F of the regular filter are given in the
following table.

=====  ==============================
Phase  Taps 0 to 7
=====  ==============================
0      0, 0, 0, 128, 0, 0, 0, 0
1      0, 1, -5, 126, 8, -3, 1, 0
2      -1, 3, -10, 122, 18, -6, 2, 0
3      -1, 4, -13, 118, 27, -9, 3, -1
4      -1, 4, -16, 112, 37, -11, 4, -1
5      -1, 5, -18, 105, 48, -14, 4, -1
6      -1, 5, -19, 97, 58, -16, 5, -1
7      -1, 6, -19, 88, 68, -18, 5, -1
8      -1, 6, -19, 78, 78, -19, 6, -1
9      -1, 5, -18, 68, 88, -19, 6, -1
10     -1, 5, -16, 58, 97, -19, 5, -1
11     -1, 4, -14, 48, 105, -18, 5, -1
12     -1, 4, -11, 37, 112, -16, 4, -1
13     -1, 3, -9, 27, 118, -13, 4, -1
14     0, 2, -6, 18, 122, -10, 3, -1
15     0, 1, -3, 8, 126, -5, 1, 0
=====  ==============================

The whole block is predicted, also where it lies past the frame edge. The
prediction of a transform block is the part of its block's prediction that
it covers.

20.4 Window
-----------

Mode decision reads the reference only through the span port, which serves
the strips and slot rows of the SB it holds. The copy of the slots that the
port reads holds exactly the rows of the window, so the rule below is that
of the window. For SB (r, k) and reference
R, with REACH, MARGIN and the luma rows of the Motion Estimation Unit
document, section 3.1, and ``C = ceil(ref_width / 64)``, the window is

* luma columns ``64 * max(0, k - REACH)`` to ``64 * min(C - 1, k + REACH) + 63``,
* luma rows ``64 * r - MARGIN`` to ``64 * r - MARGIN + rows - 1``,
* chroma pairs ``32 * max(0, k - REACH)`` to ``32 * min(C - 1, k + REACH) + 31``,
* chroma rows ``32 * r - MARGIN / 2`` to ``32 * r - MARGIN / 2 + rows / 2 - 1``.

The read region of a plane is the set of pixels that its span reads
(section 20.12) cover: the rows ``iy - 3`` to ``iy + (h >> s) + 3`` and, in
each, the luma columns ``ix - 3`` to ``ix + 68``, or the chroma pairs
``ix - 3`` to ``ix + 32`` (``ix + 48`` for a block 64 pixels wide), whatever
the phases and the block width. A candidate lies inside the window when, in
both planes, the clamped first and last column and the clamped first and
last row of its read region lie inside the window of that plane. The clamp
is that of section 20.3, so a region that lies wholly past a frame edge is
inside whenever the edge pixel is. The spans are counted whole because the
span port requires every byte that the clamp does not replace to lie in the
SB's strips.

20.5 Rates
----------

The cost entries of inter syntax are listed in the following table. They
are read from the cost port, in 1/256 bit, and are 0 on intra frames. B is
``20416 + 64 * c`` for MV component c (0 row, 1 column).

==========================  ====================================
Term                        Entry
==========================  ====================================
intra_inter v at ctx        20544 + ctx * 2 + v
single_ref node 0 bit b     20552 + ref_p1_ctx * 2 + b
single_ref node 1 bit b     20562 + ref_p2_ctx * 2 + b
inter mode m                20352 + mode_ctx * 4 + m
MV joint j                  20384 + j
sign s                      B + s
class k                     B + 2 + k
class0 bit d                B + 13 + d
class0_fp f after d         B + 16 + 4 * d + f
fp f                        B + 24 + f
bit j of value b            B + 32 + 2 * j + b
==========================  ====================================

The rate of an inter candidate with reference R, mode m and vector v is

``Ri = II(1) + REF(R) + MODE(m) + (m is NEWMV ? MVR(v - nearest[R]) : 0)``

where II(v) is the intra_inter term at the block's ctx_ii (section 20.8),
MODE(m) the inter mode term at mode_ctx[R], and REF(R) the node 0 bit
``R != LAST`` at ref_p1_ctx plus, when R is not LAST, the node 1 bit
``R == ALTREF`` at ref_p2_ctx.

MVR(d) is the joint term of ``j = 2 * (d.row != 0) + (d.col != 0)`` plus,
for each nonzero component c of d with value x, in the order row then
column, the terms below. With ``z = |x| - 1``, the class k is 0 for z below
16, and otherwise one less than the bit length of ``z >> 3`` (k from 1 for z
of 16 to 31, up to 9 for the vectors that occur). The offset is
``o = z`` for class 0 and ``o = z - (16 << (k - 1))`` otherwise.

* sign s = 1 when x is negative,
* class k,
* for class 0: class0 bit ``d = o >> 3`` and class0_fp ``f = (o >> 1) & 3``
  after d,
* for class 1 and up: bit j of value ``(o >> (3 + j)) & 1`` for j from 0 to
  k - 1, then fp ``f = (o >> 1) & 3``.

No hp term is charged, because the decoder does not read it. Every term is
16 bits and every sum of terms 24 bits.

On an inter frame every intra candidate and every intra block also carries
II(0). It is added to the block's R of section 4.3 and to Ry of section
20.7, and it does not change the first-tier order of the intra candidates.

20.6 First tier
---------------

The intra candidates are ranked as in section 5. Every candidate of the
inter list is predicted in luma (section 20.3) and its cost is

``C1 = (SAD << 8) + satd_lambda * Ri``

with SAD the sum of absolute differences of its prediction and the source
over the whole block, w x h pixels, where the source bank replicates the
pixels past the frame edge (20 bits), and C1 34 bits. The candidate of
least C1 is the best inter candidate, and a tie goes to the earlier one in
the list order of section 20.2.

20.7 Second tier
----------------

A block with an empty inter list follows section 6, with II(0) in its rate
on inter frames. Otherwise the best intra candidate, which is the luma
winner of section 5 (all positions), and the best inter candidate are each
passed through the transform unit in luma. Each of the two passes starts
from the state at the block's start (section 7.1) and predicts its
transform blocks as the decoder would for that choice, so the inter pass
sees no pixel and no nonzero flag of the intra pass and the reverse. For
kind K the luma cost is

``Jy(K) = ((Ry(K) * rdmult + 128) >> 8) + (Dy(K) << 7)``

with Dy the sum of the luma ``sse`` results (32 bits), and Ry the sum of the
luma rate fields and the mode term of K: ``II(0)`` plus the Y mode terms of
section 4.2 for intra, and Ri for inter (24 bits). The product is 47 bits
and Jy 48 bits. The inter candidate wins when its Jy is strictly less, and
the intra candidate wins a tie.

The winner's luma pass is the block's luma, and the winner then goes
through the transform unit in chroma: an intra winner with the chroma
winner of section 5 (y the luma winner of position 3), an inter winner with
the motion-compensated chroma of its vector. skip, D, R and J then follow
sections 4.3 and 6, with R made up of the winner's mode terms (``II(0)`` and
the Y and UV mode terms for intra, Ri for inter), the skip term and, when
skip is 0, the rate fields of every coded transform block of the winner.

Every transform request of an inter block has is_inter 1 and tx_type
TX_DCT_DCT in all three planes, with the transform sizes of section 3.3 and
the nz_ctx of section 12. The fixed-partition mode (section 10) codes
intra blocks only, on every frame type.

20.8 Contexts
-------------

Beside the contexts of section 12, the unit keeps for every mi column of
the frame an above pair (inter, ref_frame) and for every mi row of the SB a
left pair, reset with the other above and left arrays to not inter. After a
block both arrays over its mi extent take its pair, with ref_frame
REF_INTRA for an intra block. have_a is 1 when the block's mi row is above
0, and have_l when its mi column is past the first mi column of its tile.
Let a and l be the above and left pairs of the block's top-left mi, and
``a.intra`` be 1 for an intra neighbour. The contexts below are the
decoder's for single-reference coding.

ctx_ii of intra_inter:

* have_a and have_l: 3 when both are intra, else 1 when one is intra, else 0,
* only one of them: 2 when that neighbour is intra, else 0,
* neither: 0.

ref_p1_ctx, with ``L(n) = (n.ref_frame == LAST)``:

* both present and inter: ``2 * L(a) + 2 * L(l)``,
* exactly one present and inter (the other missing or intra), call it e:
  ``4 * L(e)``,
* otherwise 2.

ref_p2_ctx, with ``G(n) = (n.ref_frame == GOLDEN)``:

* have_a and have_l, both intra: 2,
* have_a and have_l, one intra and the other n inter: 3 when L(n), else
  ``4 * G(n)``,
* have_a and have_l, both inter: when L(a) and L(l) 3, when L(a) only
  ``4 * G(l)``, when L(l) only ``4 * G(a)``, else ``2 * G(a) + 2 * G(l)``,
* only one present, n: 2 when n is intra or L(n), else ``4 * G(n)``,
* neither: 2.

The item fields above_inter and left_inter are ``have_a and a is inter``
and ``have_l and l is inter``. An inter block sets the above and left
mode contexts of section 12 over its extent to DC_PRED, and its skip,
partition and nonzero contexts as any block does.

20.9 Items and mode information
-------------------------------

The ITEM_BLOCK of an inter block carries the fields in the following table.
An intra block on an inter frame carries ref_frame REF_INTRA, mvd 0,
inter_mode 0, mode_ctx 0, ref_p1_ctx 0, ref_p2_ctx 0 and the above_inter
and left_inter of section 20.8.

=============  ==============================================================
Field          Value
=============  ==============================================================
ref_frame      R of the winner
inter_mode     its mode (IMODE_NEAREST 0 to IMODE_NEW 3)
mode_ctx       mode_ctx[R]
ref_p1_ctx     section 20.8
ref_p2_ctx     section 20.8, written also when R is LAST
above_inter    section 20.8
left_inter     section 20.8
mvd            ``v - nearest[R]`` for NEWMV, else 0
sub_mode       0
above_mode     0
left_mode      0
uv_mode        0
tx_size        largest luma transform of the block (section 3.3)
skip           section 6
=============  ==============================================================

Each 8x8 unit covered by the block holds, in the mode information of
section 13.3, ref_frame R, mv v and skip_inter = skip, and REF_INTRA, mv 0
and skip_inter 0 for an intra block. The mode-information store of the
reference MV list (wv_md_mi) takes ref_frame and mv of every coded block
as it is coded.

20.10 Guard units
-----------------

On an inter frame with n enabled references (n of 1 to 3), a block of 8x8
or larger charges, beside the units of section 9.1,

``Ui = 4 * n * (h + 7) + max(w / 16, 1) * h + 128 + Ly + 2 * k * (c + 7) * max(c / 16, 1)``

with Ly the sum of the latencies of section 9.1 over its coded luma
transform blocks, ``c = min(w, h) / 2`` the side of its chroma transform
blocks and k their number in each chroma component (1 for a square block,
2 otherwise). The first three terms are the first tier: the cycles of the
engine of section 20.12 for four candidates a reference, the copy of the
block's source words, and 128 cycles for the candidate reads, the engine's
pipeline, the last SAD and the ranking. Ly is the latency of the inter luma
pass, and the last term the cycles of the chroma prediction of both
components. The units are charged whatever the merging, the window and the
winner, so U still depends only on the node's position. The units of a
64x64 block are 1,644 on one reference and 2,212 on three (2,240 and 4,512
with the former engine of 16 lanes).

The unit tests md_inter, md_inter_edge and md_inter_ties time the first
tier of every block from its start to its result and fail when it takes
more cycles than the first three terms. The following table gives the
largest share of those units that a block used, as measured by ``make
build/test/NAME.result``. The constant of 128 was set from measurement with
the former engine, where without it about half of the blocks took more
cycles than the filter term, by up to 99, and it was kept for this engine.

=============  ======  ======================
Test           Blocks  Largest share of units
=============  ======  ======================
md_inter       216     0.91
md_inter_edge  215     0.93
md_inter_ties  154     0.91
=============  ======  ======================

20.11 Ports to motion estimation
--------------------------------

The ports of wv_md to wv_me are listed in the following table. They are
used on inter frames only and are quiet on the other frames.

==========================  ===  ==================  ==========================================================
Port                        Dir  Type                Meaning
==========================  ===  ==================  ==========================================================
me_md_cand_valid_i          in   logic               a candidate bank of wv_me is full
me_md_cand_bank_i           in   logic               that bank
md_me_cand_done_o           out  logic               release of the bank, pulse
md_me_cand_en_o             out  logic               entry read enable
md_me_cand_addr_o           out  [10:0]              {bank, reference 0 to 2, index}
me_md_cand_data_i           in   wv_me_cand_t        entry, one cycle after the enable
md_me_win_rd_valid_o        out  logic               span request
me_md_win_rd_ready_i        in   logic               span request taken, high in every cycle after reset
md_me_win_rd_o              out  wv_me_span_req_t    reference, plane, x and y
me_md_win_rd_valid_i        in   logic               span data valid, six cycles after the take
me_md_win_rd_data_i         in   [71:0][7:0]         72 clamped bytes
md_me_win_done_o            out  logic               the SB's windows are released, pulse
md_me_pmv_en_o              out  logic               previous-frame MV read enable
md_me_pmv_addr_o            out  [6:0]               {bank, 8 * mi row in SB + mi column in SB}
me_md_pmv_data_i            in   [63:0]              entry, one cycle after the enable
==========================  ===  ==================  ==========================================================

On an inter frame an SB starts when it holds a source bank, an intra
candidate bank, a motion estimation candidate bank and a free output bank,
and ME banks are taken in ring order like the intra ones. The SB reads
only the bank it holds, and its previous-frame MV entries under the same
bank index. md_me_cand_done_o pulses with md_ie_cand_done_o when the SB
releases its banks, and md_me_win_done_o pulses in the same cycle, once per
SB, after the last span read of the SB has returned. A span request is held
with its fields stable until it is taken.

20.12 Motion compensation engine
--------------------------------

wv_md_mc predicts one block and plane at a time. It issues one span
request for every row of the read region, luma rows ``iy - 3`` to
``iy + h + 3`` and chroma rows ``iy - 3`` to ``iy + h / 2 + 3``, at ``x =
ix - 3`` (chroma ``x = 2 * (ix - 3)``). A chroma row of a 64-wide block
needs 39 pairs, more than the 36 of a span, so it is read and filtered as
two halves of 16 pairs, at pairs ``ix - 3`` and ``ix + 13``. Each span is
filtered in one operation of 64 lanes in the cycle after it lands. A luma
operation filters up to 64 columns of the row. A chroma operation filters
16 columns of U in lanes 0 to 15 and the same columns of V in lanes 16 to
31, whatever the job's planes, and the consumer keeps the component it
asked for. The operation shifts its results into a history of eight
filtered rows, held in two groups of 32 lanes. A luma row shifts both
groups and a chroma half row only its own. From the eighth row of a block
on, the operation also filters the history vertically and puts out one
beat, a whole luma row or a chroma half row (wv_md_mc_beat_t). The filter
stages are given in the following table.

=====  ========================================================
Stage  Work
=====  ========================================================
1      span data registered
2      horizontal products and half sums of taps 0 to 3 and 4 to 7, 64 lanes
3      sum, round and clip, shift into the history
4      vertical products and half sums, 64 lanes
5      sum, round and clip, output beat
=====  ========================================================

The span port takes a request in every cycle and returns it six cycles
later, because mode decision reads its own copy of the slots. The read
bandwidth is therefore one clamped row of 72 bytes a cycle, three slot
words of 64 bytes, and the engine asks for a new row in every cycle while
it has a job, so the filter works in every cycle while jobs follow each
other and no request waits at the port. A w x h block costs ``h + 7``
cycles in luma and ``h / 2 + 7`` in chroma, twice that for a chroma block
64 pixels wide, with both components in the same cycles. The first beat
of a block leaves 11 cycles after the request of its eighth row, 18 cycles
after the first request. The rates that follow from these costs are given
in the following table, for luma.

=======  ==================  ==================
Block    Cycles a candidate  Samples a cycle
=======  ==================  ==================
64x64    71                  57.7
32x32    39                  26.3
16x16    23                  11.1
16x8     15                  8.5
8x8      15                  4.3
=======  ==================  ==================

The following table gives the rate measured by the unit tests
(``make build/test/NAME.result``), as predicted samples over the cycles
from the first job to the last beat, with every job of the test queued
back to back. The jobs are mixed shapes of both planes.

==============  ====  ===========  =======  ==================
Test            Jobs  Span reads   Cycles   Samples a cycle
==============  ====  ===========  =======  ==================
md_mc           488   15,432       15,443   24.01
md_mc_far       388   12,607       12,618   23.81
==============  ====  ===========  =======  ==================

The engine alone was synthesized at the slow corner with the register
constraints of the synthesis document (section 2), which give
register-to-register figures only, by ``make synth
SYNTH_TOPS=wv_md_mc SYNTH_SDC=syn/registers.sdc SYNTH_DIR=build/syn_mc``.
The results are given in the following table. The copy of the window
slots in wv_me, wv_md_inter with its source copy and wv_md_ipath with its
prediction FIFO were not synthesized.

=============================  =================================================
Figure                         Value
=============================  =================================================
Clock of 1,667 ps              met between registers with 161 ps to spare
Estimate with clock tree       219 ps to spare
Cells                          135,315, of them 9,936 registers
Area                           17,572.0 square micrometres, no macros
Worst register path            ``v_tag_q`` to the vertical filter's half sums
=============================  =================================================

The first tier predicts whole blocks and forms the SAD of a beat over up to
64 lanes in one cycle. Its source comes from a copy of the block's luma
source words that wv_md_inter writes at the start of the block's SADs,
``max(w / 16, 1) * h`` words at one a cycle, into four RAMs of 64 words of
128 bits (one for each 16-column word of a source row, wv_ram_1r1w). The
copy yields the source port to the transform block engine, which can still
be reading for the commands of the block before, and the first job waits
for the copy's last word.

The transform passes of the second tier predict each inter transform block
on its own, as a block of the transform's size in its plane (one component
for U and V), when the transform block engine takes its command. The beats
are packed into the 32-sample beats of the transform unit (four rows of an
8x8 or of a 4x4, two rows of a 16x16 or one row of a 32x32, two half rows
for a chroma 32x32) in a FIFO of 32 beats. The beats are stored in a RAM
of 32 words of 256 bits (wv_ram_1r1w), which is read ahead into an output
queue of four beats, and the FIFO's level counts the beats in the RAM, in
its read and in the queue. A transform job leaves its queue
only when the FIFO's level, the beats owed to the jobs already in the
engine and its own beats (1, 2, 8 or 32) fit the 32, so the engine runs
ahead of the transform unit without a hold. The longest wait is that of a
32x32 job, which starts once the transform unit has taken every beat before
it. A FIFO of owners tells, for
every job in the engine, whether its beats belong to the first tier or to
the transform path, because the transform commands of one block can still
be queued when the next block starts its first tier. A per-command FIFO
selects, in command order, whether the transform block engine takes its
prediction beats from the intra predictor or from the prediction FIFO.

The block engine runs the luma passes of a block with an inter candidate
in the order inter, intra, and inter again when inter wins. The first inter
pass feeds neither the working edges nor the output bank, so the intra pass
predicts from the block's start state, and the last pass leaves the
winner's reconstruction, levels and items behind. The coding walk rewinds
the item pointer to the block's first transform block item before the
second inter pass. Every pass writes the nonzero flags over the block's own
columns and rows, so a later pass would find the flags of the pass before
where its context needs the neighbours'. The first pass therefore records
the context sum and the flag of each of its (at most four) luma transform
blocks, and the later passes form their contexts from those sums, less the
first pass's own flags, and their own flags. The intra pass holds its chroma
until the choice is made.

The first tier of an exhaustive SB with four candidates on each of three
references takes about 41,800 filter cycles and 3,100 source copy cycles at
this rate (3,487 filter cycles for one candidate of every block of the SB),
against about 53,000 with the former engine of 16 lanes and 170,000 when
the engine read one row every four cycles of the window port. This is still
far beyond the stage's budget of 8,000, and the search of inter frames
still relies on the guard (section 20.10). The gain is small because the
small blocks dominate the SB, and an 8x8 block still costs 15 cycles. The
architecture plans 128 samples a cycle, a 16x8 block in each cycle with the
8-tap filters in both directions, and it is not built. It needs up to 15
rows of the copy in one cycle, which the copy's single word a slot does not
give, and the span port would be retired in favour of that wider read.

21. Mode information and MV reference list
==========================================

21.1 Mode-info store
--------------------

wv_md_mi holds the mode information that the MV reference list and the
inter contexts read, one entry per 8x8 unit. The entry is given in the
following table.

============  =======  ========================================================
Field         Bits     Meaning
============  =======  ========================================================
ref_frame     31:30    REF_INTRA, REF_LAST, REF_GOLDEN or REF_ALTREF
inter_mode    29:28    IMODE_NEAREST to IMODE_NEW, 0 for an intra block
mv            27:0     the block's vector, row in 27:14, column in 13:0, eighth
                       pels, 0 for an intra block
============  =======  ========================================================

The kind of mode that the mode context needs is intra when ref_frame is
REF_INTRA and the inter mode otherwise. The store is made of four areas.
Positions are given in mi units relative to the SB origin (row, col).

===========  ==================  =============================================
Area         Positions           Source
===========  ==================  =============================================
SB           rows 0 to 7,        block writes of the walk in progress
             cols 0 to 7
above        rows -3 to -1,      line buffer, read at SB start
             cols 0 to 7
corner       rows -3 to -1,      the above area of the SB to the left, latched
             cols -3 to -1       at that SB's end
left         rows 0 to 7,        the SB area of the SB to the left, columns 5
             cols -3 to -1       to 7, latched at that SB's end
===========  ==================  =============================================

The line buffer holds mi rows 8r-3 to 8r-1 for every SB column, three
words of 256 bits (eight entries, column 0 in bits 31:0) per SB column at
word ``3 * sb_col + row``, 192 words for 4096 columns, through the
single-port RAM wrapper. At the end of an SB its rows 5 to 7 are written
to its own column, after the SB read that column at its start. The corner
area is latched at the same moment, so the next SB still sees the row
above that the write replaces. An SB with have_top 0 reads nothing and
sees zero entries above, and an SB with have_left 0 sees zero entries in
the left and corner areas. These zeros are never used, because the list
treats such positions as outside the frame or tile.

A block write stores one entry over the block's extent inside the SB
(at least one unit for blocks smaller than 8x8). Both walks write every
block they evaluate or code, in decode order. The write of a block must
precede the list request of every later block, and the best copy taken
when the block's option becomes the least cost.

The search walk's copies follow wv_md_sctx (section 1.1) with one
difference. For levels 1 to 3 the store keeps a best copy of the node's
square (16, 4 and 1 entries), taken on copy.best_save and written back on
copy.best_load. No start copy is kept and copy.start_save and
copy.start_load are ignored. Every position that a block reads lies above
or to the left of it in decode order, so inside its own node it reads only
units that an earlier block of the same option has written, and an option
never sees what an earlier option of its node left behind. For the same
reason the coding walk needs no load at the SB start. The unit testbench
restores its own reference state at the start of every option, so a read
that broke this rule would show as a mismatch.

An 8x8 node whose sub-8x8 options run in lanes of their own (option lanes
of the search walk) evaluates only NONE on the working state. Only that
block writes the store, and when a sub-8x8 option wins, intra_load_i sets
the node's unit (copy.row, copy.col) to the intra entry. A NONE winner
needs no action.

The ports are listed in the following table.

==================  ===  ======================  ================================================
Port                Dir  Type                    Meaning
==================  ===  ======================  ================================================
clk_i               in   logic                   clock
rst_ni              in   logic                   asynchronous reset, active low
stop_i              in   logic                   fctl_md_stop_i: ends a transfer and drops a held start
sb_start_i          in   logic                   SB start, pulse
sb_col_i            in   [SB_COL_W-1:0]          SB column of that start
have_top_i          in   logic                   an SB row above in the frame
have_left_i         in   logic                   an SB to the left in the tile
sb_end_i            in   logic                   SB end, pulse, after the last write of the coding walk
ready_o             out  logic                   no line buffer transfer pending or running
copy_i              in   wv_md_copy_t            best copies of the search walk
intra_load_i        in   logic                   the 8x8 node at copy_i.row, copy_i.col ends intra
write_i             in   logic                   block write
write_shape_i       in   wv_md_shape_t           the block
write_entry_i       in   wv_md_mi_entry_t        its entry
read_pos_i          in   wv_md_mi_pos_t [9:0]    read positions
read_entry_o        out  wv_md_mi_entry_t [9:0]  entries, in the same cycle
==================  ===  ======================  ================================================

An end pulse writes three words in the three following cycles. A start
pulse reads three words, one a cycle, and ready_o rises in the cycle after
the last data arrives, four cycles after the pulse when no write is
pending. A start that comes while the writes of the previous end run is
held until they finish. No write, copy or list request is allowed while
ready_o is low. A write, best_save or best_load in cycle t changes the
entries seen from cycle t + 1. When a write and a best_save fall in the same
cycle, the copy takes the entries before the write.

21.2 MV reference list
----------------------

wv_md_mvref forms, for one block of 8x8 or larger, the decoder's candidate
list of each of LAST, GOLDEN and ALTREF, and the inter contexts of the
block. Sub-8x8 sizes take the 8x8 positions. The candidate positions are
given in the following table as (column, row) offsets in mi units from the
block's top-left unit, in search order.

=========  =====================================================================
Size       Positions 0 to 7
=========  =====================================================================
64x64      (3,-1) (-1,3) (4,-1) (-1,4) (-1,-1) (0,-1) (-1,0) (6,-1)
64x32      (0,-1) (-1,0) (4,-1) (-1,2) (-1,-1) (0,-3) (-3,0) (2,-1)
32x64      (-1,0) (0,-1) (-1,4) (2,-1) (-1,-1) (-3,0) (0,-3) (-1,2)
32x32      (1,-1) (-1,1) (2,-1) (-1,2) (-1,-1) (0,-3) (-3,0) (-3,-3)
32x16      (0,-1) (-1,0) (2,-1) (-1,-1) (-1,1) (0,-3) (-3,0) (-3,-3)
16x32      (-1,0) (0,-1) (-1,2) (-1,-1) (1,-1) (-3,0) (0,-3) (-3,-3)
16x16      (0,-1) (-1,0) (1,-1) (-1,1) (-1,-1) (0,-3) (-3,0) (-3,-3)
16x8       (0,-1) (-1,0) (1,-1) (-1,-1) (0,-2) (-2,0) (-2,-1) (-1,-2)
8x16       (-1,0) (0,-1) (-1,1) (-1,-1) (-2,0) (0,-2) (-1,-2) (-2,-1)
8x8        (0,-1) (-1,0) (-1,-1) (0,-2) (-2,0) (-1,-2) (-2,-1) (-2,-2)
=========  =====================================================================

A position at frame unit (R, C) is inside when ``R >= 0``, ``R < mi_rows``,
``C >= tile_col_start`` and ``C < mi_cols``. Every position of a block
placed on the SB grid falls into one of the four store areas. The
previous frame's entry at the block's own unit (mi_row, mi_col) is read
through the md_me_pmv port when use_prev_mvs is 1, and counts as intra
otherwise.

For a reference F the candidates are taken in the following order:

1. every inside position, 0 to 7, whose ref_frame is F;
2. the previous frame's entry when its ref_frame is F;
3. every inside position, 0 to 7, whose ref_frame is another reference
   (not intra), with its vector unchanged because every sign bias is 0;
4. the previous frame's entry when its ref_frame is another reference.

The first candidate is list entry 0. List entry 1 is the first later
candidate whose vector differs from entry 0, compared before clamping.
A missing entry is the zero vector. Each entry is then clamped to the
block's borders, in eighth pels, with bw and bh the block's width and
height in mi units (1 below 8x8):

* column from ``-(128 + 64 * mi_col)`` to ``128 + 64 * (mi_cols - mi_col - bw)``
* row from ``-(128 + 64 * mi_row)`` to ``128 + 64 * (mi_rows - mi_row - bh)``

and lowered to quarter-pel precision (allow_high_precision_mv 0): an odd
component moves one step toward zero. NEARESTMV is entry 0, NEARMV is
entry 1, and the best vector (BestMv, the base of the NEWMV difference)
equals NEARESTMV.

The inter mode context counts positions 0 and 1 when inside: intra adds
9, NEWMV 1, ZEROMV 3, and NEARESTMV or NEARMV 0. The sum gives the
context in the following table. The context does not depend on the
reference, so one value serves all three.

=====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==
Sum    0   1   2   3   4   6   9   10  12  18
=====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==
Ctx    2   3   4   1   3   0   5   5   5   6
=====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==

The single_ref contexts read the above unit (mi_row - 1, mi_col), present
when mi_row > 0, and the left unit (mi_row, mi_col - 1), present when
mi_col > tile_col_start. above_inter and left_inter are 1 when that unit is
present and not intra. With A and L the reference of a present inter
neighbour, the contexts are given in the following table.

===================================  ========================  =================================
Neighbours                           ref_p1_ctx (node 0)       ref_p2_ctx (node 1)
===================================  ========================  =================================
none present                         2                         2
one present, intra                   2                         2
one present, inter with A            4 if A is LAST, else 0    2 if A is LAST, 4 if GOLDEN,
                                                               else 0
both present, both intra             2                         2
both present, one intra, other A     4 if A is LAST, else 0    3 if A is LAST, 4 if GOLDEN,
                                                               else 0
both present, both inter             2 * (A is LAST) +         3 if both LAST; if one is LAST,
                                     2 * (L is LAST)           4 if the other is GOLDEN, else
                                                               0; otherwise 2 * (A is GOLDEN)
                                                               + 2 * (L is GOLDEN)
===================================  ========================  =================================

The ports are listed in the following table.

==================  ===  ======================  ================================================
Port                Dir  Type                    Meaning
==================  ===  ======================  ================================================
clk_i               in   logic                   clock
rst_ni              in   logic                   asynchronous reset, active low
stop_i              in   logic                   fctl_md_stop_i: drops every list in flight
mi_rows_i           in   [MI_ROW_W-1:0]          frame height in mi units
mi_cols_i           in   [MI_COL_W-1:0]          frame width in mi units
use_prev_mvs_i      in   logic                   the previous frame's field is used
req_valid_i         in   logic                   list request
req_i               in   wv_md_mvref_req_t       block, tile start, candidate bank and tag
mi_pos_o            out  wv_md_mi_pos_t [9:0]    store read positions
mi_entry_i          in   wv_md_mi_entry_t [9:0]  store entries, same cycle
md_me_pmv_en_o      out  logic                   previous-frame entry read enable
md_me_pmv_addr_o    out  [6:0]                   {bank, 8 * mi row in SB + mi col in SB}
me_md_pmv_data_i    in   [63:0]                  entry, one cycle after the enable
res_valid_o         out  logic                   result
res_o               out  wv_md_mvref_res_t       lists and contexts, with the request's tag
==================  ===  ======================  ================================================

Read positions 0 to 7 are the candidate positions of the table above,
8 is the above unit and 9 the left unit. The request carries mi_row and
mi_col of the block in the frame, bsize, tile_col_start in mi units, the
candidate bank of the SB and a 4-bit tag. The result holds nearest_mv,
near_mv and best_mv for LAST, GOLDEN and ALTREF (index 0 to 2), mode_ctx,
ref_p1_ctx, ref_p2_ctx, above_inter, left_inter and the tag.

The list is a pipeline of five stages and takes a request in every cycle.
A request in cycle t reads the store and sends the previous-frame read in
cycle t + 1, picks entry 0 in cycle t + 2, entry 1 in cycle t + 3, clamps
and lowers in cycle t + 4, and presents its result with res_valid_o in
cycle t + 5. Up to five lists are in flight. A request sees every store
write made in its own cycle or earlier.

21.3 Verification
-----------------

The unit testbench (tb_mvref) drives the store and the list together. For
each SB it emulates both walks: the search walk tries a random subset of
the legal options of every node in random order with random costs and
random mode information, pulses the copies as section 1.1 gives them, and
the coding walk then codes the winners again. Half of the 8x8 nodes are
evaluated as option lanes, with NONE alone writing and intra_load_i
pulsed for a sub-8x8 winner. Every block of 8x8 or larger asks for its
list before its write, at times in the same cycle as the previous block's
write and at times repeated back to back, so that up to five lists are in
flight. The previous frame's field is served from a
two-bank store one cycle after the enable, and the port carries garbage
when it is not enabled.

Every result is compared with the encoder model's reference MV list and
single_ref contexts, called through DPI on the mode information that the
decoder would see. The testbench restores that state at the start of every
option, so a read of a unit left behind by a losing option shows as a
mismatch. above_inter and left_inter are not part of the model's interface
and are formed by the testbench from the same state. The tests are listed
in the following table.

================  ==============================================================
Test              Stimulus
================  ==============================================================
mvref_rand        six random frames up to 512x256, raster and tile order
mvref_small       thirty frames up to 200x200 (partial SBs, one SB row or column)
mvref_tiles       frames 512 to 1032 wide with the most tile columns allowed
mvref_sparse      half the units intra, three vectors in all and large blocks
                  always tried, so that the later positions decide the lists
mvref_noprev      use_prev_mvs 0
mvref_wide        a 4096-wide frame, SB columns up to 63 and up to eight tiles
mvref_stop        a stop with two lists in flight, the end writes running and a
                  start held, then the next frame
mvref_review      the 32x32 block at mi (8,16) whose NEARESTMV on LAST comes
                  from mi row 5, checked to be set up as such on the model
================  ==============================================================

Assertions in wv_md_mi_chk and wv_md_mvref_chk cover the store's
sequencing (no write, copy or end while the line buffer is busy, blocks
inside the SB), the position range of every read, the fixed latency of the
list, the context ranges, and the quarter-pel precision of every vector.
