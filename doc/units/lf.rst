=====================================
Loop filter (wv_lf)
=====================================

1 Design
========

The loop filter is the P-stage unit that deblocks each superblock exactly as
the VP9 decoder does and sends every final pixel of the frame to the memory
engine once. Superblocks are filtered in raster order. Inside a superblock
the luma vertical edges are filtered first, then the luma horizontal edges,
then the chroma vertical and the chroma horizontal edges, which gives the
decoder's result because the planes are independent.

Each superblock passes four steps:

1. Load. The eight filtered rows above the superblock come from the line
   buffer, and the unfiltered superblock comes from the M-to-P recon bank.
   Both are copied into a working buffer that also keeps the last 16-byte
   word column of the superblock to the left. The 64 lf info entries are
   read at the same time and turned into edge masks. The bank is released
   when both reads are complete.
2. Filter. A window of 32 positions along the filter direction by 16 lanes
   slides over the working buffer in 16-position steps, and 16 filter lanes
   process one edge of the window at a time. For vertical edges the lanes
   are 16 pixel rows, for horizontal edges they are the 16 bytes of a word
   column. An edge operation takes three cycles from issue to write-back, so
   the edges of one step, which overlap, are issued three cycles apart.
3. Output. Every word that no later superblock can change is sent to the
   memory engine, and the bottom eight rows go to the line buffer instead
   unless the superblock is in the last SB row.
4. The word column on the right is kept for the next superblock by rotating
   the working buffer's column mapping, so no copy is made.

2 Frame filter level
====================

The frame controller fills ``lf_level`` with
``wv_lf_pkg::lf_level_from_qindex(qindex, keyframe)`` unless the descriptor
overrides it. With dc = ``wv_quant_pkg::dc_q(qindex)`` the level is

    level = (dc * 20723 + 1015158 + 131072) >> 18

from which 4 is subtracted on keyframes (not going below 0), and the result
is limited to 63. Integer arithmetic is used throughout.

3 Edges and filters
===================

The edge masks of a superblock are built block by block as the decoder
builds them. A block contributes when its origin lies inside the frame and
its level is nonzero. Its mask covers the block's mi extent clipped to the
frame, its transform size (and for chroma the transform size one smaller
when it would equal the block side), and the skip flag of skipped inter
blocks, including the decoder's rules for 4:2:0 chroma at odd frame sizes.
Filter level 0 for the frame leaves every pixel unchanged. Edges on the top
and left frame boundary are never filtered, and edges outside the mi grid do
not exist.

Two 8-pixel segments of one edge are decided together as the decoder pairs
them. A 16-wide segment forces its partner to 16-wide or to no filter, and
the partner then uses the first segment's level. Each lane applies the
4-, 8- or 16-wide filter with the flat, flat2 and high edge variance
decisions. The limits for sharpness 0 are given below.

==============  ==============================
Limit           Value for level L
==============  ==============================
interior I      max(L, 1)
edge E          2 * (L + 2) + I
hev threshold   L >> 4
==============  ==============================

A line is filtered only when 2 * abs(p0 - q0) + (abs(p1 - q1) >> 1) is at most
E. The sum reaches 637 across a step of 255, so it is formed with ten bits.

The level of each segment is read from the lf info entry at the position
the decoder reads (the top-left 8x8 of a 2x2 group for chroma). The decoder
takes levels from the blocks that wrote its level map, so the two agree
while every block of the frame has the same level, which is always the case
in the coding-tool subset (no loop filter deltas and no segment levels).

4 Buffers and output order
==========================

A pixel of superblock (r, c) becomes final in one of three places. Rows 0 to
55 of luma (0 to 23 of chroma) left of the last word column are final after
the superblock itself. The last word column is final after superblock
(r, c + 1) has filtered its left edge, and the bottom eight rows after
superblock (r + 1, c) has filtered its top edge. The memory words sent for
each superblock are therefore, per plane and in this order:

* rows -8 to -1 of word columns 0 to 3 (the rows above), when r > 0,
* rows 0 to 55 (luma) or 0 to 23 (chroma) of the held word column of
  superblock c - 1 (when c > 0) and of word columns 0 to 2, with column 3 as
  well on the last SB column, each row's words back to back,
* rows 56 to 63 (luma) or 24 to 31 (chroma) in the same columns when r is
  the last SB row. Otherwise these rows are written to the line buffer.

Every 16-byte word of the superblock-aligned frame is sent exactly once.

The buffers are listed below. Each is a RAM wrapper.

==============  ==================  ===============================================
Buffer          Size                Contents
==============  ==================  ===============================================
Working buffer  1024 x 128 (1r1w)   Luma rows -8..63 and chroma rows -8..31, five
                                    word columns
Line buffer     4096 x 128 (sp)     Eight luma and eight chroma rows, 64 SB columns
Window          32 x 16 bytes       Flops, one filter step
==============  ==================  ===============================================

5 Ports
=======

The unit's ports are given below. Read ports of the M-to-P bank have one
cycle of latency.

============================  =====  ===========================================
Port                          Dir    Meaning
============================  =====  ===========================================
``fctl_lf_pipe_start_i``      in     Frame start pulse
``fctl_lf_enc_cfg_i``         in     Encode shadow (geometry, ``lf_level``,
                                     MV field pool and ``mvf_wr_buf``)
``fctl_lf_stop_i``            in     Drops the frame
``lf_fctl_done_o``            out    Pulse after the frame's last word and last
                                     MV field command and beat left
``md_lf_bank_valid_i``        in     A full bank is offered
``md_lf_bank_i``              in     Its index
``lf_md_bank_done_o``         out    Pulse releasing the bank
``lf_md_mi_en_o``, addr       out    lf info read, {bank, entry}
``md_lf_mi_data_i``           in     ``wv_lf_mi_t``
``lf_md_rec_en_o``, addr      out    Recon read, {bank, word}
``md_lf_rec_data_i``          in     128-bit recon word
``lf_mem_rec_valid_o``        out    Word valid
``mem_lf_rec_ready_i``        in     Word accepted
``lf_mem_rec_o``              out    ``wv_rec_word_t``
``mvf_mem_wr_cmd_*``          both   MV field write command (write client 1)
``mvf_mem_wr_valid_o``, data  out    MV field beat (``wv_dma_wdata_t``)
``mem_mvf_wr_ready_i``        in     Beat accepted
============================  =====  ===========================================

``fctl_lf_stop_i`` returns the unit to idle in the next cycle. Queued words
are dropped and no read or release follows.

6 MV field writer
=================

The MV field writer (wv_lf_mvf) writes the frame's MV field to buffer
mvf_wr_buf of the MV field pool, in the layout of Motion Estimation Unit,
section 4.3, through the memory engine's write client 1. It takes the
reference frame and vector of each mode-info entry as the filter reads it,
64 entries per SB in raster order, so every SB writes all 64 entries of
its place in the field, on every frame. Units outside the frame are
written as zero, which is an intra entry with no vector. Mode decision
gives every block of a keyframe or an intra-only frame an intra entry, so
those frames write intra entries only.

Two entries make a beat, and each mi row 8r + j of SB (r, k) is one
command of four beats from the entry of mi (8r + j, 8k). Commands and
beats wait in queues of four and eight entries. The filter reads the next mode-info entry only while both
queues have room for two more pushes, because a read returns its entry one
cycle later, and not before the buffer base has been formed in the two
cycles after the pipeline start. The memory engine counts the B responses of client 1 with the
frame's recon writes, so the frame controller ends the frame's encode
phase, and a later frame reads the field, only once every entry has its
response. ``lf_fctl_done_o`` waits until the writer's queues are empty.

7 Verification
==============

``make test`` runs two testbenches, each in the simulator and in Verilator
(``make test-verilator``). Expected values come from a C++ implementation of
the decoder's filter in ``dv/units/lf/lf_ref.cc``, which builds masks per
block and filters each superblock with the decoder's segment pairing.

==============  ==============================================================
Test            Checks
==============  ==============================================================
``lf_line``     Three lines with steps of 217 to 255 across the edge, then
                20,000 single lines of 4-, 8- and 16-wide filters at random
                levels, against the reference line filter. Pixel steps are
                drawn around the limits, or the sides are flat across a step
                of about 130 to 255. Every filter path must occur, and some
                random lines must have an edge sum above 511 whose remainder
                modulo 512 is within E.
``lf_frames``   Frames of 64x64, 128x128, 72x40, 40x24 and 24x136 with random
                partitions, transform sizes, skip flags and levels (one level
                a frame, 0 included), mostly flat 4x4 areas with small steps
                and some noisy ones, and memory back-pressure. Two more
                frames (128x128 at level 23, 136x72 at level 63) have 8x8
                blocks with 8x8 transforms over flat bars, so steps of up to
                253 lie on SB edges and 4x4 chroma edges. Every word is
                compared, and duplicates or missing words fail. A frame with
                a nonzero level must change pixels. A stop in mid-frame must
                end all traffic, and the next frame must pass.
==============  ==============================================================

In ``lf_frames`` the mode info also carries random references and
vectors, and a model of write client 1, ready 70% of the cycles and 10%
in six of the frames, keeps every entry the writer sends. After each frame
every entry of the buffer's grid must have been written once, with the
entry of its unit or zero outside the frame, and no write may leave the
frame's own buffer. The stop case must end the writer's traffic too.

The ``lf_frames`` log prints cycles per superblock. With the memory engine
ready 60% of the cycles it reports about 3,800, and about 4,700 at 25%,
against the P-stage budget of 6,000.

8 Known limits
==============

* The unit meets 600 MHz between registers in ``make synth`` with 76 ps to
  spare (synthesis document). Each lane forms the narrow filter value in its
  first stage, beside the filter decisions, and the wide and flat sums as
  balanced trees in its second, so an edge operation still takes three
  cycles.
* Frames whose blocks have different levels are not tested, because the
  subset never produces them (section 3).
