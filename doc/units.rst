=====================================
Skoll-CNN Unit Specification
=====================================

1 Structure
===========

The block has eight units. ``sk_top`` instantiates them, and every signal
between units is named in it. A unit drives only its own outputs, and every
unit output comes from a register unless this document says otherwise. The
internal reset ``rst`` is active high and synchronous. All widths, codes and
latencies are localparams in ``rtl/sk_defs.vh``.

The units and their files are listed below.

===========================  =============  =======================================
Unit                         Module         Job
===========================  =============  =======================================
1 Registers and job queue    sk_regs        AXI4-Lite registers, ring, descriptor
                                            checks, job hand-off, status, error log
2 Layer sequencer            sk_seq         Loop nest, pass pipeline, accumulate
                                            issue, commit and retire points, stop
3 DMA                        sk_dma         AXI4 manager, read and write clients
4 Scratchpads                sk_spad        Every RAM, SECDED encode and decode
5 Transform unit             sk_xform       Input transform, dense weight transform,
                                            checksum weights
6 Systolic cluster           sk_cluster     16 arrays with checksum columns,
                                            accumulate stage
7 Output unit                sk_out         Drain, A^T M A, post-processing,
                                            staging and its check
8 Sparse weight decoder      sk_sparse_dec  Sparse build only (not yet built)
===========================  =============  =======================================

2 Work decomposition
====================

2.1 Terms
---------

A tile is 2x2 output pixels computed from a 4x4 input patch. The patch of tile
(ty, tx) starts at input pixel (2 ty - pad, 2 tx - pad). There are TY = ceil(Ho /
2) by TX = ceil(Wo / 2) tiles. A cb is a block of 8 input channels and a kb a
block of 8 output channels, with CB = ceil(C / 8) and KB = ceil(K / 8).

A region is a rectangle of tiles whose input patch, with its halo, is held in
one activation half. Its shape is chosen once per job from CB, as the largest
shape whose patch fits a bank half:

=========  ===============  ==============  =========  ============
Shape      Tiles (w x h)    Pixels (w x h)  Bank cols  CB up to
=========  ===============  ==============  =========  ============
8X8        8 x 8            18 x 18         5          40
8X4        8 x 4            18 x 10         5          68
4X4        4 x 4            10 x 10         3          113
4X2        4 x 2            10 x 6          3          170
2X2        2 x 2            6 x 6           2          256
=========  ===============  ==============  =========  ============

Bank cols is ceil(pixel width / 4), the number of 4-pixel column groups in a
bank row. Regions tile the layer from tile (0, 0). Edge regions are clipped to
the tiles that exist.

A k-group is n_kb consecutive kbs whose weights are held in one weight half,
with n_kb = max(1, min(8, floor(64 / CB))). It is looked up from CB (CB up to 8
gives 8, 9 gives 7, 10 gives 6, 11 and 12 give 5, 13 to 16 give 4, 17 to 21 give
3, 22 to 32 give 2, and above that 1). The last k-group of a layer can hold
fewer kbs. Above CB = 64 the 8 x CB weight rows of one kb do not fit a half,
so the layer streams its weights (section 2.3).

A sub-block is up to 8 tiles of one region. The region's tiles are visited in
Z-Morton order (tile x bit 0 is the lowest index bit, then y bit 0, x bit 1, y
bit 1, x bit 2, y bit 2), tiles outside the clipped region are skipped, and the
remaining tiles are grouped 8 at a time, so only the last sub-block of a region
can be partial. In a full region a sub-block is 4 tiles wide and 2 high. The
position of a tile in its sub-block is its slot (0 to 7).

A pass is one sub-block times one k-group, summed over all cbs. It is the unit
of commit and retry. A chunk is up to 8 consecutive cbs of a pass. Its V
values fill one V half. A pass has n = ceil(CB / 8) chunks, whose sizes differ
by at most one cb. With q = floor(CB / n) and r = CB - n q, the first r chunks
hold q + 1 cbs and the others q (CB = 33 gives 7, 7, 7, 6 and 6). Chunks of
equal size let the V fill of each chunk run under the array work of the one
before it (section 4.9).

2.2 Loop nest
-------------

The dense loop nest, outermost first, is region (Z-Morton over the region
grid), k-group, sub-block, chunk, cb, kb, slot. Each (kb, cb) pair is a weight
block. A block occupies the arrays for 8 cycles, one per slot. Slots beyond the
sub-block's tile count are idle cycles. When the layer has one k-group its
weights are loaded once per job.

A deep layer (CB above 64) walks the same nest with one kb per k-group. Its
region shape follows from CB like any other layer, so CB 65 to 68 gives 8X4
regions, 69 to 113 gives 4X4, 114 to 170 gives 4X2 and 171 to 256 gives 2X2.
A 2X2 region holds 4 tiles, so its passes keep slots 4 to 7 idle. Only the
weight rows move differently. The k-group fill loads just the parameters,
while the rows stream once per pass.

2.3 Weight streaming
--------------------

A streamed layer fetches the weight rows of every pass in pieces of up to 64
cbs of the pass's kb. Piece j of a pass holds cbs 64 j to min(CB, 64 j + 64) - 1,
and cb is at rows 8 (cb mod 64) to 8 (cb mod 64) + 7 of its half. A layer with
CB above 64 thus takes 2 to 4 pieces per pass. The pieces of all passes form
one sequence in pass order, and piece n goes to weight half n mod 2. The fill
of the next piece runs into the other half while the arrays work through the
current one. The issue takes a piece only after its fill has ended and
releases its half once the read of its last row has been presented. So the
half is refilled while the other piece is read, with no wait for a commit.

Each weight block of a piece (576 bytes) serves the 8 cycles of one block on
the arrays, while the bus carries 32 bytes per cycle. A streamed pass is
therefore bound by the weight fetch at no more than 8 x 32 / 576 = 44% of the
multipliers, and at half of that in 2X2 regions, whose passes hold 4 tiles.

The parameters of a streamed layer stay with the k-group (one kb) and use the
parameter half of the k-group's sequence, released when the last pass of the
k-group commits, as for a resident layer.

2.4 Activation bank mapping
---------------------------

The activation half of a region holds the region's patch. Region-local pixel
(ly, lx) = (iy - iy0, ix - ix0), where (iy0, ix0) = (2 ty0 - pad, 2 tx0 - pad) is
the patch origin of the region's first tile (ty0, tx0). The word holding channels
8 cb to 8 cb + 7 of that pixel is in bank

``bank = 4 x (ly mod 4) + ((lx + cb) mod 4)``

at address

``addr = ((ly div 4) x bank_cols + (lx div 4)) x CB + cb``.

A tile window (4 x 4 pixels at an even local origin) of one cb hits each bank
exactly once. The four words of one pixel's 32 consecutive channels (cb = 4m to
4m + 3) land in four different banks, so a 32-byte beat can be written in one
cycle. Pixels outside the input tensor are never written to the banks. The
transform produces them as zeros without a read.

3 Pass pipeline
===============

A pass goes through four stages: V fill, accumulate, drain and write. Each
stage owns one half of the RAMs it uses. The sequencer starts a stage only
when its halves are free. Passes enter every stage in loop order.

=============  ================  ========================================
Stage          Unit              Halves owned
=============  ================  ========================================
V fill         sk_xform          V half of the chunk (reads activation)
Accumulate     sk_cluster        V half, accumulator half of the pass
Drain          sk_out            Accumulator half, staging half
Write          sk_dma            Staging half
=============  ================  ========================================

The V half alternates per chunk, the accumulator and staging halves per pass,
the activation half per region, and the weight and parameter halves per
k-group. A pass commits when its drain, including the staging check, ends
without a fault. Only committed passes are written. The commit point is the
oldest uncommitted pass and the retire point is the oldest pass with writes
outstanding. An activation half is released when every pass of its region has
committed, a weight half when every pass of its k-group has committed, and an
accumulator half when its pass has committed.

In this version any detected fault that is not corrected stops the job with
status FAULT. Retry is specified below and is not built yet.

3.1 Retry rules
---------------

Every pass in flight keeps its own record: its loop indices, its halves and a
failure count. A failure is charged to the pass in whose stage it was found,
and that pass's count clears only when the pass commits. The third failure of
one pass stops the job and logs the source of that failure as suspect. This
keeps the bound at two retries per pass whatever the other passes in flight do.

The stage in which a fault is found decides the restart point:

* V fill (input-transform check, activation double error). The V half is
  refilled, after an in-place refetch of the failing tile's patch for that cb
  where the activation word is bad. The accumulate of a chunk can start on
  ``vf_near``, before the checks of its fill have ended (section 4.9). A V
  fill fault reported once the chunk's first block has started is therefore
  handled as an accumulate fault of the pass.
* Accumulate (lane relation, V parity, V, weight or accumulator double error).
  The pass is abandoned and restarts from chunk 0 with its V refilled from the
  activation half, which is held until the pass commits. A held V half is
  never reused, because a later chunk can have replaced it and a bad V word
  with good ECC would fail again on every rerun.
* Drain (lane relation of a drained word, output-transform check, staging
  double error). The drain is repeated from the held accumulator half.
* Update count mismatch or accumulator double error in the drain. The pass is
  rerun from refilled V, because repeating the drain reads the same short or
  bad word again.

A rerun from the start of accumulate of a streamed pass must fetch its weight
rows again, because their halves were released as they were read. The rows
are refetched from the pass record alone, since the record's kb0 and cfg_cb
give every piece (section 2.3). The rerun waits until the DMA's weight client
is idle. It then points the piece fetch at the failing pass with its next
piece at cb 0 (``st_ptr_reg`` and ``st_cb0_reg`` in sk_seq_fill), and sets the
piece counts of the fetch (``st_seq_reg``, ``st_done_seq_reg``) and of the
issue (``next_st_seq_reg``) to the issue's release count (``st_rel_reg``). The
pieces already fetched for later passes are thereby dropped and fetched again
after the rerun, and every half is free. A resident k-group needs no refetch,
because its half is held until its last pass commits. A double error in a
streamed weight row is handled like any weight double error. Note that the
weight client writes the rows of every fill from row 0 of its half, so an
in-place refetch of one (kb, cb) block needs a first row added to the fill
command: 8 (cb mod 64) in a streamed piece and ((kb - kb0) x CB + cb) x 8 in a
resident k-group.

4 Interfaces
============

4.1 Conventions
---------------

A command interface (``x_valid``, ``x_ready`` and fields) transfers when both
are high. The fields are held while valid is high. The unit answers each
command with a one-cycle ``x_done`` pulse, in command order, and accepts the
next command only after it has answered the previous one unless stated
otherwise. A RAM request presented in cycle t returns decoded data in cycle t +
SK_SPAD_RD_LAT (2). A write presented in cycle t is seen by a read presented in
cycle t + SK_SPAD_WR_LAT (2) or later. A requester that needs a tag with the
data delays it itself.

Packed vectors hold element i at bits ``[i x w +: w]``. For 16-array buses
element i belongs to array (Winograd position) i = 4 x row + column of the
4x4 transform domain. Within a V word channel j is at ``[j x 12 +: 12]`` with V
in bits 10:0 and its even parity over those 11 bits in bit 11. Within a weight
row bus ``wrow_u`` array p, column (output channel) j is at
``[(p x 8 + j) x 12 +: 12]``.

4.2 Configuration (sk_seq to every unit)
----------------------------------------

``cfg_*`` are registered by the sequencer when it accepts a job and held until
the next job. ``cfg_ho``, ``cfg_wo``, ``cfg_cb`` and ``cfg_bank_cols`` are
derived (section 2). ``cfg_pad`` is 1 for OP 1.

4.3 Job (sk_regs and sk_seq)
----------------------------

``job_valid`` with the 512-bit descriptor ``job_desc`` hands over a descriptor
that has passed every check. ``job_ready`` is high while the sequencer is idle.
The sequencer ends every job with one ``done_valid`` pulse carrying
``done_status``, ``done_err_addr`` (bus errors) and the suspect source.
``job_abort`` is a one-cycle pulse from a write of CTRL.ABORT while a job runs.
``log_valid`` pushes one error log entry. ``busy_pulse`` is high in every cycle
in which the arrays take a valid (tile, block) pair (``cl_in_valid``).

4.4 Descriptor fetch (sk_regs and sk_dma)
-----------------------------------------

``desc_req_valid``/``desc_req_ready`` with a 64-byte aligned address. The DMA
reads 64 bytes (one 2-beat burst) and answers with one ``desc_rsp_valid``
pulse with the descriptor (byte 0 in bits 7:0) and ``desc_rsp_err`` set if
either beat had SLVERR or DECERR. The descriptor fetch has priority over data
reads and is only requested while no job runs.

4.5 Activation fill (sk_seq and sk_dma)
---------------------------------------

``af_*`` fills activation half ``af_half`` with the patch whose origin is
(``af_iy0``, ``af_ix0``) (signed) and whose size is ``af_rows`` x ``af_cols``
pixels (at most 18 x 18). The DMA reads the pixels of the patch that lie in the
input tensor, zero-fills channels C to 8 CB - 1, and writes every word (pixel,
cb) through ``act_wr_*`` with the mapping of section 2.4, up to 16 words per
cycle in distinct banks. ``af_done`` pulses when the last word has been
presented to the scratchpad. The sequencer issues a fill only for a released
half. The fill of a C with 8 CB a multiple of 32 must sustain 32 bytes per
cycle.

4.6 Weight fill (sk_seq and sk_dma)
-----------------------------------

``wf_*`` fills weight half ``wf_half`` with cbs ``wf_cb0`` to ``wf_cb0 +
wf_ncb - 1`` of kbs ``wf_kb0`` to ``wf_kb0 + wf_nkb - 1`` when ``wf_rows`` is
set, and parameter half ``wf_half`` with the channels of those kbs when
``wf_par`` is set. The sequencer sends the three kinds of fill listed below.
A streamed layer sends the parameter fill in place of the k-group fill.

==========  ======  ========  ======  =======  ======  =====================
Fill        wf_cb0  wf_ncb    wf_nkb  wf_rows  wf_par  Halves alternate per
==========  ======  ========  ======  =======  ======  =====================
K-group     0       CB        n_kb    1        1       k-group
Parameters  0       0         1       0        1       k-group
Piece       64 j    up to 64  1       1        0       piece
==========  ======  ========  ======  =======  ======  =====================

The blocks of one fill are contiguous in DRAM from WT_ADDR + (wf_kb0 x CB +
wf_cb0) x 576, because a fill covers either whole kbs or part of one kb. Row r
of the half (r = ((kb - wf_kb0) x wf_ncb + cb - wf_cb0) x 8 + ci) holds the 72
bytes of input channel ci of block (kb, cb), byte 0 in bits 7:0, so filter co
tap t is byte co x 9 + t. Parameter word kb - wf_kb0 holds channels 8 kb to 8
kb + 7, channel j at bits ``[j x 70 +: 70]`` as {shift[5:0], mult[31:0],
bias[31:0]} (bias in the low bits). Channels at or above K are written as zero
and not read. ``wf_done`` pulses when the last row and parameter word have
been presented. The DMA runs one weight fill at a time, so each ``wf_done``
belongs to the last fill taken. K-group fills go first when both kinds are
ready.

4.7 Write-out (sk_seq and sk_dma)
---------------------------------

``wo_*`` writes a committed pass from staging half ``wo_stg_half``. It carries
the pass's tile count, the (ty, tx) of each slot, the first kb of the k-group
and its kb count. Staging word ``slot x 8 + kb_local`` holds the 4 pixels of
the tile for channels 8 kb to 8 kb + 7, pixel p = 2 dy + dx at bytes ``8 p`` to
``8 p + 7``, channel j at byte ``8 p + j``. For every slot and every pixel with
y = 2 ty + dy below Ho and x = 2 tx + dx below Wo the DMA writes the bytes of
channels 8 wo_kb0 to min(K, 8 (wo_kb0 + wo_nkb)) - 1 to their NHWC addresses
with byte strobes. ``wo_read_done`` pulses when the last staging word of the
pass has been read (the staging half is then free) and ``wo_retired`` when the
last write response of the pass has arrived. The DMA can accept the next
write-out command after ``wo_read_done``; both pulses come in command order.

4.8 DMA stop, errors and idle
-----------------------------

While ``dma_stop`` is high the DMA abandons its read clients: it issues no new
read address, accepts and drops read data still arriving, and sends no
``af_done`` or ``wf_done`` for abandoned work. The write client is not affected.
During a stop the sequencer sends write-out commands only for committed passes,
and write bursts already started always finish with their data. A timeout
abandons the write client too. When a stop begins, the sequencer withdraws an
``af_*`` or ``wf_*`` command that has not been taken (the DMA holds its ready
low during a stop). A V fill or drain command already raised is held until it
is taken and is then finished. ``wo_valid`` is withdrawn only at a timeout. ``dma_idle`` is high when no transaction is
outstanding and no client is busy. A SLVERR or
DECERR on a data read or write gives one ``bus_err_valid`` pulse with the
response code and the burst address. ``bus_timeout`` pulses when the timeout
of section 6.4 of the interface specification fires. ``bus_busy`` is high
while a transaction issued before a timeout is still unanswered.

4.9 V fill (sk_seq and sk_xform)
--------------------------------

``vf_*`` fills V half ``vf_v_half`` for one chunk of one pass: cbs ``vf_cb0``
to ``vf_cb0 + vf_ncb - 1`` for slots 0 to ``vf_ntiles - 1``, whose tiles are
``vf_tile_y``/``vf_tile_x`` (global tile coordinates), in the region whose
first tile is (``vf_reg_ty0``, ``vf_reg_tx0``), held in activation half
``vf_act_half``. V word address is ``(cb - vf_cb0) x 8 + slot``. The transform
reads one 4x4 window per cycle from the 16 banks (``act_rd_*``, a bank enable
low for pixels outside the tensor) and writes one V word for all 16 arrays per
cycle (``vb_wr_*``). ``vf_done`` pulses after the last V write has been
presented. Every ``xf_err_*`` report of a chunk arrives no later than its
``vf_done``. ``vf_ntiles`` and ``vf_ncb`` are at most 8, and a command with a
zero count is answered with ``vf_done`` alone. The data of a disabled bank is
ignored.

The transform takes the next command in the cycle after the last window of
the current one has been read, so windows of two chunks follow with one idle
cycle and their dones come in command order. The sequencer keeps at most two
fills in flight. The first V write of a command comes exactly SK_VF_WR_LAT (9)
cycles after it is taken. ``vf_near`` pulses once per command, exactly
SK_VF_NEAR (4) cycles before its last V write is presented (for a command
with a zero count, 4 cycles before the write it would have had last).

Both halves of the V buffer are single-port, so the reads of a chunk and the
writes of the fill into the same half must never overlap. The sequencer keeps
them apart by timing alone:

* A half is released at slot 1 of the last block of the chunk that reads it.
  The next fill into that half is taken 3 cycles after the slot at the
  earliest, so its first write comes one cycle after the block's last read.
* The first block of a chunk starts in the cycle after ``vf_near`` of its
  fill at the earliest. Its first read then comes two cycles after the fill's
  last write (SK_SPAD_WR_LAT).

With one kb per k-group a chunk of 8 cbs keeps the arrays busy for 64 cycles
and its fill also takes 64 cycles, so these two rules let the fill of every
chunk run under the array work of the chunk before it. Where the chunks of a
pass differ in size, the first chunk of the next pass is one cb larger than
the last chunk before it, which costs about 8 cycles per pass.

4.10 Accumulate issue (sk_seq, sk_spad, sk_xform, sk_cluster)
-------------------------------------------------------------

The sequencer issues one weight row and one (tile, block) per cycle. For block
n+1 row r it presents ``wt_rd_*`` in cycle t and ``wx_valid``/``wx_row`` = r in
cycle t + 2, aligned with ``wt_rd_data``. The weight transform presents the
transformed row on ``wrow_*`` SK_WX_LAT cycles after ``wx_valid``. Slot r of
block n is issued SK_WX_LAT cycles after row r of block n + 1: ``vb_rd_*`` in
cycle t + SK_WX_LAT and ``cl_in_*`` in cycle t + SK_WX_LAT + 2, aligned with
``vb_rd_data``. At the cluster input, row r of block n + 1 and slot r of block
n therefore arrive in the same cycle.

The tag ``cl_in_*`` gives the slot, the kb within the k-group, ``cl_in_first``
(first cb of the pass: write without reading), ``cl_in_swap`` (first slot of a
block: the shadow weights become active for this and the following slots),
``cl_in_last`` (last valid slot of the last block of the pass) and the
accumulator half. Accumulator address is ``slot x 8 + kb_local``. The issue can
pause between any two cycles (both streams together). The first block of a
stream is preceded by 8 cycles of weight rows alone.

The cluster writes each result into the accumulator (``acc_rd_*`` and
``acc_wr_*``) and pulses ``cl_pass_done`` when the write of the item tagged
last has been presented. The same address can come back 8 cycles later, so
the read-modify-write loop closes within 8 cycles. The accumulator word of
array p holds lanes 0 to 8 (lane 8 is the checksum lane) at ``[l x 32 +: 32]``
and the update count at bits 296:288. A first write stores count 1, and every
further write adds 1. A lane-relation report for an item comes up to 5 cycles after
its write, so the sequencer treats a pass's accumulate as clean 5 cycles after
``cl_pass_done``. The syndrome of a V parity report is the mask of the failing
channels.

4.11 Drain (sk_seq and sk_out)
------------------------------

``dr_*`` drains accumulator half ``dr_acc_half`` into staging half
``dr_stg_half`` for ``dr_ntiles`` slots and ``dr_nkb`` kbs, using parameter
half ``dr_par_half``. One (slot, kb) is read from all 16 arrays every 2 cycles
(``dacc_rd_*``, ``par_rd_*``), transformed and post-processed, and written to
staging word ``slot x 8 + kb_local``. After the last write the output unit
reads back every word written (``stg_ck_rd_*``). ``dr_done`` pulses when the
check has ended. A double error in the check, a lane relation failure in a
drained word or an update count differing from ``dr_cnt_expect`` is reported
on ``out_err_*`` before ``dr_done``. The parameter read of an item comes 5 cycles
after its accumulator read. ``dr_done`` comes one cycle after the last possible
report, and ``dr_ready`` returns the cycle after ``dr_done``. The syndrome of a
count fault is the count read from the word, that of a staging double error is
the word address, and that of the output-transform check is the low 32 bits of
the difference.

4.12 Scratchpad ports
---------------------

The scratchpad encodes every write and decodes every read. Single errors are
corrected and counted on ``corr_inc`` (corrections in one cycle, registered).
A double error in a read word raises ``sp_err_valid`` with the RAM's source
code, the half and an address, in the cycle its data is returned. The address
holds the bank or array in bits 31:24, the codeword within the word in bits
23:16 and the word address in bits 15:0. When several ports see a double error
in one cycle, the order is activation, V, weight, accumulate port, drain port,
staging write-out port and parameters, with the lowest bank or codeword first.
Double errors on the staging check port go only to ``stg_ck_rd_dbe``.
``corr_inc`` counts corrected codewords on every read port, 2 cycles after the
data. A low activation bank enable returns zero data, and the other ports hold
their last data when idle.

Each single-port half holds one encoded write for a cycle, so a read presented
in the cycle after a write goes first. A read of that same address is answered
from the held word. On the accumulator halves (1R1W) such a read returns the
old word, which the accumulate loop never needs. Each
half of a RAM is a separate macro. A half is used by at most one stage at a
time, so requests to one half never meet. The accumulator halves have one read
and one write port each. The read port of a half is taken by ``acc_rd_*`` when
``acc_rd_en`` names it and by ``dacc_rd_*`` otherwise. The staging halves have
one port each. A half is taken by ``stg_wr_*``, then ``stg_ck_rd_*``, or by
``stg_rd_*``.

4.13 Fault reports
------------------

``xf_err_*``, ``cl_err_*`` and ``out_err_*`` report a detected fault with its
source (array or unit), kind, slot and syndrome, in the cycle it is found. At most one
report leaves a unit per cycle. The output unit reports 2 cycles after
detection, in the order output transform, count, lane, lowest position first,
and drops a second fault found in the same cycle. The sequencer logs a report
with the tile of the slot and acts on it.
