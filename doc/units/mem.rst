=========================
Memory engine (wv_mem)
=========================

1. Design
=========

The memory engine is the block's only AXI4 master. It moves data between
DRAM and the units through DMA clients, each with its own AXI ID, so that the
data of one client return in order while different clients may interleave.
Two clients live inside the engine: the source fetch of stage F, which fills
the three source banks, and the recon write, which takes final pixels from
the loop filter. The other clients are DMA ports used by the tokenizer and
the bitstream writer, by motion estimation for its window fills and its MV
field reads, and by the loop filter's MV field writer.

Each client has a command queue of two entries and a burst splitter. A
command moves a number of contiguous 16-byte beats from a 16-byte aligned
address (the low four address bits are ignored). The splitter cuts it into
INCR bursts of at most 16 beats that never cross a 4 KB page. Read clients
have a read buffer of 64 beats and write clients a write buffer of 64 beats,
both in 1R1W RAM behind the wrapper. The read and write channels are
independent, so the engine moves one beat a cycle on R and one on W at the
same time.

The clients and their IDs are listed in the following table.

==== ============== ========= ===================================
ID   Client         Direction Port prefix
==== ============== ========= ===================================
0    source         read      internal (stage F)
1    window LAST    read      ``winlast_mem_rd`` (motion estimation)
2    window GOLDEN  read      ``wingolden_mem_rd`` (motion estimation)
3    window ALTREF  read      ``winaltref_mem_rd`` (motion estimation)
4    MV field       read      ``mvf_mem_rd`` (motion estimation)
5    symbols        read      ``sym_mem_rd`` (writer)
6    staging        read      ``stg_mem_rd`` (writer)
0    recon          write     internal, fed by ``lf_mem_rec``
1    MV field       write     ``mvf_mem_wr`` (loop filter)
2    symbols        write     ``sym_mem_wr`` (tokenizer)
3    staging        write     ``stg_mem_wr`` (writer)
4    bitstream      write     ``bs_mem_wr`` (writer)
==== ============== ========= ===================================

2. Ports
========

The port groups of wv_mem are given below. Every DMA port uses the types
wv_dma_cmd_t, wv_dma_rdata_t and wv_dma_wdata_t of the shared package.

=================================== ===== ==========================================
Signal                              Dir   Meaning
=================================== ===== ==========================================
``fctl_mem_stop_i``                 in    pulse, drop all work and drain (section 8)
``fctl_mem_pipe_start_i``           in    pulse, start the source fetch of a frame
``fctl_mem_enc_cfg_i``              in    encode shadow, stable during the frame
``mem_fctl_done_o``                 out   pulse, last SB written into a source bank
``mem_fctl_idle_o``                 out   nothing outstanding, queued or buffered
``mem_fctl_enc_wr_idle_o``          out   recon, MV field and symbol writes have B
``mem_fctl_wr_wr_idle_o``           out   staging and bitstream writes have B
``mem_fctl_rd_err_o``               out   pulse, R beat with SLVERR or DECERR
``mem_fctl_wr_err_o``               out   pulse, B with SLVERR or DECERR
``mem_fctl_err_id_o``               out   AXI ID of the error, held until the next
``<c>_mem_rd_cmd_*``                in    read command, valid and ready
``mem_<c>_rd_valid_o``, ``_data_o`` out   read beats, last on the command's final beat
``<c>_mem_wr_cmd_*``                in    write command, valid and ready
``<c>_mem_wr_valid_i``, ``_data_i`` in    write beats, in command order
``mem_<c>_wr_idle_o``               out   every accepted write of the client has B
``ie_mem_src_*``, ``me_mem_src_*``, in    source bank read ports and releases
``md_mem_src_*``
``mem_ie_src_*``, ``mem_me_src_*``, out   read data, bank valid and bank index
``mem_md_src_*``
``fctl_mem_me_en_i``                in    motion estimation takes part in the frame
``lf_mem_rec_*``, ``mem_lf_rec_*``  both  recon words (wv_rec_word_t)
``m_axi_*``                         both  AXI4 master, 128-bit data, 40-bit address
=================================== ===== ==========================================

The write beat's ``last`` field is not used, because the command gives the
length. A read command of zero beats is accepted and returns nothing. No
client port is ready while the engine is in reset or in its first cycle
after reset.

3. AXI master
=============

3.1 Bursts and limits
---------------------

Every burst is INCR with AWSIZE and ARSIZE of 16 bytes, AxCACHE 0011 and
AxPROT 000. At most 16 reads and 8 writes are outstanding. A read counts from
its AR grant until its RLAST, a write from its AW grant until its B.

A read burst is granted only when the client's read buffer has room for all
of it, counted by a credit that falls at the grant and rises when the client
takes a beat. RREADY and BREADY are therefore high in every cycle from the
second after reset.
An AW is granted only when every beat of the burst sits in the client's
write buffer and is not already promised to an earlier AW, so a started
write always finishes. W bursts follow the order of the AW grants. The
first W beat of a burst is never valid before its AWVALID, but while the
slave holds AWREADY low, every beat of the burst up to its WLAST can be
accepted ahead of the AW handshake. No other AW is granted while one waits,
so W leads AW by at most that one burst, which has up to 16 beats.

The splitter keeps the size of its current burst in a register beside the
address and the remaining count, and each write client keeps its count of
unpromised beats in a register, so that the arbiters see both from flops.
The size register adds no cycle to any transfer. A beat written into the
buffer in cycle t joins the unpromised count in cycle t + 2, so an AW that
waits for it is valid in cycle t + 3 at the earliest. The beat can be at the
buffer output through the RAM and the output FIFO by then, and any beat
ahead of it is already there or claimed by an earlier burst. WVALID is
therefore high from the cycle after an AW handshake until its WLAST, and a
client still writes one beat a cycle (mem_rate).

3.2 Arbitration
---------------

AR and AW each have a round-robin arbiter. Once a client's burst is
eligible, it stays eligible until it is granted, and at most RD_CLIENTS - 1
(6) other read bursts or WR_CLIENTS - 1 (4) other write bursts are granted
ahead of it. While the slave accepts an address every cycle and the
outstanding limit is not reached, an eligible read burst is therefore issued
within 7 cycles and an eligible write burst within 5 cycles.

3.3 Throughput
--------------

With a memory latency of 16 to 24 cycles, six read clients and four write
clients, the engine moved 2,000 R beats and 2,000 W beats in a window of
2,000 cycles (``make test``, entry ``mem_rate``). A single read client can
have at most 64 beats in flight, so on its own it keeps R busy only while
the round trip is shorter than 64 cycles.

4. Ordering between writes and reads
====================================

AXI orders nothing between a write and a later read of the same address, and
the engine does not order them either. A reader of data written earlier waits
for the writer's idle flag, as listed below.

============================ ===================================== ==============================
Reader                       Waits for                             Checked by
============================ ===================================== ==============================
writer, symbol read          ``mem_fctl_enc_wr_idle_o`` of the     frame controller, before the
                             frame (tokenizer symbol writes)       write phase starts
writer, staging read         ``mem_stg_wr_idle_o``                 writer, before moving a tile
window fill of a reference   ``mem_fctl_enc_wr_idle_o`` of the     frame controller, before the
                             frame that wrote it (recon writes)    frame leaves the encode phase
MV field read                ``mem_fctl_enc_wr_idle_o`` of the     frame controller, likewise
                             frame that wrote it (MV field
                             writes)
frame commit                 ``mem_fctl_wr_wr_idle_o``             writer, before ``bsw_fctl_done``
============================ ===================================== ==============================

5. Source fetch
===============

From ``fctl_mem_pipe_start_i`` the source fetch reads every SB of the frame
in raster order. For each SB it issues one command per row: 64 luma rows of
up to four beats at ``src_y_base + row * src_stride + sb_col * 64``, then 32
interleaved chroma rows at ``src_uv_base`` with the same stride. A row past
the bottom of its plane reads the last row again. Beats past the right edge
are not fetched. The bases and the stride must be multiples of 16 bytes.

The bank writer fills a bank only while one is free, and writes four words
per row in the layout of the source bank (luma word ``row * 4 + column / 16``,
chroma word ``256 + row * 4 + column / 16``). Bytes past the frame's width
repeat the last luma pixel of the row, and in chroma the last U and V pair.
The chroma plane is ``2 * ceil(width / 2)`` bytes wide and
``ceil(height / 2)`` rows high. ``mem_fctl_done_o`` pulses in the cycle after
the last word of the frame's last SB is written.

6. Source banks
===============

The three banks are single-port RAMs of 384 words of 128 bits, used in ring
order. The fetch writes a free bank and releases it to intra estimation,
which reads it and releases it to motion estimation, which copies its luma
and releases it to M. A bank is free again when M releases it, so the write
port and the three read ports never touch the same bank. The handshake is
the shared bank controller (wv_bank_ctrl) with intra estimation, motion
estimation and M as its three consumers in that order.

``fctl_mem_me_en_i`` is low on frames that do not run motion estimation
(keyframes and intra-only frames). Motion estimation's valid then stays
low, and the engine releases each bank for it in the cycle that the bank
reaches it, so M takes the bank one cycle after intra estimation has
released it.

Each consumer sees the signals in the following table.

============================ ===========================================
Signal                       Meaning
============================ ===========================================
``mem_<c>_src_valid_o``      a bank is full and held for this consumer
``mem_<c>_src_bank_o``       index of that bank
``<c>_mem_src_addr_i``       {bank, word}, only the held bank may be read
``<c>_mem_src_en_i``         read enable, data valid in the next cycle
``mem_<c>_src_data_o``       read data
``<c>_mem_src_done_i``       one-cycle pulse, releases the held bank
============================ ===========================================

7. Recon write
==============

Each recon word goes to
``recon_base + recon_buf * recon_buf_size + plane * stride * sb_rows * 64 +
row * stride + x16 * 16``, with ``stride = sb_cols * 64``. A word at the
address that follows the open burst joins it. The burst closes when it
reaches 16 beats, when a word arrives at any other address, or after four
cycles without a word, and is then queued as a write command. The data enter
the write buffer at once, so a closed command always finds its beats there.
``mem_fctl_enc_wr_idle_o`` stays low while a word is in the packer or an open
burst exists.

8. Errors, stop and reset
=========================

An R beat or a B with SLVERR or DECERR raises ``mem_fctl_rd_err_o`` or
``mem_fctl_wr_err_o`` for one cycle, two cycles after it arrives, with its
ID on ``mem_fctl_err_id_o``. A failed read burst gives one pulse per beat.
When R and B fail in the same cycle, both pulses rise and the read ID is
given. Read data of a failed burst are still delivered and written data are
still counted, so no client hangs.

``fctl_mem_stop_i`` drops every command in the queues, the splitters and the
recon packer, the read buffers and every write beat not yet promised to an
AW, and resets the source fetch and the bank handshake. Nothing new is
granted. Bursts whose address has been granted complete: their read data are
dropped and their write data are sent. ``mem_fctl_idle_o`` rises once every
response has arrived. With a memory whose first response comes at most L
cycles after the address and that then takes one beat a cycle, idle follows
the stop within L + 256 + 16 cycles, so the specification's abort bound of
3,000 cycles holds for L up to 2,700. At L = 2,400 a stop with 16 reads and
8 writes outstanding reached idle after 1,953 cycles (``make test``, entry
``mem_stop_slow``).

The engine has one reset domain. While it is in reset no port is ready, AR,
AW and W are not valid, and RREADY and BREADY are low, as they are in the
first cycle after it.

9. Testbench memory model
=========================

wv_axi_mem_model is an AXI4 slave for unit and top-level testbenches. Its
ports are those of the master without the ``m_`` prefix, plus ``clk`` and
``rst_n``. Storage is sparse and keeps its contents through a reset, and a
byte never written reads as ``addr ^ (addr >> 8) ^ 0x5A`` (low byte). Reads
take their data from storage when each beat is sent. Writes are applied when
their last W beat arrives, or when their B is sent in the write-at-B mode.

The settings are given in the following table.

============================== ========================================== ==================== =======
Setting                        Plusarg                                    Task                 Default
============================== ========================================== ==================== =======
read latency, AR to first beat ``+mem_rd_lat_min=``, ``+mem_rd_lat_max=`` ``set_latency``      4 to 12
write latency, last W to B     ``+mem_wr_lat_min=``, ``+mem_wr_lat_max=`` ``set_latency``      2 to 8
stall percentage per channel   ``+mem_bp=`` (all five)                    ``set_backpressure`` 0
reorder and interleave by ID   ``+mem_reorder``                           ``set_reorder``      off
apply writes at B              ``+mem_apply_at_b``                        ``set_apply_at_b``   off
SLVERR or DECERR range         none                                       ``add_error``        none
one line per burst             ``+mem_trace``                             none                 off
============================== ========================================== ==================== =======

Bursts of one ID always return in order. The backdoor consists of
``read_byte``, ``write_byte`` and ``write_bytes``, and of ``load_file`` and
``dump_file`` for files of one hex byte per line. The model raises an error
on a burst across 4 KB, on more than 16 reads or 8 writes outstanding, on a
WLAST off the last beat and on payload that changes while valid waits for
ready, and counts them in ``protocol_errors``. It also records the largest
numbers of reads and writes outstanding.

10. Verification
================

The unit testbench (dv/units/mem) drives every DMA client with random
commands and computes the expected data from the memory contents it wrote.
The AXI memory model (dv/tb/wv_axi_mem_model.sv) adds latency, random stalls
on all five channels, reordering across IDs, error ranges and a mode that
applies writes only when their B is sent. It checks the 4 KB rule, the
outstanding limits, WLAST, payload stability, and that WVALID is high in
every cycle after an AW handshake while beats of handshaken AWs are still
owed. Bound checkers in dv/sva check the AXI master (wv_axi_chk), the
arbiters and their wait bound, the channel credits and the source bank
ownership. The testbench also checks at the AXI port, in every entry, that W
never leads AW by more than the beats of the AW that waits.

The tests are listed below. Each passes in the simulator with seed 1 and in
Verilator with seed 1, and every entry but mem_files also passed in the
simulator with seeds 2 to 5.

================ ===================================================================
Entry            Checks
================ ===================================================================
mem_split        random commands on all ten DMA clients under 30 % stalls, data and 4 KB splits
mem_outstanding  16 reads and 8 writes outstanding reached, never exceeded
mem_reorder      responses reordered and interleaved across IDs
mem_raw          writes applied at B with 300 to 500 cycles of B latency, read after idle
mem_err          SLVERR and DECERR on R and B, pulse count and ID, traffic afterwards
mem_stop         stop under stalls and traffic, idle within the bound, traffic afterwards
mem_stop_slow    stop with 2,400 cycles of latency, idle within the bound
mem_stop_src     stop in the middle of a 642x358 source fetch, then a new fetch
mem_reset        reset in mid-traffic, no port ready in reset, commands in the first cycle after
mem_rate         R and W each at least 0.9 beats a cycle in one window
mem_files        model backdoor dump and load through a file, DMA read of the loaded copy
mem_src642       source fetch of a 642x358 frame, intra estimation and M consumers with
                 motion estimation's turn passed on, edge replication
mem_src64        source fetch of a 64x64 frame with two strides
mem_recon        recon words merged into bursts with the source fetch running, addresses
mem_short_wr     one- and two-beat writes onto an empty W channel and behind other bursts,
                 without stalls, with WREADY stalls and with AWREADY stalls, WVALID after AW
================ ===================================================================

The three-consumer order with motion estimation taking part runs in the
motion estimation unit's testbench and at the top level, and
wv_mem_srcbuf_chk checks the ownership of every read port and release. The
window fill and MV field clients are checked as generic DMA ports here, and
with their real users in the motion estimation and loop filter tests.

The outstanding limit, the 4 KB rule and the progress bound are proved as
Formal Proofs, sections 3.4 and 3.5, describe. The progress bound is combined
from the splitter and master proofs, and the read and write channels between
them are in neither. The stop bound assumes a slave that does not stall R or
B after the stop.
