=====================================
Wompoo-VENC microarchitecture
=====================================

1. Block structure
==================

Wompoo-VENC encodes 8-bit 4:2:0 frames into a VP9 profile 0 stream at up to 4096x2304 and runs on one clock
(600 MHz at the ASAP7 slow corner) with one asynchronous active-low reset, released synchronously by
``wv_rst_sync``. Its ports are described in the interface specification. Inside, work runs at two levels.
Superblocks (SB, 64x64 luma) flow in raster order through a four-stage pipeline, and around the pipeline run
the frame-level steps of the frame controller, with at most two frames in flight.

The units are listed in the following table.

==============================  =================  ============================================================
Unit                            Modules            Role
==============================  =================  ============================================================
Registers and frame control     wv_ctrl            Register file, descriptor queue, shadow, frame sequencing,
                                                   committed state, status FIFO, interrupt
Rate control                    wv_rc              Frame qindex, segment qindex, drop decision
Memory engine                   wv_mem             AXI4 master, DMA clients, source fetch, recon write
Intra estimation                wv_ie              Open-loop SATD of the ten intra modes, candidate table
Intra predictor                 wv_intra_pred      Decoder-exact intra prediction, shared by E and M
Mode decision                   wv_md              Partition walk, mode choice, contexts, line buffers
Transform and reconstruction    wv_tq              Forward transform, quantizer, inverse, recon, SSE
Loop filter                     wv_lf              VP9 deblocking in decoder order
Tokenizer and counts            wv_tok             Symbol records to DRAM, count tables
Probability engine              wv_prob            Context store, default tables, cost tables
Bitstream writer                wv_bsw             Headers, two boolean coders, tile placement
==============================  =================  ============================================================

Shared pieces are the package ``wv_pkg`` (widths, register map, descriptor layout, item and record formats),
the quantizer tables ``wv_quant_pkg``, the RAM wrappers ``wv_ram_sp`` and ``wv_ram_1r1w``, the FIFO
``wv_fifo``, the bank ring ``wv_bank_ctrl`` and the reset synchronizer. Arrays above 4,096 bits sit behind the
RAM wrappers, which map them onto tiles of ASAP7 macros (single-port 256x128, 256x64, 128x64 and 256x32
fake RAMs, and 1R1W 64x64 register files, stacked in rows of 64 words for deeper arrays). Assertions live
in bound checker modules under ``dv/sva``.

2. Frame flow
=============

2.1 Phases
----------

A frame passes an encode phase and a write phase. In the encode phase the frame controller pops the head
descriptor into the encode shadow, resolves the frame type, reference buffers and context fields, asks rate
control for the qindex, has the probability engine load the frame's working context and build its cost
tables, and starts the four pipeline stages. When the last SB has left stage P and every write of the phase
has its B response, the probability engine captures the pending context. In the write phase the bitstream
writer emits the uncompressed header, the compressed header and the tiles, rate control takes the byte
count and may drop the frame, and the frame commits or is discarded in one cycle.

The handshakes between the frame controller and the units are listed below. Each start is a one-cycle pulse
and each done is a one-cycle pulse from the unit.

===========================================  =====================================  ==========================
Step                                         Start                                  Done
===========================================  =====================================  ==========================
Qindex of the frame and its segments         fctl_rc_req                            rc_fctl_ack
Working context and cost tables              fctl_prob_setup                        prob_fctl_setup_done
SB pipeline, all stages                      fctl_pipe_start                        mem, ie, md, lf, tok done
Pending context                              fctl_prob_end                          prob_fctl_end_done
Headers and tiles                            fctl_bsw_start                         bsw_fctl_done with bytes
Drop decision                                fctl_rc_bytes_valid                    rc_fctl_drop_valid
Commit or discard                            fctl_commit, fctl_discard              none
===========================================  =====================================  ==========================

2.2 Two frames in flight
------------------------

Frame N+1 enters its encode phase as soon as frame N has left it, so N+1's pipeline runs while N is written.
N+1 is coded against the committed state with N's pending updates applied: the reference map after N's
refresh, N's saved and reset contexts, and N's last-frame flags. The same rule holds whatever the timing, so
the model reproduces it. If N is dropped or fails, N+1 is stopped and restarted from its kept shadow against
the committed state. N+1 issues its frame-end step only after N has committed or been discarded.

A stop (abort or error) is one pulse to every unit. Each unit drops its frame work synchronously. The memory
engine issues nothing new and waits for its outstanding responses, and the frame controller starts nothing
until the engine reports idle. An abort discards only the oldest frame in flight, which gets an ABORTED
record. The younger frame is restarted from its kept shadow, so a change queued behind an aborted frame
takes effect on the next frame whatever the phase at which the abort arrived.

2.3 Committed state
-------------------

The decoder-visible state, and the encoder state that may change only at commit, are given in the table
below. A dropped, aborted or failed frame leaves every row unchanged.

===================================================  ====================  ===================================
State                                                Held in               Changed at commit by
===================================================  ====================  ===================================
Reference slot map (8 slots to one of ten recon      wv_ctrl               refresh_frame_flags
buffers, with each buffer's width and height)
Four saved probability contexts                      wv_prob               reset rules, then
                                                                           refresh_frame_context
MV field buffer (one of three) and the last frame's  wv_ctrl               the frame's own values
width, height, show, intra-only and keyframe flags
Pending keyframe requests                            wv_ctrl               cleared only for the requests
                                                                           that a committed keyframe served
Rate-control buckets and layer pattern position      wv_rc                 actual bytes
===================================================  ====================  ===================================

Ten recon buffers back the eight reference slots and the two frames in flight. A frame is given a buffer
that neither the committed map, the speculative map nor the other frame in flight holds, so a frame never
waits for a buffer and a discarded frame never touches referenced data.

A keyframe records at its start which pending requests it serves. Those requests are hidden from the next
frame's speculative view, cleared when the keyframe commits and restored when it is discarded. A request is
therefore never lost, and the timing of a push never turns the next frame into a second keyframe.

2.4 Context fields
------------------

The context fields are derived as the decoder's header parser derives them. Keyframe, intra-only and
error-resilient frames code frame_context_idx 0 and use index 0 for load, adaptation and save. A keyframe or
an error-resilient frame resets all four contexts. Error-resilient frames imply refresh_frame_context 0.
reset_frame_context applies to intra-only frames only (2 resets the indexed context, 3 resets all four).
Backward adaptation takes its coefficient update factor from the committed last-frame-was-key flag.

3. Superblock pipeline
======================

3.1 Stages
----------

Four stages run concurrently on consecutive SBs. Each pair of stages is joined by a banked buffer, and a
stage starts an SB when its input bank is full and an output bank is free, so the pipeline is elastic. The
stages and their mean budgets per SB are listed in the following table.

=====  ========  =========================  ========================================  ===================
Stage  SB        Units                      Work                                      Budget (cycles)
=====  ========  =========================  ========================================  ===================
F      k+2       wv_mem                     Source SB, window strips, MV field        6,000 of bus time
E      k+1       wv_ie, wv_me               Intra candidates, motion candidates       8,000
M      k         wv_md, wv_tq               Partition walk, final recon, mode info    8,000, guard 12,000
P      k-1       wv_lf, wv_tok, wv_mem      Deblocking, recon and MV field writes,    6,000
                                            symbols, counts
=====  ========  =========================  ========================================  ===================

3.2 Banked buffers
------------------

Every banked buffer is controlled by ``wv_bank_ctrl``. Banks are filled and released in ring order, so no
bank index travels with the done pulses. Consumer c takes a bank only after consumer c-1 has taken it, and a
bank is free again once its last consumer has released it. The buffers are listed below.

=========================================  =====  ==========  ==========================================
Buffer                                     Banks  Owner       Readers
=========================================  =====  ==========  ==========================================
Source SB (384 words of 16 bytes)          3      wv_mem      wv_ie, then wv_me, then wv_md
Intra candidates                           2      wv_ie       wv_md
Motion candidates and previous MV field    2      wv_me       wv_md (a tie in the top for now)
Items, coefficients, filter info, recon    2      wv_md       wv_tok and wv_lf, independently
=========================================  =====  ==========  ==========================================

A source bank holds luma rows 0 to 63 at word row*4+col/16 and the interleaved chroma rows 0 to 31 from word
256. Pixels past the frame's width or height replicate the last column and row. Every bank read port returns
its data one cycle after the enable.

3.3 Line buffers
----------------

Each line buffer has one writer. Stage M owns the unfiltered bottom pixel row of each plane for intra
prediction, the mode-info rows (mi rows 8r-3 to 8r-1 with modes, references, MVs, transform sizes, skip and
segment, because the MV reference list reaches three mi rows up), and the above entropy and partition
contexts. M writes them at the end of each SB, after latching the above-left corner it still needs, and keeps
the last three mi columns of the SB to its left. M puts every context index the tokenizer needs into its
items, so stage P reads no line buffer of M. Stage P owns the loop filter's eight rows above the current SB
row. Stage E keeps its own source row and column for open-loop estimation. All line buffers are sized for
4096 columns.

3.4 Items and symbol records
----------------------------

Stage M describes each SB as items in decode order: partition items with their context and edge form, block
items with their modes, skip flag, skip context and the above and left modes that condition keyframe mode
coding, and transform-block items with their plane, position, size, type, initial nonzero context and eob.
Quantized levels sit beside the items in raster order. The tokenizer turns them into 32-bit symbol records
(kind, context, value), four to a beat, in each tile column's region of the frame's symbol buffer half. The
writer reads the records back and expands them into boolean-coder bins, taking the probabilities from the
write-phase working context. The record kinds are defined in ``wv_pkg`` and their meaning in the tokenizer's
unit document.

4. Coding decisions
===================

Intra prediction inside stage M uses reconstructed, unfiltered pixels only. The loop filter runs on each SB in
decoder order, so its output lags by one SB to the left and one SB row above, and filtered pixels are written
to the recon buffer once they are final.

In the fixed-partition test mode every block takes the descriptor's size within the decoder's frame-edge
rules. The exact rules for intra estimation, mode decision, transform and quantization, filter level and
tokens are given in the unit documents, so that the transaction-level model matches the RTL bit for bit.

The intra partition search and its budget guard are specified in the Partition and Mode Decision Unit
document (sections 3 to 9). The search walk decides every node of an SB, and a coding walk then codes the
chosen tree. The guard must not depend on how the interleaved search
chains reach the transform unit. It therefore counts work units from a fixed table, and each option of a
node gets what the options before it in a fixed order left, counted in units, never in cycles. The guard's
result then depends on the input alone, not on memory timing. The two-tier inter decision is specified in
section 20 of that document.

Inter blocks are predicted by the motion compensation engine of mode decision, which reads one clamped row
of the reference a cycle from its own copy of the window slots in motion estimation and filters it in 64
lanes (section 20.12 of that document). Beside that copy, the inter path of mode decision holds the luma
source of the current block in four RAMs of 64 words of 128 bits, so that its first tier can form the SAD of
a whole predicted row in one cycle, and a FIFO of 32 prediction beats of 32 samples in front of the
transform unit.

5. Memory engine
================

The engine serves its clients through one AXI4 master with up to 16 reads and 8 writes outstanding, with one
AXI ID per client so that each client's data return in order. It splits requests so that no burst crosses a
4 KB boundary and no burst exceeds 16 beats. A read is issued only when its client's read buffer has room for
the whole burst, so R is never back-pressured, and AW is issued only when the whole burst's data sit in the
write buffer, so a started write always finishes. AXI orders nothing between reads and writes, so the engine
counts outstanding B responses per client, and a reader of data written earlier waits for the writer's idle
flag. A frame's decision and commit wait for every B of the frame. An error response fails the frame the
client belongs to.

6. Timing closure
=================

Every unit is pipelined for 600 MHz at the ASAP7 slow corner, where a 32-bit add takes about 1.1 ns and a
16x16 multiply about 1.5 ns against a 1.667 ns period. Multiplies take a stage of their own, wide sums are
split into adder trees over stages, and RAM reads are registered before use. Synthesis and timing of the
whole design have not been run yet.
