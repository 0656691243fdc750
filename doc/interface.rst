=====================================
Wompoo-VENC External Interface
=====================================

Wompoo-VENC encodes 8-bit 4:2:0 frames held in DRAM as NV12 into a VP9
profile 0 bitstream. Software builds a frame descriptor in staging registers
and pushes it into an eight-entry command queue. The block takes one
descriptor per frame, reads the source frame through its AXI4 master, writes
the reconstructed frame, the MV field and the coded frame back to DRAM, and
ends every frame with one record in a status FIFO. An interrupt line signals
records, errors and queue overflow.

1 Ports
=======

The block has one clock and one reset. Its ports are listed in the following
table. Directions are seen from the block.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Function
   * - clk_i
     - in
     - 1
     - Clock, 600 MHz target
   * - rst_ni
     - in
     - 1
     - Reset, active low, asserted asynchronously, released synchronously
   * - m_axi_aw*
     - out/in
     -
     - AXI4 write address: awid[3:0], awaddr[39:0], awlen[7:0], awsize[2:0],
       awburst[1:0], awlock, awcache[3:0], awprot[2:0], awvalid, awready
   * - m_axi_w*
     - out/in
     -
     - AXI4 write data: wdata[127:0], wstrb[15:0], wlast, wvalid, wready
   * - m_axi_b*
     - in/out
     -
     - AXI4 write response: bid[3:0], bresp[1:0], bvalid, bready
   * - m_axi_ar*
     - out/in
     -
     - AXI4 read address: arid[3:0], araddr[39:0], arlen[7:0], arsize[2:0],
       arburst[1:0], arlock, arcache[3:0], arprot[2:0], arvalid, arready
   * - m_axi_r*
     - in/out
     -
     - AXI4 read data: rid[3:0], rdata[127:0], rresp[1:0], rlast, rvalid,
       rready
   * - s_axil_aw*
     - in/out
     -
     - AXI4-Lite write address: awaddr[11:0], awprot[2:0], awvalid, awready
   * - s_axil_w*
     - in/out
     -
     - AXI4-Lite write data: wdata[31:0], wstrb[3:0], wvalid, wready
   * - s_axil_b*
     - out/in
     -
     - AXI4-Lite write response: bresp[1:0], bvalid, bready
   * - s_axil_ar*
     - in/out
     -
     - AXI4-Lite read address: araddr[11:0], arprot[2:0], arvalid, arready
   * - s_axil_r*
     - out/in
     -
     - AXI4-Lite read data: rdata[31:0], rresp[1:0], rvalid, rready
   * - irq_o
     - out
     - 1
     - Interrupt, active high level

The build parameters are given below. A reduced build keeps every port.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Parameter
     - Default
     - Effect when 0
   * - TLAYER_EN
     - 1
     - The layer words of the descriptor (LAYER_CTRL, PATTERN0 to PATTERN7,
       LAYER_KBPS0 to LAYER_KBPS2) read as zero and are ignored. Every frame
       is layer 0, takes its references from REF_CTRL and is never forced
       error-resilient.
   * - ROI_EN
     - 1
     - The ROI words (ROI_CTRL, ROI0 to ROI6) read as zero and are ignored.
       Segmentation is never enabled.

2 AXI4 master
=============

2.1 Transaction rules
---------------------

Every transaction of the master keeps to the following rules.

* At most 16 read and 8 write transactions are outstanding.
* Bursts are INCR, at most 16 beats long, and never cross a 4 KB boundary.
* Every beat is a 16-byte beat (AxSIZE 4) at a 16-byte aligned address, with
  WSTRB all ones except on the last beat of a staged tile or a coded frame,
  which enables only the bytes it holds.
* AxLOCK is 0, AxCACHE is 0011 and AxPROT is 000.
* A read burst is issued only when the block can take all of its data.
  RREADY and BREADY are high at all times except while rst_ni is low and for
  the first three cycles after its release.
* AWVALID is raised only when every beat of the burst is buffered, so a
  started write burst never stalls on the block's side. WVALID is high from
  the cycle after the AW handshake until WLAST. While AWREADY is low, the
  beats of the waiting burst, up to 16, can be sent ahead of its AW
  handshake, but no beat of a later burst.

Transactions with the same ID complete in issue order as AXI4 requires. The
block orders nothing between reads and writes itself. Data written earlier in
a frame is read back only after its write response has arrived.

2.2 ID map
----------

Each DMA client has its own AXI ID. The read IDs are as follows.

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - ARID
     - Client
     - Data
   * - 0
     - Source
     - NV12 source frame
   * - 1
     - Window LAST
     - Reference pixels for the LAST search window (inter frames)
   * - 2
     - Window GOLDEN
     - Reference pixels for the GOLDEN search window (inter frames)
   * - 3
     - Window ALTREF
     - Reference pixels for the ALTREF search window (inter frames)
   * - 4
     - MV field
     - Previous frame's MV field (inter frames)
   * - 5
     - Symbol
     - Symbol stream of the frame in its write phase
   * - 6
     - Staging
     - Coded tiles of the frame in its write phase

The write IDs are as follows.

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - AWID
     - Client
     - Data
   * - 0
     - Recon
     - Reconstructed, loop-filtered frame
   * - 1
     - MV field
     - MV field of the frame
   * - 2
     - Symbol
     - Symbol stream of the frame in its encode phase
   * - 3
     - Staging
     - Coded tiles of the frame in its write phase
   * - 4
     - Bitstream
     - Coded frame to the output buffer

Read IDs 0 to 4 and write IDs 0 to 2 belong to the frame in its encode
phase. Read IDs 5 and 6 and write IDs 3 and 4 belong to the frame in its
write phase. An error response is charged to the frame its ID belongs to
(section 8).

3 Operation
===========

3.1 Frame flow
--------------

A frame passes two phases. In the encode phase the block takes the head
descriptor from the queue, latches it with the global registers into a
shadow copy, resolves the frame type and references, sets the quantizer,
runs every superblock through the pipeline and ends with the frame's pending
probability context. In the write phase it writes the headers and tiles to
the output buffer, rate control decides whether the frame is kept, and the
frame either commits or is discarded in one cycle. Every frame that was taken
from the queue ends with exactly one status record, in the order the frames
were taken.

Two frames can be in flight, one in each phase. Frame N+1 starts its encode
phase when frame N has entered its write phase. It is coded on the state that
N leaves if N commits, called the speculative view (section 3.3). When N ends
without commit, N+1 is stopped and restarted from its kept shadow against the
committed state, so the stream stays decodable whatever N's outcome. A
restarted frame keeps its descriptor and global-register shadow. It is not
taken from the queue again.

A frame starts in the cycle its descriptor leaves the queue. Its frame
type, references and buffers are resolved 15 cycles later (the resolve
cycle) from the state of that cycle. A frame starts only while all of the
following hold: the queue is not empty,
the queue is not halted, no stop is in progress, the encode phase is free, and
the status FIFO level plus the number of frames in flight is below 16. The
last condition keeps room for every record, so no record is ever lost.

3.2 Frame type and context fields
---------------------------------

The frame type is resolved when the frame starts, against the speculative
view. The frame is a keyframe when any of the following is true: no frame has
committed since reset, its width or height differs from the last frame's, a
keyframe request is pending in the view, or the descriptor's kf_req bit is
set. Otherwise the frame is intra-only when the descriptor's intra_only bit
is set, and inter when it is not. The context and refresh fields that the
frame codes are derived as the decoder derives them, as the following table
gives.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Field
     - Keyframe
     - Intra-only
     - Inter
   * - show_frame
     - 1
     - 0 (coded hidden)
     - 1
   * - refresh_frame_flags
     - 0xFF
     - descriptor
     - descriptor
   * - frame_context_idx
     - 0
     - 0
     - descriptor, 0 when error-resilient
   * - reset_frame_context
     - 0 (all four contexts reset)
     - descriptor, 0 when error-resilient
     - 0
   * - refresh_frame_context
     - descriptor, 0 when error-resilient
     - descriptor, 0 when error-resilient
     - descriptor, 0 when error-resilient
   * - frame_parallel_decoding_mode
     - descriptor, 1 when error-resilient
     - descriptor, 1 when error-resilient
     - descriptor, 1 when error-resilient

A frame is error-resilient when its descriptor's error_res bit is set, and
also when it is an inter or intra-only frame whose layer is below the layer
of the last frame in the speculative view (section 3.8). The table applies
to either case. An error-resilient frame resets all four saved contexts. Backward adaptation
takes its coefficient update factor from the committed flag that tells
whether the last committed frame was a keyframe.

3.3 Committed state
-------------------

The state below changes only in the cycle a frame commits. A frame that is
aborted or fails leaves all of it unchanged. A dropped frame changes only
the layer pattern phase and the rate-control state, as the table says.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - State
     - Update at commit
   * - Reference map: eight slots, each a recon buffer index with that
       buffer's width and height
     - Slots set in the frame's refresh_frame_flags take the frame's recon
       buffer and size
   * - Last frame's MV field buffer
     - The frame's MV field buffer
   * - Last frame's width, height, show_frame, intra-only and keyframe flags
     - The frame's own
   * - Pending keyframe requests
     - The requests the frame served are cleared (section 3.4)
   * - Symbol buffer half for the next frame
     - Toggled
   * - Four saved probability contexts
     - Reset rules, then refresh_frame_context
   * - Layer pattern phase
     - The frame's next phase (section 3.8), at commit and at a drop
   * - Last frame's layer
     - The frame's layer
   * - Rate-control state
     - Actual bytes of the frame, at commit and at a drop (section 3.6)

The speculative view seen by frame N+1 is the committed state with N's
updates applied, except that the keyframe requests N serves are hidden.
When no frame is in its write phase the view equals the committed state.

3.4 Keyframe requests
---------------------

A keyframe request is made by writing CMD.KF_REQ or by a descriptor with
kf_req set. A request written by register stays pending until a keyframe that
served it commits. A keyframe serves every request pending in its view when
it starts, and its descriptor's own kf_req. The requests it serves are hidden
from the next frame's view, so a frame started while the keyframe is being
written is not made a second keyframe. They are cleared when the keyframe
commits and return to pending when it ends in any other way, so the next
frame started or restarted is a keyframe. A descriptor with kf_req set that
ends with CONFIG_ERROR was resolved as a keyframe, so its own request also
becomes pending. A request is never lost.

3.5 Buffer allocation
---------------------

The recon pool holds ten buffers, eight for the reference slots and two for
the frames in flight. At start a frame takes the lowest-numbered buffer that
is held by no committed slot, no slot of the speculative view and no frame in
flight. At most nine buffers are held at that time, so allocation never
stalls. Every frame, including a non-reference frame, writes a recon buffer.

The MV field pool holds three buffers. A frame writes the lowest-numbered
buffer that is neither the committed last MV field nor the MV field of the
frame in its write phase, and reads the view's last MV field. The symbol
buffer has two halves. A frame uses the half after the one of the frame in
its write phase, or the committed next half when none is in flight.

3.6 Rate control
----------------

Rate control is asked for the frame's qindex and loop filter level before
the pipeline starts, and decides after the frame is written whether it is
kept. In constant-QP mode (QP_CTRL.rc_mode 0) the frame qindex is
base_qindex and no frame is dropped. In CBR (rc_mode 1) and capped VBR
(rc_mode 2) each temporal layer has a leaky bucket. A frame's bits fill the
bucket of its own layer and of every layer above it, and every bucket drains
by its rate times FRAME_DUR once per frame time, whether the frame is kept
or dropped. CBR drains at the target rate, and capped VBR drains at the peak
rate while the qindex follows a second level that drains at the target rate.
The bucket size and initial level are BUF_CTRL's times the drain rate. The
qindex, the drop decision and the loop filter level are defined exactly in
the rate control unit's document (Rate Control Unit, sections 1 to 6). The
rules that software sees are as follows.

* The qindex of a frame comes from the actual bytes of the frames that ended
  before the previous frame and the estimate of the previous frame, whatever
  the timing of the two frames in flight. It lies within min_qindex and
  max_qindex.
* A frame whose bits would overflow one of its buckets is dropped after
  writing and ends with DROPPED and its byte count. It drains every bucket
  by one frame time and advances the layer pattern. The next frame of its
  layer and size is coded at least 16 qindex steps higher, up to
  max_qindex. A frame in flight behind it is restarted.
* A keyframe that would overflow is dropped in the same way, and its
  keyframe request stays pending, so the next frame is a keyframe at the
  higher qindex. A keyframe coded at max_qindex is never dropped.
* Segment 0 takes the frame qindex, and segment s (1 to roi_count) takes it
  plus ROI s-1's qindex_delta, limited to 0 to 255.
* The loop filter level is LF_CTRL.level when LF_CTRL.level_override is set.
  Otherwise it is the loop filter's selection function of the frame qindex
  and frame type, which the bucket modes raise or lower by one according to
  the coded bytes per superblock of the layer's last settled frame.
* A change of the rate settings takes effect on the first frame whose
  descriptor carries it, and its record shows the new qindex. A change of
  rc_mode, BUF_CTRL or layers_m1 restarts every bucket from its initial
  level and the rate model from base_qindex. A change of rates, frame
  duration or pattern keeps the levels, clamped to the new bucket sizes.

3.7 Region of interest
----------------------

With ROI_CTRL.enable set and roi_count above zero, the frame enables
segmentation with explicit coding (update_map 1, temporal_update 0,
update_data 1, absolute ALT_Q data). An 8x8 block takes the segment of the
highest-numbered rectangle that contains it (rectangle r is segment r+1), and
segment 0 when none does.

3.8 Temporal layers
-------------------

The layer pattern is active when TLAYER_EN is 1 and LAYER_CTRL's layers_m1
or period_m1 is not zero. A frame's phase p is taken against the
speculative view, whose phase is the committed phase, or the next phase of
the frame in its write phase while there is one. The phase, layer and
references of a frame are resolved as follows.

* A keyframe is coded at phase 0 as layer 0, so it restarts the pattern.
  It refreshes every slot.
* Otherwise p is 0 when LAYER_CTRL.restart is set or the view's phase is
  above period_m1, and the view's phase in any other case. The frame's layer
  is PATTERN[p].layer, and an inter or intra-only frame takes its
  ref_enable, slots and refresh_frame_flags from PATTERN[p] instead of
  REF_CTRL.
* The next phase is p + 1, or 0 when p equals period_m1. It becomes the
  committed phase when the frame commits or is dropped. An aborted or failed
  frame leaves the phase, so the frame after it takes the same phase.
* An inter or intra-only frame whose layer is below the layer of the last
  frame in the view is coded error-resilient (section 3.2), so a receiver
  that drops the higher layers can decode it.

With the pattern inactive every frame is layer 0 at phase 0 and takes its
references from REF_CTRL. The layer is reported in the status record.

4 Registers
===========

4.1 Access rules
----------------

The register port takes 32-bit accesses at word addresses. A write is
accepted when AWVALID and WVALID are both high and no write response is
pending. Its response follows one cycle later. A read is accepted when no
read response is pending, and its data follows one cycle later. Writes apply
WSTRB per byte. After a PUSH the descriptor is copied into the queue
over 12 cycles, and a write that arrives meanwhile waits for its handshake.
Reads do not wait. Every response is OKAY. Reads of unmapped addresses return 0
and writes to unmapped or read-only addresses are ignored. A CMD write acts in
the cycle after its write handshake, except ABORT, which acts in the second
cycle after it. An IRQ_STATUS write clears its bits in the handshake cycle.
These are the cycles that the collision rules of section 10 refer to. AWPROT
and ARPROT are ignored.

4.2 Register map
----------------

The registers are listed below. Reset values are zero unless given.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Name
     - Access
     - Function
   * - 0x000
     - ID
     - RO
     - 0x57560009
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
   * - 0x008
     - CMD
     - WO
     - Commands, each bit acts when written as 1 (section 4.3). Reads 0.
   * - 0x00C
     - STATUS
     - RO
     - Queue and frame state (section 4.4)
   * - 0x010
     - IRQ_STATUS
     - W1C
     - Sticky interrupt causes (section 4.5)
   * - 0x014
     - IRQ_ENABLE
     - RW
     - Enables for IRQ_STATUS bits 3:0
   * - 0x020 to 0x030
     - STAT_WORD0 to STAT_WORD4
     - RO
     - Head status record (section 6). Reading has no side effect. All zero
       while the status FIFO is empty.
   * - 0x040
     - RECON_BASE_LO
     - RW
     - Recon pool base, address bits 31:0
   * - 0x044
     - RECON_BASE_HI
     - RW
     - Bits 7:0 hold address bits 39:32, bits 31:8 read 0
   * - 0x048
     - RECON_BUF_SIZE
     - RW
     - Bytes from one recon buffer to the next
   * - 0x04C
     - MVF_BASE_LO
     - RW
     - MV field pool base, bits 31:0
   * - 0x050
     - MVF_BASE_HI
     - RW
     - Bits 7:0 hold address bits 39:32, bits 31:8 read 0
   * - 0x054
     - MVF_BUF_SIZE
     - RW
     - Bytes from one MV field buffer to the next
   * - 0x058
     - SYM_BASE_LO
     - RW
     - Symbol buffer base, bits 31:0
   * - 0x05C
     - SYM_BASE_HI
     - RW
     - Bits 7:0 hold address bits 39:32, bits 31:8 read 0
   * - 0x060
     - SYM_HALF_SIZE
     - RW
     - Bytes in each symbol buffer half
   * - 0x064
     - STG_BASE_LO
     - RW
     - Tile staging base, bits 31:0
   * - 0x068
     - STG_BASE_HI
     - RW
     - Bits 7:0 hold address bits 39:32, bits 31:8 read 0
   * - 0x06C
     - STG_SIZE
     - RW
     - Tile staging size in bytes
   * - 0x100 to 0x1BC
     - DESC0 to DESC47
     - RW
     - Descriptor staging words (section 5)

The global registers from 0x040 to 0x06C are latched with the descriptor
when a frame starts. They can be changed at any time and take effect from the
next frame that starts.

4.3 CMD
-------

The command bits are given below. Bits written as 0 have no effect. When one
write sets several bits, FLUSH acts before PUSH, so the pushed descriptor
stays in the queue.

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - Bit
     - Name
     - Action
   * - 0
     - PUSH
     - Copy the staging words to the tail of the queue. Refused when the queue
       is full, which sets IRQ_STATUS.QUEUE_OVF.
   * - 1
     - FLUSH
     - Discard every descriptor in the queue. Frames in flight go on.
   * - 2
     - ABORT
     - Discard the oldest frame in flight (section 8.2)
   * - 3
     - KF_REQ
     - Request a keyframe (section 3.4)
   * - 4
     - ERR_CLEAR
     - Leave the halted state (section 8.3)
   * - 5
     - STAT_POP
     - Remove the head status record. No effect when the FIFO is empty.

4.4 STATUS
----------

The STATUS fields are given below. Bits not listed read 0.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Bits
     - Name
     - Meaning
   * - 3:0
     - QUEUE_LEVEL
     - Descriptors in the queue, 0 to 8
   * - 4
     - QUEUE_FULL
     - The queue holds eight descriptors
   * - 5
     - HALTED
     - The queue is halted after a bus error
   * - 6
     - ENC_BUSY
     - A frame is in its encode phase
   * - 7
     - WR_BUSY
     - A frame is in its write phase
   * - 12:8
     - STAT_LEVEL
     - Records in the status FIFO, 0 to 16
   * - 13
     - STOPPING
     - A stop is in progress and the block waits for its AXI transactions
   * - 14
     - KF_PENDING
     - A keyframe request has not yet been served by a committed keyframe.
       A descriptor's kf_req sets it from the cycle after its frame's resolve
       cycle.

The block is idle when ENC_BUSY, WR_BUSY and STOPPING are all 0.

4.5 IRQ_STATUS and interrupt
----------------------------

The interrupt causes are sticky bits, set by the events below and cleared by
writing 1. irq_o is high while any bit is set in both IRQ_STATUS and
IRQ_ENABLE, one cycle after the bit changes.

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - Bit
     - Name
     - Set when
   * - 0
     - FRAME_DONE
     - A status record is pushed, whatever its outcome
   * - 1
     - FRAME_ERR
     - A record with outcome CONFIG_ERROR, BUS_ERROR or OVERFLOW is pushed
   * - 2
     - QUEUE_OVF
     - A PUSH is refused because the queue is full
   * - 3
     - HALTED
     - The queue halts after a bus error

5 Frame descriptor
==================

5.1 Word list
-------------

A descriptor is 48 words, written at 0x100 + 4 x word. The words are listed
below. Reserved bits and words are stored and read back but must be written
as 0.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Word
     - Name
     - Content
   * - 0
     - FRAME_CTRL
     - Tag and frame controls (section 5.2)
   * - 1
     - FRAME_SIZE
     - width in bits 12:0, height in bits 28:16
   * - 2
     - REF_CTRL
     - References and refresh (section 5.3)
   * - 3, 4
     - SRC_Y_LO, SRC_Y_HI
     - Source luma base, bits 31:0 and (bits 7:0 of word 4) 39:32
   * - 5, 6
     - SRC_UV_LO, SRC_UV_HI
     - Source chroma base, likewise
   * - 7
     - SRC_STRIDE
     - Bits 15:0, bytes per row of both source planes
   * - 8, 9
     - OUT_LO, OUT_HI
     - Output buffer base, likewise
   * - 10
     - OUT_SIZE
     - Output buffer size in bytes
   * - 11
     - QP_CTRL
     - Quantizer and rate-control mode (section 5.4)
   * - 12
     - LF_CTRL
     - level in bits 5:0, level_override in bit 6
   * - 13
     - TARGET_KBPS
     - Target bitrate in kbit/s (CBR and VBR)
   * - 14
     - MAX_KBPS
     - Peak bitrate in kbit/s (VBR)
   * - 15
     - BUF_CTRL
     - Bucket size in ms in bits 15:0, initial fill in ms in bits 31:16
   * - 16
     - FRAME_DUR
     - Frame duration in microseconds
   * - 17
     - LAYER_CTRL
     - layers_m1 in bits 1:0 (0 to 2), period_m1 in bits 4:2 (0 to 7),
       restart in bit 5
   * - 18 to 25
     - PATTERN0 to PATTERN7
     - One word a pattern phase (section 5.5)
   * - 26 to 28
     - LAYER_KBPS0 to LAYER_KBPS2
     - Target bitrate of each layer in kbit/s
   * - 29
     - ROI_CTRL
     - count in bits 2:0 (0 to 7), enable in bit 3
   * - 30 to 43
     - ROI0 to ROI6
     - Two words a rectangle (section 5.6)
   * - 44
     - SEARCH_CTRL
     - Partition search controls (section 5.7)
   * - 45 to 47
     - Reserved
     -

5.2 FRAME_CTRL
--------------

The FRAME_CTRL fields are given below.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Bits
     - Field
     - Meaning and legal values
   * - 15:0
     - tag
     - Copied into the frame's status record
   * - 16
     - kf_req
     - Code this frame as a keyframe
   * - 17
     - intra_only
     - Code a hidden intra-only frame unless the frame resolves to a keyframe
   * - 18
     - error_res
     - error_resilient_mode
   * - 19
     - refresh_ctx
     - refresh_frame_context (section 3.2)
   * - 20
     - frame_parallel
     - frame_parallel_decoding_mode
   * - 22:21
     - frame_ctx_idx
     - frame_context_idx for inter frames
   * - 24:23
     - reset_ctx
     - reset_frame_context for intra-only frames, 0 to 3
   * - 27:25
     - tile_cols_log2
     - 0 to 3, within the VP9 limits for the width (section 8.1)
   * - 30:28
     - fixed_part
     - 0 partition search, 1 to 5 every block 64x64, 32x32, 16x16, 8x8 or
       4x4 where the frame edge and the ROI segments allow it (test mode). A
       block never spans two segments. 6 and 7 are illegal.

5.3 REF_CTRL
------------

REF_CTRL is used by inter and intra-only frames, as the following table
gives.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - last_slot
     - Reference slot used as LAST
   * - 5:3
     - golden_slot
     - Reference slot used as GOLDEN
   * - 8:6
     - altref_slot
     - Reference slot used as ALTREF
   * - 11:9
     - ref_enable
     - Bit 0 LAST, 1 GOLDEN, 2 ALTREF. An inter frame needs at least one.
   * - 19:12
     - refresh_flags
     - refresh_frame_flags of inter and intra-only frames

5.4 QP_CTRL
-----------

QP_CTRL holds base_qindex in bits 7:0, min_qindex in bits 15:8, max_qindex
in bits 23:16 and rc_mode in bits 25:24 (0 constant QP, 1 CBR, 2 capped VBR,
3 illegal). Constant QP uses base_qindex only. The bucket modes keep the
frame qindex within min_qindex to max_qindex. A frame qindex of 0 would code
a lossless frame, which the block does not support, so base_qindex must not
be 0, and in the bucket modes min_qindex must not be 0 either (section 8.4).

5.5 PATTERN words
-----------------

Each pattern phase gives the layer and references of the frames coded in
that phase, as the following table gives. The pattern repeats every
period_m1 + 1 frames.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - layer
     - Temporal layer, 0 to layers_m1
   * - 4:2
     - ref_enable
     - As REF_CTRL
   * - 7:5
     - last_slot
     - As REF_CTRL
   * - 10:8
     - golden_slot
     - As REF_CTRL
   * - 13:11
     - altref_slot
     - As REF_CTRL
   * - 21:14
     - refresh_flags
     - As REF_CTRL

The phase sequencing is given in section 3.8.

5.6 ROI rectangles
------------------

Rectangle r takes words 30 + 2r and 31 + 2r, in 8x8 block units with an
exclusive end, as given below.

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Meaning
   * - A 9:0
     - x0
     - First column
   * - A 19:10
     - y0
     - First row
   * - A 27:20
     - qindex_delta
     - Signed qindex offset of the rectangle's segment
   * - B 9:0
     - x1
     - Column after the last
   * - B 19:10
     - y1
     - Row after the last

5.7 SEARCH_CTRL
---------------

SEARCH_CTRL controls the partition search of frames with fixed_part 0. Its
fields are given below. A word of 0 runs the exhaustive search, which is
slow and meant for measurement, and 0x4E20_0003 (pruning, and the guard at
20,000 units) is the production setting. The rules are those of the
Partition and Mode Decision Unit document, sections 8 and 9.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Bits
     - Field
     - Meaning and legal values
   * - 0
     - prune_en
     - Drop rectangles and splits on the qindex-scaled thresholds
   * - 1
     - guard_en
     - Close the search of an SB once its work units run out
   * - 15:2
     - reserved
     - 0
   * - 31:16
     - guard_limit
     - Work units allowed to each SB when guard_en is 1

6 Status record
===============

Every frame taken from the queue ends with one record of five words, given
below.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Word, bits
     - Field
     - Meaning
   * - 0, 15:0
     - tag
     - Descriptor tag
   * - 0, 18:16
     - outcome
     - 0 DONE, 1 DROPPED, 2 ABORTED, 3 CONFIG_ERROR, 4 BUS_ERROR, 5 OVERFLOW
   * - 0, 19
     - keyframe
     - The frame was resolved as a keyframe
   * - 0, 21:20
     - layer
     - Temporal layer
   * - 0, 25:22
     - recon_buf
     - Recon buffer the frame wrote
   * - 0, 31:26
     - lf_level
     - Loop filter level
   * - 1
     - bytes
     - Coded size in bytes for DONE and DROPPED, otherwise 0
   * - 2, 7:0
     - qindex
     - Frame qindex
   * - 2, 9:8
     - frame_type
     - 0 key, 1 inter, 2 intra-only
   * - 3
     - encode_cycles
     - Cycles from the frame's last start to the end of its encode phase
   * - 4
     - write_cycles
     - Cycles from the start of its write phase to its record

A CONFIG_ERROR record carries the tag and outcome and zero in every other
field. For the other outcomes the fields hold the values resolved for the
frame's last attempt. Fields that no attempt of the frame has resolved read
0, and a restarted frame that ends before its new attempt resolves a field
reports the value of its previous attempt.

7 DRAM formats
==============

7.1 Source frame
----------------

The source is NV12. Luma byte (x, y) is at SRC_Y + y x SRC_STRIDE + x. The
chroma plane holds U and V interleaved (U at even bytes), and the pair for
chroma position (x, y) is at SRC_UV + y x SRC_STRIDE + 2x. The block reads
only inside width x height and replicates the last column and row of each
plane out to the superblock grid.

7.2 Recon pool
--------------

Recon buffer i starts at RECON_BASE + i x RECON_BUF_SIZE, for i from 0 to 9.
Its luma plane has a stride of sb_cols x 64 bytes and sb_rows x 64 rows,
where sb_cols = (width + 63) / 64 and sb_rows = (height + 63) / 64. The
interleaved chroma plane follows at offset stride x sb_rows x 64, with the
same stride and sb_rows x 32 rows. Every 16-byte word of the buffer is written
once per frame, but only the pixels inside width x height are defined. No
unit writes a defined value past the frame edge in either plane, so a
comparison of recon buffers crops both planes to width x height (width/2 x
height/2 chroma pairs). The status record names the buffer a frame wrote.
RECON_BUF_SIZE must be a multiple of 16 and at least sb_cols x sb_rows x
6,144.

7.3 MV field pool
-----------------

MV field buffer i starts at MVF_BASE + i x MVF_BUF_SIZE, for i from 0 to 2.
It holds one 8-byte entry per 8x8 block in raster order over a grid of
sb_cols x 8 columns and sb_rows x 8 rows. MVF_BUF_SIZE must be a multiple of
16 and at least sb_cols x sb_rows x 512. The entry layout is private to the block.

7.4 Symbol buffer and tile staging
----------------------------------

Symbol half h starts at SYM_BASE + h x SYM_HALF_SIZE, and alternate frames
use alternate halves. A half is split into 2^tile_cols_log2 equal regions, one
per tile column. SYM_HALF_SIZE must be a multiple of 128 and at least 4,096.
One SB produces at most 26,976 bytes of symbol records, the tile's end record
and padding included, so each region must hold 26,976 bytes for every SB of
its tile column. Coded tiles are staged at STG_BASE before they are moved
behind their size markers. STG_SIZE must be a multiple of 16 and at least
4,096, and each coded tile must fit in 16 x floor(STG_SIZE / 32) bytes, which
is STG_SIZE / 2 when STG_SIZE is a multiple of 32. The content of both areas
is private to the block.

7.5 Bitstream output
--------------------

Each frame is written as one VP9 frame, uncompressed header first, from its
descriptor's OUT address. No byte past the frame's end is written. The bytes
count is in the frame's status record. The elementary stream is the
concatenation, in record order, of the frames with outcome DONE, each taken
for its byte count. There is no superframe index. OUT_SIZE
must be a multiple of 16 and at least 256, and a frame that does not fit ends
with OVERFLOW.

8 Errors, abort and stop
========================

8.1 Error outcomes
------------------

The error outcomes are given in the following table. A frame that ends in
error commits nothing, and a frame behind it is restarted (section 3.1).

.. list-table::
   :header-rows: 1
   :widths: 26 18 56

   * - Case
     - Outcome
     - Effect
   * - Illegal descriptor (section 8.4)
     - CONFIG_ERROR
     - No DRAM access for the frame. The queue goes on.
   * - PUSH while the queue is full
     - none
     - Descriptor refused, IRQ_STATUS.QUEUE_OVF set
   * - SLVERR or DECERR on R or B
     - BUS_ERROR
     - Queue halted until ERR_CLEAR
   * - Symbol region, tile staging half, compressed header (4 KB) or output
       buffer full
     - OVERFLOW
     - The queue goes on
   * - Rate-control overflow
     - DROPPED
     - The queue goes on
   * - CMD.ABORT
     - ABORTED
     - The queue goes on

An error response or overflow of the oldest frame in flight stops both
frames at once. The same event on the younger frame is held until the older
one has ended, and the younger frame then ends with it. Error responses that
arrive while a stop is in progress belong to work already discarded and are
ignored. An error response whose ID belongs to a phase that holds no frame is
ignored, and so is one charged to the write phase in its commit cycle,
because every response of that frame has arrived by then.

8.2 Abort
---------

ABORT discards the oldest frame in flight, which ends with ABORTED. Both
frames stop, the block waits until no AXI transaction is outstanding, and
the younger frame restarts from its kept shadow, so a change queued behind an
aborted frame takes effect on the next frame coded. ABORT has no effect when
no frame is in flight in the cycle it acts, and a frame that starts in that
cycle is not aborted. The aborted frame's record is pushed, with no AXI
transaction outstanding, within 3,000 cycles of the write response of the
ABORT write, for a memory that returns every read burst and write response
within 1,000 cycles of its address handshake.

8.3 Stop and halt
-----------------

A stop clears all frame work in the pipeline. The block then waits at least
four cycles and until the memory engine has no transaction outstanding and
no command queued. Records of the frames that end are pushed oldest first.

After a BUS_ERROR record the queue is halted and IRQ_STATUS.HALTED is set. No
frame starts and a frame waiting to restart stays waiting until CMD.ERR_CLEAR
is written. Descriptors in the queue are kept.

8.4 Descriptor checks
---------------------

A frame ends with CONFIG_ERROR when any of the checks below fails. The checks
use the frame's shadow and the speculative view.

* width and height are even, width is 16 to 4,096 and height 16 to 2,304.
* SRC_Y, SRC_UV, OUT and the four global bases are multiples of 16.
* SRC_STRIDE is a multiple of 16 and at least the width.
* tile_cols_log2 is 0, or at most 3 with (sb_cols >> tile_cols_log2) at
  least 4.
* fixed_part is 0 to 5 and rc_mode is 0 to 2.
* base_qindex is not 0, and with rc_mode 1 or 2 min_qindex is not 0.
* With rc_mode 1 or 2, min_qindex is at most max_qindex, TARGET_KBPS and
  FRAME_DUR are 1 to 1,048,575, BUF_CTRL's size_ms is not 0 and its
  initial_ms is at most size_ms.
* With rc_mode 2, MAX_KBPS is at least TARGET_KBPS and at most 1,048,575.
* With TLAYER_EN, layers_m1 is 0 to 2. With the pattern active, every
  PATTERN word from 0 to period_m1 has a layer of at most layers_m1, and
  with rc_mode 1 or 2 LAYER_KBPS0 to LAYER_KBPS(layers_m1) are 1 to
  1,048,575 and do not decrease.
* An inter frame enables at least one reference, and each of its LAST,
  GOLDEN and ALTREF slots, enabled or not, holds a buffer of exactly the
  frame's width and height. The header codes all three slots and the
  decoder checks all three, and the block does not scale references.
* OUT_SIZE, RECON_BUF_SIZE, MVF_BUF_SIZE, SYM_HALF_SIZE and STG_SIZE meet
  their minimum sizes (section 7).

9 Reset
=======

The block has one reset domain. While rst_ni is low no port accepts a
transfer: every AXI4-Lite ready and valid, every AXI4 master valid and irq_o
are low. After release the queue and the status FIFO are empty, no frame is
in flight, every register reads its reset value, and no frame has committed,
so the first frame is a keyframe. An access that arrives in the first cycle
after release completes normally and is accepted in the fourth cycle, because
the reset passes a two-flop synchronizer and then the port's ready register.

rst_ni is the ARESETn of the AXI4 master port. The interconnect's port must
be reset with it, or the block made idle with no frame queued (FLUSH, then
ABORT as needed until ENC_BUSY, WR_BUSY and STOPPING read 0) before rst_ni is
asserted.

10 Collision rules
==================

Where two requests meet on one state in the same cycle, the outcome is as
given below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in one cycle
     - Outcome
   * - PUSH and a frame start on a full queue
     - Fullness is taken at the start of the cycle, so the push is refused
       and QUEUE_OVF is set. The start takes the head.
   * - FLUSH and a frame start
     - The starting frame takes the head and runs. Every other descriptor is
       discarded.
   * - FLUSH and PUSH in one write
     - The queue holds the pushed descriptor only
   * - ABORT and a commit
     - The frame commits. The abort then applies to the frame that is
       oldest in flight after it, if any.
   * - ABORT and a frame start
     - The starting frame is not yet in flight. A frame in its write phase is
       aborted and the start waits until the stop has ended. With no other
       frame in flight the frame starts and the abort has no effect.
   * - ABORT while a stop is in progress
     - Applied, as one abort, to the oldest frame in flight once the stop has
       ended, and has no effect when none is
   * - KF_REQ and a frame start
     - A request that acts in a frame's resolve cycle or later is not served
       by that frame. It stays pending for the next frame.
   * - W1C of an IRQ_STATUS bit and an event that sets it
     - The bit stays set
   * - Register read and a status record push or pop
     - The read returns the state before the cycle
   * - Register read and write of one address
     - The read returns the value before the write
   * - ERR_CLEAR while not halted
     - No effect
   * - ERR_CLEAR and a bus error record
     - The queue stays halted
   * - Error response during a stop
     - Ignored (section 8.1)

11 Coding tools
===============

The stream uses the following subset of VP9.

* Profile 0, 8 bits, 4:2:0, one tile row and 1 to 8 tile columns.
* Keyframes and inter frames, shown, and intra-only frames, coded hidden.
  Hidden inter frames and superframes are not used.
* Single reference prediction over LAST, GOLDEN and ALTREF with NEARESTMV,
  NEARMV, ZEROMV and NEWMV, allow_high_precision_mv 0 and the EIGHTTAP
  filter at frame level. No compound prediction, switchable filters or
  reference scaling.
* tx_mode ALLOW_32X32, so every block uses its largest transform.
* All ten intra modes. Blocks below 8x8 are intra only.
* Segmentation for ROI only, coded explicitly on every frame that enables it.
* Loop filter sharpness 0 and mode_ref_delta_enabled 0.
* No lossless mode.

An inter frame codes ref_frame_idx from its LAST, GOLDEN and ALTREF slots
(REF_CTRL or the pattern phase, section 3.8) with sign_bias 0 for each, so
reference_select is never coded. It takes its size from LAST (found_ref 1),
codes render_and_frame_size_different 0, allow_high_precision_mv 0 and the
fixed EIGHTTAP filter. Inter frames with fixed_part 0 code inter and intra
blocks, and fixed_part 1 to 5 codes intra blocks only. Every frame writes its
MV field (section 7.3).
