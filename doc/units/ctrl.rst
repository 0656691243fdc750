==========================================
Control and Rate Control Units
==========================================

The control unit (wv_ctrl) holds the register file, the descriptor queue, the
status FIFO and the frame controller. Rate control (wv_rc) sits beside it at
the top level and is described in Rate Control Unit. What software sees of both is specified in Wompoo-VENC
External Interface. This document covers the internal design, the ports to
the other units and the unit tests.

1 Structure
===========

The modules are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Function
   * - wv_ctrl
     - Wrapper. Instantiates the modules below and the status FIFO (wv_fifo,
       16 records of 160 bits).
   * - wv_reg
     - AXI4-Lite slave, register file, 48-word descriptor staging, CMD
       pulses, sticky interrupt causes
   * - wv_cmdq
     - Eight-entry descriptor queue in one wv_ram_1r1w of 128 words of 128
       bits, sixteen words an entry of which twelve are used
   * - wv_fctl
     - Encode, write and stop state machines, frame shadows, keyframe
       request flags, status records
   * - wv_fctl_geom
     - Geometry and the descriptor checks that need no reference state
   * - wv_fctl_resolve
     - Frame type, context fields, reference checks, recon and MV field
       buffer choice
   * - wv_fctl_state
     - Committed reference state and the speculative view
   * - wv_fctl_rec
     - Status record of a retiring frame, from either slot
   * - wv_ctrl_pkg
     - Unit types (descriptor, globals, reference state, resolution, rate
       request) and the functions that build wv_frame_cfg_t
   * - wv_rc
     - Rate control (Rate Control Unit)

The register port takes a write when AWVALID and WVALID are both high and no
B response is pending, and a read when no R response is pending. CMD bits
are registered and reach the queue and the frame controller as one-cycle
pulses in the cycle after the write handshake.

A descriptor moves through the queue in twelve parts of four words, one part
a cycle, so the queue needs four 64 x 64 register files (two rows of two)
instead of one wide RAM. A push copies the staging words into the tail entry
over 12 cycles, and the register port holds off further writes meanwhile, so
staging cannot change under the copy. The level counts a push from its
command, and the frame controller can pop an entry only once its copy has
finished. A pop streams the head entry to the encode shadow over 12 cycles.
A push that follows a pop from a full queue refills the entry being read
out, which is safe because the copy out started earlier and both copies move
one part a cycle. A checker asserts that order. Fullness is taken from the
level at the start of the cycle, so a push that meets a pop on a full queue
is refused.

2 Frame controller
==================

2.1 Frame slots
---------------

The controller keeps two frame slots. Each holds the raw descriptor, the
global-register shadow, the geometry, the resolution and the quantizer
answer, and wv_frame_cfg_t is built from them by a function, so a restarted
frame is resolved again from exactly what it was started with. The encode
slot feeds fctl_enc_cfg_o and the write slot feeds fctl_wr_cfg_o and
fctl_commit_cfg_o. A frame moves from one slot to the other when its encode
phase ends.

2.2 Encode phase
----------------

The states of the encode machine are given below, in order.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Action
   * - E_IDLE
     - Pops the head descriptor when a frame may start
   * - E_LOAD
     - Takes the twelve descriptor parts as they arrive. The global registers
       are latched in the pop cycle.
   * - E_GEOM
     - Registers geometry and the checks that need no reference state
   * - E_RESOLVE
     - Registers the resolution against the speculative view. The frame
       serves pending keyframe requests here. A refused frame goes to
       E_REFUSED, any other pulses fctl_rc_req_o.
   * - E_RC
     - Waits for rc_fctl_ack_i, latches qindex, segment qindex and the loop
       filter level that rate control chose, pulses fctl_prob_setup_o
   * - E_SETUP
     - Waits for prob_fctl_setup_done_i, pulses fctl_pipe_start_o
   * - E_PIPE
     - Collects the six stage done pulses (motion estimation's counts as
       received on keyframes and intra-only frames), then waits for
       mem_fctl_enc_wr_idle_i, an empty write slot and no held failure, and
       pulses fctl_prob_end_o
   * - E_END
     - Waits for prob_fctl_end_done_i and moves the frame to the write slot
   * - E_REFUSED
     - Waits until the write slot is empty and pushes a CONFIG_ERROR record
   * - E_HOLD
     - Parked by a stop. Restarts at E_GEOM when the stop has ended and the
       queue is not halted, or ends with its own record.

2.3 Write phase and commit
--------------------------

The write machine pulses fctl_bsw_start_o on entry, waits for
bsw_fctl_done_i and takes bsw_fctl_bytes_i, waits for
mem_fctl_wr_wr_idle_i, pulses fctl_rc_bytes_valid_o and waits for
rc_fctl_drop_valid_i. Without a drop it enters W_COMMIT for one cycle, in
which fctl_commit_o is high, the record is pushed and the committed state is
written at the end of the cycle. A drop starts a stop instead, so the
younger frame restarts on the state that the drop leaves. When the DROPPED
record is pushed, fctl_rc_drop_o pulses and the pattern phase takes the
dropped frame's next phase. Any other record of the write-phase frame
pulses fctl_rc_wr_discard_o.

2.4 Stop
--------

A stop starts on an error response or overflow of the oldest frame, on a
drop, or on a pending abort while a frame is in flight. It is not started in
a cycle in which a frame retires (commit or CONFIG_ERROR record), so an abort
written in the commit cycle applies to the next oldest frame. The stop
machine pulses fctl_stop_o, waits four cycles and then for mem_fctl_idle_i,
pushes the oldest frame's record, and pushes the younger frame's record when
it holds a failure of its own. Otherwise the younger frame restarts. The
pending-request and served flags of both frames return to pending at the
start of a stop.

fctl_discard_o pulses one cycle after every record whose outcome is neither
DONE nor CONFIG_ERROR. Rate control uses it to forget a frame's bytes.

2.5 Errors
----------

Errors are charged by AXI ID. Read IDs 0 to 4 and write IDs 0 to 2 and
tok_fctl_overflow_i belong to the encode slot, the other IDs and
bsw_fctl_overflow_i to the write slot. A failure of the encode-slot frame
while the write slot is busy is held until the older frame has ended.
Errors that arrive during a stop are ignored. The memory engine must not
raise mem_fctl_rd_err_i and mem_fctl_wr_err_i in one cycle, and a checker
asserts it.

2.6 Reference state and buffers
-------------------------------

wv_fctl_state holds the committed state in one register written only in the
commit cycle. The view seen by the encode slot is the committed state with
the write-slot frame applied. Recon buffers held by a committed slot or by
the write-slot frame are excluded from allocation, which covers the
speculative map because it holds a subset of them. MV field buffers held as
the committed last field or by the write-slot frame are excluded likewise.
use_prev_mvs is set for inter frames that are not error-resilient when the
last frame had the same size, was shown and was not intra-only, which is
the decoder's use of the previous frame's vectors. Intra-only frames are
always hidden, so the last condition never decides alone.

An inter frame ends with CONFIG_ERROR unless it enables a reference and each
of its LAST, GOLDEN and ALTREF slots holds a valid buffer of the frame's
size, whether that reference is enabled or not, because the header codes all
three. Every change of size makes the frame a keyframe, which refreshes all
eight slots, so a stream that follows these rules never holds a slot of
another size. The check guards the rule.

The layer pattern phase is kept beside the committed state, because a drop
changes it as well as a commit. The view's phase is the write-phase frame's
next phase while there is one, and the committed phase otherwise. The last
frame's layer is part of the committed state. wv_fctl_resolve takes the
phase, layer, references and refresh flags of the frame from the pattern
and forces error resilience as the external interface specification gives.
With TLAYER_EN at 0 the phase register, the pattern selection and the layer
checks are not generated.

Three flags track keyframe requests: requests not yet served (kf_pend), the
ones the encode-slot frame serves and the ones the write-slot frame serves.
The view sees only kf_pend. A commit clears the write-slot flag, and any other
end returns it to kf_pend.

3 Ports to the other units
==========================

The frame-control ports follow the unit boundaries. The table below gives
their timing as built.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - Timing
   * - fctl_enc_cfg_o
     - Changes only in E_LOAD to E_RESOLVE and at the rate-control answer,
       stable from fctl_prob_setup_o until the next frame starts
   * - fctl_rc_req_o, fctl_rc_cfg_o
     - Pulse in the first cycle of E_RC. fctl_rc_cfg_o (wv_rc_cfg_t) holds
       the descriptor's rate-control fields, the pattern's layer counts,
       ROI deltas, frame type, layer, superblock count and LF_CTRL.
   * - fctl_rc_wr_cfg_o
     - The same for the write slot, valid until the next frame enters the
       write phase
   * - rc_fctl_lf_level_i
     - Loop filter level with the answer, already overridden by LF_CTRL
   * - fctl_rc_transfer_o
     - Pulse in the first cycle of the write phase (same as fctl_bsw_start_o)
   * - fctl_rc_drop_o, fctl_rc_wr_discard_o
     - Pulse with the write-phase frame's record: DROPPED, or any other
       outcome than DONE
   * - fctl_prob_setup_o, fctl_pipe_start_o, fctl_prob_end_o
     - One-cycle pulses on entry to E_SETUP, E_PIPE and E_END
   * - fctl_me_pipe_start_o
     - fctl_pipe_start_o of an inter frame, the start of motion estimation
   * - fctl_me_en_o
     - Set with fctl_pipe_start_o to whether the frame is an inter frame,
       held until the next pipeline start. The memory engine passes
       motion estimation's turn of the source banks on while it is low.
   * - me_fctl_done_i
     - Motion estimation's frame done, the sixth stage done of E_PIPE
   * - fctl_bsw_start_o
     - Pulse in the first cycle of the write phase, with fctl_wr_cfg_o valid
   * - fctl_rc_bytes_valid_o, fctl_rc_bytes_o
     - Pulse after bsw_fctl_done_i and mem_fctl_wr_wr_idle_i
   * - fctl_commit_o, fctl_commit_cfg_o
     - High for the commit cycle, with the write shadow
   * - fctl_stop_o
     - One-cycle pulse, fanned out at the top to every unit's stop input

fctl_rc_cfg_o is an addition to the boundary list, because fctl_enc_cfg_o
carries neither the rate targets nor the ROI deltas.

4 Rate control
==============

wv_rc is described in its own document (Rate Control Unit). It answers a
constant-QP request seven cycles later with base_qindex, and a constant-QP
drop question in the next cycle with no drop, so the control unit's timing
is the same in that mode as before the bucket modes were built.

5 Verification
==============

5.1 Testbench
-------------

tb_ctrl instantiates wv_ctrl and wv_rc. Behavioural processes play the other
units and answer every pulse after a random delay. The memory engine's idle
flags toggle at random and stay low for a random drain time after a stop.
Cases can hold any response, inject error responses with a chosen AXI ID,
overflows and drops.

A reference model (ctrl_model.sv) written from the external interface
specification follows the queue, both frame slots, the committed state and
the keyframe flags. The testbench takes from the design only the cycles at
which frames start, resolve, move, retire and stop. The model computes every
expected value itself: the frame configuration at fctl_rc_req_o (with
mvf_wr_buf, mvf_rd_buf and use_prev_mvs, the last as the decoder derives
it), the
quantizer at fctl_prob_setup_o, the outcome of every stop, and the status
records, which are read back through the register port and compared record by
record with the cycle counts masked. The encoder model's rate control,
called through DPI with each frame's descriptor words and the control
model's own layer, frame type and size, predicts every answer of wv_rc. The
model also checks that the transfer, drop and discard pulses to wv_rc come
with the events and records they belong to. It also fails a cycle in which the
oldest frame has a cause to stop and no stop is taken, and checks the queue
level every cycle. Motion estimation's done is answered only for frames
whose fctl_me_pipe_start_o pulsed, and that pulse and fctl_me_en_o must
follow the model's frame type at every pipeline start.

5.2 Cases
---------

The cases are listed below. Each passed in the simulator and in Verilator at
the seeds of ctrl.mk, run with the commands that make test and make
test-verilator use.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Case
     - Checks
   * - regs
     - ID and VERSION, read-only and unmapped addresses, byte strobes, high
       address words, descriptor round trip, queue overflow, W1C and the
       interrupt line
   * - queue
     - Push meeting a frame start on a full queue (refused, QUEUE_OVF), push
       refilling an entry during its copy out, flush meeting a frame start,
       flush and push in one write, W1C of FRAME_DONE in the commit cycle,
       STATUS read in a record push cycle, ERR_CLEAR while not halted
   * - abort
     - Abort with the younger frame in setup, pipeline and frame end while
       the older one writes, a lone frame in each phase and in the writer,
       abort in the commit cycle and in a frame start cycle, abort with
       nothing in flight
   * - errors
     - Read error of a lone frame (halt, no start, ERR_CLEAR), write error of
       the writing frame (younger restarts only after ERR_CLEAR), held
       symbol error of the younger frame, both overflows, errors of both
       frames in one cycle, a drop
   * - keyframe
     - A request served by one keyframe only, a request surviving an aborted
       keyframe and a dropped keyframe, a rate change and a keyframe request behind an aborted
       frame, a request written in the resolve cycle
   * - alloc
     - Keyframe refreshing all slots, four frames refreshing slots 0 to 3,
       then random refreshes and references with two frames in flight
   * - config
     - Eighteen illegal descriptors and global settings (a bucket mode with
       no target rate and a pattern layer above layers_m1 among them), tile
       column limits
       at their edges and lossless qindex settings among them, each refused
       with no rate-control request, then ROI, loop filter override,
       intra-only and error-resilient context rules
   * - stat_full
     - No frame starts while the status FIFO is full, and no record is lost
   * - reset
     - Reset with two frames in flight, no ready or pulse in reset, a read
       waiting in the first cycle after release
   * - latency
     - Twelve aborts with a drain time up to 2,000 cycles, each record within
       3,000 cycles of the ABORT write response
   * - random
     - 120 random descriptors with random aborts, requests, errors,
       overflows, drops and flushes
   * - layers
     - 120 frames with a three-layer pattern whose period and layer count
       change, restart bits, forced drops, aborts, keyframe requests,
       intra-only and error-resilient frames. The model follows the phase,
       layer, pattern references and forced error resilience, and the case
       requires frames of every layer, forced error-resilient frames and
       drops inside the pattern.
   * - rate
     - 100 CBR and capped VBR frames through wv_fctl and wv_rc together, with
       a rate change, a three-layer pattern, a size change, aborts, keyframe
       requests and written sizes that cause drops. Requires a bucket-mode
       grant for every frame and at least three drops.
   * - reduced
     - regs and random on the build with TLAYER_EN and ROI_EN at 0

5.3 Assertions
--------------

wv_cmdq_chk checks the queue level bound and its update from the accepted
requests, pops from a non-empty queue only, refusal exactly when full, no
push during a copy in, and a refill that never overtakes the copy out.
wv_reg_chk checks that no channel moves in reset, AW and W are taken
together, responses hold and are OKAY, and the interrupt follows the enabled
causes. wv_fctl_chk checks one-cycle pulses, stable configuration while a
frame runs, committed state written only at commit, allocation outside held
buffers, no start while halted or stopping, room for every record and an idle
memory engine before a stopped frame ends.

5.4 Not covered
---------------

The following are not built or not tested yet:

* The bucket modes reach the control unit's testbench through the config
  case only. Their results are tested by the rate-control unit's
  testbench.
* A missing or differently sized reference cannot occur in the present
  subset, because every keyframe refreshes all slots and a size change forces
  a keyframe. The check is built but no test reaches it.
