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
                                            issue, commit and retire points,
                                            retry, refetch, stop
3 DMA                        sk_dma         AXI4 manager, read and write clients
4 Scratchpads                sk_spad        Every RAM, SECDED encode and error checks
5 Transform unit             sk_xform       Input transform, dense weight transform,
                                            checksum weights
6 Systolic cluster           sk_cluster     16 arrays with checksum columns,
                                            accumulate stage
7 Output unit                sk_out         Drain, A^T M A, post-processing,
                                            staging and its check
8 Sparse weight decoder      sk_sparse_dec  Weight streams into banks and lists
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
values fill one V half. A pass has n = ceil(CB / 8) chunks. In the dense build
their sizes differ by at most one cb (section 3.5 gives the sparse build's).
With q = floor(CB / n) and r = CB - n q, the first r chunks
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
A 1x1 block is 64 bytes. Its 8 rows are written one per cycle, as fast as the
arrays read them, so a streamed 1x1 pass loses only the setup and read
latency of each piece.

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

2.5 1x1 layers
--------------

A 1x1 layer (OP 2) runs the loop nest, passes, chunks, k-groups, pipeline and
retry of a 3x3 layer. The tile, the transforms and the drain differ, as listed
here.

A 1x1 tile is 4x4 output pixels. Tile (ty, tx) holds pixels (4 ty + dy, 4 tx +
dx) for dy and dx from 0 to 3, and array p = 4 dy + dx computes pixel (dy, dx).
There are TY = ceil(H / 4) by TX = ceil(W / 4) tiles, with Ho = H and Wo = W.
The patch of a tile is its own 16 input pixels, with no halo and no padding.
The patch of a region of w x h tiles is 4 w x 4 h pixels with origin (iy0, ix0)
= (4 ty0, 4 tx0), and its bank columns are w. The bank mapping of section 2.4
is unchanged, so every tile window reads all 16 banks at one address. The
region shape follows from CB by the same rule as for 3x3 layers:

=========  ===============  ==============  =========  ============
Shape      Tiles (w x h)    Pixels (w x h)  Bank cols  CB up to
=========  ===============  ==============  =========  ============
8X8        8 x 8            32 x 32         8          16
8X4        8 x 4            32 x 16         8          32
4X4        4 x 4            16 x 16         4          64
4X2        4 x 2            16 x 8          4          128
2X2        2 x 2            8 x 8           2          256
=========  ===============  ==============  =========  ============

The units treat a 1x1 layer as follows. ``cfg_conv1`` is high for OP 2.

==============  ===============================================================
Unit            1x1 operation
==============  ===============================================================
Sequencer       TY, TX, the region shape and ``cfg_bank_cols`` as above. A
                region fill is 4 w x 4 h pixels at (4 ty0, 4 tx0). The V fill,
                accumulate, drain and write-out commands keep their form, and
                the drain's expected update count is CB. No command timing
                assumes the drain's length. Error log entries name the tile
                (ty, tx)
Activation      ``af_rows`` and ``af_cols`` reach 32. A patch refetch rewrites
fill            the tile's 4 x 4 pixels at (4 ty, 4 tx), local origin (4 (ty -
                ty0), 4 (tx - tx0))
Weight fill     A (kb, cb) block is 64 bytes at WT_ADDR + (kb x CB + cb) x 64.
                Row r (section 4.6) holds the 8 weights of input channel ci,
                weight co in byte co of codeword 0. Codewords 1 to 8 hold zero
                data
Input           The window of a slot starts at local pixel (4 (ty - ty0),
transform       4 (tx - tx0)). V of array p is pixel (dy, dx), sign-extended to 11
                bits with its parity, and zero outside the tensor. The sum
                check compares the sum of the 16 V values of a channel with the
                sum of the 16 decoded pixels (s = (1, 1, 1, 1)). Latencies are
                those of section 4.9
Weight          Column j of every array is weight co = j of the row,
transform       sign-extended to 12 bits. The checksum weight of every array
                is the sum of the 8 weights, formed from the row's codewords on
                the independent path. SK_WX_LAT is unchanged
Cluster         Unchanged. Lane j of accumulator word ``slot x 8 + kb_local``
                of array p is pixel p of the slot's tile, channel 8 kb + j
Drain           One (slot, kb) every 8 cycles. Y = M, with no A^T M A and no
                divide. Staging word ``(slot x 8 + kb_local) x 4 + dy`` holds
                pixels dx = 0 to 3 of tile row dy, channel j of pixel dx at
                byte 8 dx + j, so a pass of 8 slots and 8 kbs fills all 256
                words of a half. The output check compares the sum of the 8
                channels entering post-processing with the sum of the 8 data
                lanes of the same array, at full width. The lane and count
                checks are those of 3x3 layers. Each staging word is read
                back between the drain's writes (section 4.11)
Write-out       Pixel (4 ty + dy, 4 tx + dx) of a slot is written from staging
                word ``(slot x 8 + kb_local) x 4 + dy``, bytes 8 dx to 8 dx + 7,
                where it lies below Ho and Wo
==============  ===============================================================

2.6 Sparse build
----------------

The sparse build (``sk_top`` with SPARSE = 1, file list ``rtl/sk_sparse.f``)
has no dense weight store and no weight transform. Every layer, 3x3 with WFMT 1
and 1x1 with WFMT 0, runs on per-array block lists and weight banks that the
sparse decoder (``sk_sparse_dec``) fills once per k-group. The other units are
those of the dense build, with the changes below.

A sub-block is 4 tiles, a 2x2 square in Z-Morton order, so a pass uses slots 0
to 3. The loop nest, outermost first, is k-group, region, sub-block, chunk.
The k-group rule is that of section 2.1. The banks hold one k-group, so the
next k-group is loaded only when every pass of the current one has committed.
Its parameters are fetched by the weight fill as in a streamed dense layer
(``wf_rows`` = 0, ``wf_par`` = 1).

Array r holds a list of up to 64 blocks and a bank of 256 words for the
k-group. Block n of the list has its 8 rows in bank words 4 n to 4 n + 3, where
word 4 n + q holds row q in bits 95:0 and row q + 4 in bits 191:96. The fields
of a list entry are listed below.

=====  ========  ==============================================================
Bits   Field     Meaning
=====  ========  ==============================================================
11     GUEST     0: position r (home); 1: position (r - 1) mod 16 (guest)
10:8   KB        kb within the k-group
7:0    CB        cb of the block; its chunk is CB / 8
=====  ========  ==============================================================

Entries are in order of chunk, then kb, then cb, then position. The entries of
one chunk are therefore contiguous, and an array can have none in a chunk. In
a 1x1 layer every (kb, cb) block of the k-group is written to every array, as
a home block, with weight (ci, co) sign-extended to 12 bits in column co of row
ci. Every array then holds the same list.

For each chunk every array walks its own entries. A block takes 4 cycles: its
4 bank words are read in consecutive cycles, row q goes to the array's first
load port at once and row q + 4 to its second port 4 cycles later, and the
block's 4 slots follow its reads by 4 cycles, so the reads of the next block
overlap them. The V of a slot comes from the array's home or guest V RAM at
``cb mod 8 x 4 + slot``. The arrays meet when every array has issued its last
block of the chunk, and the next chunk can start in the cycle after.

The accumulator word of a home block of slot s is ``s x 8 + kb``, and that of
a guest block ``(s + 4) x 8 + kb``. The first block of each (kb, guest) in a
pass writes without reading. The decoder counts the entries of each (array,
kb, guest), and the drain takes these counts as the expected update counts. A
word whose expected count is 0 is read as zero. The drain of (slot s, kb)
reads the home and the guest words of all arrays and forms position p's M as
the home word of array p plus the guest word of array (p + 1) mod 16.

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

A failure found in the drain stage on data that is still held repeats the
drain of its pass. Any other failure reruns the uncommitted passes from the
commit point. Section 3.1 describes both, and neither rewrites a committed
pass.

3.1 Retry
---------

Every pass in flight keeps its own record in the sequencer's ring of 16: its
loop indices, its halves, a failure count of 0 to 3 and a flag that marks it
charged in the current attempt. Every fault report names the pass it belongs
to exactly (section 4.13). The first report for a pass in an attempt charges
it one failure, and later reports for it in the same attempt are logged only.
An attempt ends at a rewind, or for a repeated drain when the drain command
is raised again. A pass's count clears only when that pass commits, so every
pass gets at most two retries whatever the other passes in flight do.

A drain that ends with a failure of the drain stage alone charged to its
pass does not commit it. The same drain command is then raised again, which
drains the held accumulator half into the same staging half and ends in a
new staging check. The failures of the drain stage alone are a lane relation
or output-transform report on the drained words, a staging double error
found by the staging check and a lost drain (section 3.4). The pass stays at
the commit point, and the passes behind it keep their V fills and the
accumulate of the next pass into the other accumulator half goes on. No
rewind takes place and no quiet time is waited. Drains therefore always run
at the commit point, and passes still commit in order.

An update count failure or an accumulator double error on the drain port
means that the accumulated data is wrong or lost, so it reruns the pass from
the commit point. A parameter double error also reruns the pass, because its
refetch takes the weight fill port, which the fill walk can hold for the
next k-group while the other passes run on.

A failure that is not the third of its pass and not of the drain stage alone
starts a recovery. The steps are listed below.

1. Nothing new is issued: no V fill, drain, accumulate item, activation or
   weight fill, and the pass walk pauses. Committed passes keep writing.
2. A V fill or drain command already raised is taken and finished. A drain
   that ends with no failure charged to its pass commits that pass, so the
   commit point can still advance. A RAM double error is charged to its own
   pass alone (section 4.13), so it never holds back the commit of a drain
   of another pass.
3. When the V fill, the drain and the accumulate issue are idle and the
   cluster has had no item for 64 cycles, every report of the attempt has
   arrived. The refetches below are then made, one after the other.
4. The rewind returns the V fill, accumulate issue and drain pointers to the
   commit point, drops every filled V half and every accumulate result of an
   uncommitted pass, and clears the charged flags. The passes run again from
   their records. Their activation and weight halves are still held, because
   those halves are released only at commit.

Every rerun refills V from chunk 0 of the commit point, so a held V half is
never reused (a later chunk can have replaced it, and a bad V word with good
ECC would fail on every rerun). The accumulate of a chunk can start on
``vf_near``, before the checks of its fill have ended (section 4.9), so a V
fill failure can be reported after its pass has begun to accumulate. It is
handled like any other failure of the pass. The refetches made in step 3 are
listed below.

=============================  ==============================================
Double error in                Refetch before the rewind
=============================  ==============================================
Activation RAM                 The 4 x 4 input patch of the tile whose window
                               read the word, all channels, into the held
                               activation half
Weight RAM, resident k-group   The (kb, cb) block that holds the failing row,
                               576 bytes, into its 8 rows of the held half
Weight RAM, streamed rows      None, because the rerun streams the rows of
                               its pass again
Parameter RAM                  The k-group's parameters into the held
                               parameter half
=============================  ==============================================

The activation refetch reads whole pixels, because the DMA packer writes
whole pixels. A patch of one cb would need a run type of its own. The block
of a failing weight row is block b = r / 8 of its half, where r is the row
in the report's syndrome. The k-group's rows are stored in DRAM order, so
the refetch is a fill of one block with ``wf_kb0`` = kb0 of the pass,
``wf_cb0`` = b and ``wf_row0`` = 8 b (section 4.6). A weight block and a
parameter refetch count as one kind, so when both are found in one attempt
the second is refetched in the next attempt.

The rows of a streamed pass (section 2.3) are released as they are read, so
a rerun must stream them again. A rewind of a streamed layer waits until the
DMA's weight client is idle. It then restarts the piece sequence as at job
start, with the piece fetch at cb 0 of the commit point (``st_ptr_reg`` and
``st_cb0_reg`` in sk_seq_fill) and the piece counts of the fetch
(``st_seq_reg``, ``st_done_seq_reg``) and of the issue (``next_st_seq_reg``,
``st_rel_reg``) at zero. Pieces fetched for later passes are dropped and
fetched again in pass order. The parameters of a streamed layer stay in the
k-group's held half and need no refetch.

The third failure of one pass stops the job (section 3.2) with status FAULT
and the source of the report that charged it as suspect. A double error in a
staging word read for the write-out also stops the job with FAULT, because
the word passed its check and its pass has committed, so the pass cannot be
retried.

The scratchpad reports one double error per cycle (section 4.12), so a
double error on the drain port can go unreported when another port reports
in the same cycle. The drained word then fails the lane relation or the
update count in the drain. A lane failure repeats the drain, which reads the
same word again, so such a word stops the job with FAULT after three
attempts rather than being recovered by a rerun. It is listed as a known
issue.

The cost of a failure depends on the stage in which it is found, as listed
below.

=============  ========================  ==================================
Found in       Failures                  Action and cycles lost
=============  ========================  ==================================
V fill         Input-transform check,    Rerun: the accumulate progress of
               input address check,      the passes in flight, the quiet
               activation double error,  time and a V fill, plus the patch
               lost V fill               refetch
Accumulate     Lane relation, V parity,  Rerun: the failing pass's
               tag parity, V, weight or  accumulate progress, the quiet
               accumulator double error  time and a V fill, plus the block
                                         refetch for weights
Drain, data    Lane relation or output-  Drain repeat: one drain and its
held           transform check on the    staging check (about 200 cycles
               drained words, staging    for a dense 3x3 pass), hidden
               double error in the       under the next pass's accumulate
               check, lost drain         unless that pass ends first
Drain, data    Update count, drain-port  Rerun: the failing pass's whole
lost           accumulator double        accumulate, the next pass's
               error, parameter double   progress, the quiet time and a V
               error                     fill, plus the parameter refetch
=============  ========================  ==================================

3.2 Stop
--------

A stop (a third failure, a staging double error in a committed pass, a bus
error, ABORT, the stall bound or a lost walk or stray DMA end of section
3.4) issues nothing new and
discards every uncommitted pass. Committed passes finish their writes. The
job ends when every outstanding transaction has been answered. A timeout
ends the job at once.

The sequencer keeps a job-open flag from the job's acceptance to its
``done_valid``. Its idle state with the flag set means that the state was
lost, and the sequencer then enters the stop state. The stop record is set
to FAULT with suspect 26 when the job is accepted, so a stop that no cause
has recorded ends as a sequencer fault and never as OK. While the
sequencer is idle with no job open it holds ``unit_clear`` high. This keeps
the output unit's drain loop, the input transform's issue loop, the DMA read
clients and the DMA write client idle, so a state flipped during a job
cannot outlast it. The DMA's bus engines finish only what the bus is owed
and drop the answers of the ended job (section 4.8). The registers take
``done_valid`` in any busy job state, so a flipped job state still meets the
end of its job.

3.3 Address and tag checks
--------------------------

The data checks of the pass pipeline see wrong data, but not right data
moved to the wrong place. The addresses and tags that route data are
therefore checked on their own. Each parity is formed where its value is
first computed and checked where the value is used, so a flip in any
register between the two is seen. The checks are listed below.

==============================  ==========================================
Register                        Check
==============================  ==========================================
V fill command held by the      Parity formed when the command is taken,
input transform                 checked in every cycle until the chunk's
                                last V write
Window issue counters (slot,    The V writes of a chunk are counted and
cb)                             compared at the last write with
                                ``vf_ntiles`` x ``vf_ncb``, kept per V half
                                when the command is taken, and a V write
                                into a half with no chunk in flight fails
Tile select (cb, tile offset    Parity formed with the registers, checked
and patch origin)               as the window rows and columns are formed,
                                the failure carried to the bank requests
Window rows and columns         Parity formed with the registers, checked
(enables and offsets)           as the bank requests are formed
Window rotation                 Parity formed with the rotation, carried
                                with it to the window unmux and checked
                                there
Activation read request (bank   Parity per bank formed with the request,
enable and address)             checked as it is presented to the bank
Activation read half            An inverted copy carried with the window,
                                checked with the bank requests
V write enable, address and     Parity formed from the issue counters,
half                            carried with the window, checked at the
                                write
Accumulate tag (first, last,    Parity formed at the cluster input,
half, slot, kb, pass)           carried through the cluster's tag delay,
                                checked at the accumulator read request
                                and at the add
Accumulator write request       Parity formed from the checked add-stage
(half, address, pass)           tag, checked at the write
Drain command held by the       Parity formed when the command is taken,
output unit                     checked until the last accumulator read
                                or check read is issued
Drain loop counters (slot, kb)  Every position used must lie inside the
                                pass, and the last item must come after
                                exactly ``dr_ntiles`` x ``dr_nkb`` items
Drain accumulator and           Parity formed with the request, carried
parameter read addresses        with it, checked as it is presented
Drain item tag (slot, kb,       Parity formed at the accumulator read,
last, channel mask)             carried through the output transform and
                                post-processing, checked at the staging
                                write
Drain output rows               The rows of every item must leave
                                post-processing in order, 0 to 1 (0 to 7
                                for 1x1 layers)
Staging write address           Parity formed from the checked tag,
                                checked at the write
==============================  ==========================================

The checks of the input transform apply to 1x1 fills unchanged.

A failure is reported with kind 7 (address or tag parity). The input
transform reports with source 22 and a syndrome that holds the failing bank
requests in bits 15:0, the V write parity in bit 16, the V write count in
bit 17, the command parity in bit 18, the read half in bit 19, the tile
select and window rows and columns in bit 20 and the window rotation in bit
21. A failure of the tile select or window stages is reported with the slot
of its window, in the cycle a bank request failure of that window would be.
The rotation is checked on its own because the 1x1 sum check adds every
pixel of the window with weight +1, so it cannot see pixels exchanged
between arrays. A bad command is reported once per chunk. Two V fills can be
in flight, so every
report of the input transform, and the slot of every activation read, carries
the V half of its fill as a tag (``xf_err_tag``, ``act_rd_tag``). The
sequencer charges the older fill in flight when the tag equals the V half of
the next ``vf_done`` and the newer one otherwise. The accumulate stage reports with source 25, the slot and pass read
from the failing tag itself, and a syndrome that holds the read request
check in bit 0, the add check in bit 1 and the write check in bit 2. A flip
in the pass field can charge another pass than the item's. The recovery
does not depend on it, because every rewind reruns all uncommitted passes,
and the record of a pass that is not in flight is cleared when it is next
written. The output unit reports with source 23, the slot of the failing
field where it has one and the drain's own slot otherwise, and a syndrome
that holds the command check in bit 0, the drain loop in bit 1, the read
addresses in bit 2, the item tag in bit 3, the row order in bit 4 and the
staging write address in bit 5. It reports once per drain.

A flipped count must not keep a unit busy, because the recovery waits for
the V fill and the drain to finish. The input transform's window loops
therefore also end at slot 7 and cb 7, and the drain loop at slot 7 and kb
7, whatever counts they hold. A drain whose last write does not come within
48 cycles of its last accumulator read ends with a drain loop report. A V fill with a count of 0 or above 8 issues
at most 64 windows and is reported by the command check.

3.4 Progress check
------------------

The recovery and the stop wait until every V fill and drain command has been
answered, so a unit that loses the end of a command would hold the job
forever. A flip that clears the input transform's issue state or its
last-window marker, or that moves the output unit's state, can do so. The
sequencer therefore bounds every answer. A V fill that has been taken, or a
drain that has been raised or taken, and is not answered within
SK_DONE_BOUND (1,024) cycles counts as lost. The transform and the output
unit read and write only halves that the command already owns and never wait
on the bus, so the bound counts every cycle. It lies above the longest legal
wait, a 1x1 drain of 64 items at 8 cycles with its staging check, about 800
cycles.

A lost answer is reported with source 26 and kind 7, syndrome 1 for a V fill
and 2 for a drain, and charged to the pass of the command. The command is
then taken as answered. A lost V fill reruns the passes from the commit
point, and a lost drain is repeated (section 3.1). A drain command that was
never taken is withdrawn and raised again. A done that comes with no
command of its kind in flight is ignored, so a late done cannot end a later
command.

An output unit that takes no drain again makes every attempt wait out the
bound, so the third attempt stops the job with FAULT and source 26 as
suspect, within 3 x 1,024 cycles plus the stop bound of the interface
specification. The bound also runs during a stop, so a stop never waits for
a lost answer. A drain starts only after every V fill of its pass has ended,
so that a pass whose V fill lost its done cannot commit with checks of that
fill outstanding.

A unit that loses its state outside these commands (the pass walk, the
recovery steps, a DMA client) can leave the sequencer waiting with nothing
in flight that a bound covers. The sequencer therefore also bounds the job
itself. When it neither commits nor retires a pass and stays in one state
for 131,072 cycles with ``bus_wait`` low, a running job stops as for a third
failure with suspect 26, and a stop that has not ended ends with its
recorded status in a cycle with ``bus_wait`` low. ``bus_wait`` is the DMA's
registered flag of a read or write outstanding on the AXI4 manager or an
address or data VALID offered there. The cycles in which the job waits on
the memory are therefore left to TIMEOUT, and a stop ended by the bound
leaves no transaction of the job in flight, apart from a burst address that
the write client offers in the status cycle itself, which BUS_BUSY then
covers. Between two commits a legal job
spends only the array, transform and decoder work of its passes off the bus,
far below the bound. The stall counter is cleared by every state change,
commit and retire, holds while ``bus_wait`` is high, and is not run while
idle or after a timeout. Bus beats do not clear it, because ``bus_wait``
covers every DMA client: the beats of one client say nothing of a unit that
has lost its state, and the count kept across the waits reaches the bound
once the traffic behind that unit has ended.

Two losses of state are found without waiting for the stall bound. The pass
walk keeps the tile-kb count that the current region owes, its area times
the kbs walked over it (all kbs in the dense build, the k-group's in the
sparse build), and every pass pushed pays its tile count times its kb
count. A region that is left with a balance other than zero, a walk over
the layer (once per k-group in the sparse build) whose regions do not add up
to the layer's tiles, or a walk that is idle while the job runs and before
its last region, reports ``lost``.
The sequencer also checks each DMA end against the commands taken. An
activation or weight fill done with no fill of that port in flight, a
staging read end with no write-out outstanding and a retirement with no
read end outstanding are dropped, because the client ran without a
command. Each of these stops a running job as for a third failure with
suspect 26 and no log entry. A stray done that a refetch takes in place of
its own is found when the real done arrives.

The staging check read address of the output unit carries no parity. A flip
there reads back another word of the pass, or a word outside it, so one
word goes unchecked for a double error or a correct pass is rerun, and no
output is changed.

3.5 Sparse sequencing
---------------------

In the sparse build the sequencer walks the k-groups outermost and, within
each, the regions in Z-Morton order, so every region is filled once per
k-group. A sub-block is an aligned 2x2 square of the region's Z order (codes 4
m to 4 m + 3). An edge square holds only the tiles that exist, in slots in Z
order. V fills take fixed chunks of 8 cbs (``vf_cb0`` = 8 j).

Each k-group has one parameter fill and one decoder load (``sd_*``, with
``sd_first`` for the job's first k-group). A load is raised when the previous
load has ended and every pass of the previous k-group has committed, and the
k-group is ready when both its fill and its load are done. There is no weight
streaming in the sparse build.

One chunk command (``sw_*``) is raised per pass and chunk. It waits until at
most one command is open, for its k-group to be ready, for its V half
(``vf_near``) and for its pass to be less than two passes past the commit
point. Up to two commands are open, the one the arrays run and the one that
waits in the cluster, and the done bound of section 3.4 runs on the older. A
command raised but not yet taken is withdrawn when the sequencer leaves the
run state, because a rewind or the job end follows.

Every command carries a one-bit tag (``sw_tag``) that toggles with each
command taken, and its ``sw_done`` returns the tag (``sw_done_tag``). The
sequencer compares the returned tag with that of its oldest open command and
acts as listed below, so that one fault gives one log entry. A loss is
reported with source 26 and syndrome 3 and charged to the pass of the older
command.

==========================================  ===================================
Event                                       Action
==========================================  ===================================
Done with the oldest command's tag          The oldest command is answered
Done with the other tag, two commands open  The older command was dropped. It
                                            is reported lost, and both
                                            commands are closed
Done with the other tag, one command open   The done is stale. The open
                                            command is reported lost and held
                                            open, its next done closes it
                                            whatever the tag, and no command
                                            is raised until it closes
No done within SK_DONE_BOUND cycles of the  The oldest command is reported
oldest command                              lost, and every open command is
                                            closed
Done with no command open                   Ignored
==========================================  ===================================

A loss that meets a lost V fill or drain report in the same cycle is
reported in the next cycle, with the pass it had. The recovery then waits
until no command is open and the quiet time has passed, and rewinds to the
commit point, which the pass of the younger command is behind. A dropped
last chunk cannot let its pass commit, because the done of the next command
is compared 2 cycles after that command's last bank read, long before its
``cl_pass_done`` (25 cycles later) could start a drain. The tag is cleared
only by reset, so the first command after a rewind or a job start never
shares the tag of the last command taken before it.

A load that ends with ``sd_err`` stops the job with status 0x07 (BAD_WEIGHTS)
and no suspect, log entry or ERR_ADDR change. V, weight bank and block list
double errors are charged to ``cl_rd_pass``. A weight bank or block list
double error sends ``sd_again`` in step 3 of the recovery, after the other
refetches and before the rewind. The decoder then rebuilds only the failing
lists, reads only the failing block again, or reloads the k-group (section
4.14). A chunk command that is not
answered within SK_DONE_BOUND cycles is a lost command (source 26, syndrome
3). The arrays read only the banks, lists and V halves for a chunk, so this
bound counts every cycle. A decoder load that is not taken or does not end
within 16,384 cycles with ``bus_wait`` low (section 3.4) is lost as well
(syndrome 4). The cycles in which the load waits on the memory are not
counted, and a legal load spends at most about 4,096 cycles off the bus, its
bank writes when every block goes to one array. A lost load is charged to the
pass at the commit point. The recovery takes the reload only from a ready
decoder, after the lost load has ended or been dropped, and rewinds only
after the reload has ended, because the rerun reads the banks and lists that
the reload writes. A reload that the decoder drops, leaving it ready, is
found again after the rewind. A decoder that stays busy through the load
bound while the recovery waits to take or end its reload stops the job as for
a third failure with suspect 26, and the stop flushes the decoder.

4 Interfaces
============

4.1 Conventions
---------------

A command interface (``x_valid``, ``x_ready`` and fields) transfers when both
are high. The fields are held while valid is high. The unit answers each
command with a one-cycle ``x_done`` pulse, in command order, and accepts the
next command only after it has answered the previous one unless stated
otherwise. A RAM request presented in cycle t returns its data in cycle t +
SK_SPAD_RD_LAT (2), decoded, or as the stored codewords on the ports of
section 4.12 that pass them on. A write presented in cycle t is seen by a read presented in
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
derived (section 2). ``cfg_pad`` is 1 for OP 1, and ``cfg_conv1`` is 1 for OP 2
(section 2.5). ``cfg_bank_cols`` is 2 to 8 and 4 bits wide.

4.3 Job (sk_regs and sk_seq)
----------------------------

``job_valid`` with the 512-bit descriptor ``job_desc`` hands over a descriptor
that has passed every check. ``job_ready`` is high while the sequencer is idle.
The sequencer ends every job with one ``done_valid`` pulse carrying
``done_status``, ``done_err_addr`` (bus errors) and the suspect source.
``job_abort`` is a one-cycle pulse from a write of CTRL.ABORT while a job runs.
``log_valid`` pushes one error log entry. ``busy_pulse`` is high in every cycle
in which the arrays take a valid (tile, block) pair (``cl_in_valid``).
``unit_clear`` is high while the sequencer is idle and no job is open
(section 3.2). It rises in the cycle after ``done_valid`` and falls two
cycles after the next job is accepted, long before its first command.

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
pixels (at most 18 x 18 for a 3x3 layer and 32 x 32 for a 1x1 layer, so
``af_rows``, ``af_cols``, ``af_ly0`` and ``af_lx0`` are 6 bits wide). A region
fill covers the region's patch (sections 2.1 and 2.5) and is clipped by the
DMA, not the sequencer. The DMA reads the pixels of the patch that lie in the
input tensor, zero-fills channels C to 8 CB - 1, and writes every word (pixel,
cb) through ``act_wr_*`` with the mapping of section 2.4, up to 16 words per
cycle in distinct banks. ``af_done`` pulses when the last word has been
presented to the scratchpad. ``af_ly0`` and ``af_lx0`` are the half's local
pixel at the patch origin. They are 0 for a region fill. A refetch sets them
to rewrite one tile's 4 x 4 patch in a held half (section 3.1). The sequencer
issues a region fill only for a released half. The fill of a C with 8 CB a
multiple of 32 must sustain 32 bytes per cycle.

4.6 Weight fill (sk_seq and sk_dma)
-----------------------------------

``wf_*`` fills weight half ``wf_half`` from row ``wf_row0`` with cbs
``wf_cb0`` to ``wf_cb0 + wf_ncb - 1`` of kbs ``wf_kb0`` to ``wf_kb0 + wf_nkb -
1`` when ``wf_rows`` is set, and parameter half ``wf_half`` with the channels
of those kbs when ``wf_par`` is set. The sequencer sends the kinds of fill
listed below. A streamed layer sends the parameter fill in place of the
k-group fill, and the two refetches of section 3.1 rewrite part of a held
half.

==========  ======  ========  ======  =======  ======  =======  =============
Fill        wf_cb0  wf_ncb    wf_nkb  wf_rows  wf_par  wf_row0  Halves
                                                                alternate per
==========  ======  ========  ======  =======  ======  =======  =============
K-group     0       CB        n_kb    1        1       0        k-group
Parameters  0       0         1       0        1       0        k-group
Piece       64 j    up to 64  1       1        0       0        piece
Block       b       1         1       1        0       8 b      held half
refetch
Parameter   0       0         n_kb    0        1       0        held half
refetch
==========  ======  ========  ======  =======  ======  =======  =============

The blocks of one fill are contiguous in DRAM from WT_ADDR + (wf_kb0 x CB +
wf_cb0) x 576, because a fill covers either whole kbs or part of one kb. A
block refetch names block b of its k-group's half as cb b of kb kb0, which
gives the same address for any b below n_kb x CB. Row r of the half (r =
``wf_row0`` + ((kb - wf_kb0) x wf_ncb + cb - wf_cb0) x 8 + ci) holds the 72
bytes of input channel ci of block (kb, cb), byte 0 in bits 7:0, so filter co
tap t is byte co x 9 + t. Parameter word kb - wf_kb0 holds channels 8 kb to 8
kb + 7, channel j at bits ``[j x 70 +: 70]`` as {shift[5:0], mult[31:0],
bias[31:0]} (bias in the low bits). Channels at or above K are written as zero
and not read. ``wf_done`` pulses when the last row and parameter word have
been presented. The DMA runs one weight fill at a time, so each ``wf_done``
belongs to the last fill taken. K-group fills go first when both kinds are
ready.

With ``cfg_conv1`` a block is 64 bytes, and the blocks of a fill start at
WT_ADDR + (wf_kb0 x CB + wf_cb0) x 64. Row r then holds the 8 bytes of input
channel ci in codeword 0, weight co in byte co, and zero data in codewords 1
to 8, which the scratchpad encodes with valid check bits. The commands, row
numbers, pieces and refetches are those of a 3x3 layer. The DMA writes one
row per cycle, so a 1x1 fill takes 8 cycles per block while the bus delivers
a block in 2.

4.7 Write-out (sk_seq and sk_dma)
---------------------------------

``wo_*`` writes a committed pass from staging half ``wo_stg_half``. It carries
the pass's tile count, the (ty, tx) of each slot, the first kb of the k-group
and its kb count. Staging word ``slot x 8 + kb_local`` holds the 4 pixels of
the tile for channels 8 kb to 8 kb + 7, pixel p = 2 dy + dx at bytes ``8 p`` to
``8 p + 7``, channel j at byte ``8 p + j``. For every slot and every pixel with
y = 2 ty + dy below Ho and x = 2 tx + dx below Wo the DMA writes the bytes of
channels 8 wo_kb0 to min(K, 8 (wo_kb0 + wo_nkb)) - 1 to their NHWC addresses
with byte strobes.

A 1x1 slot (``cfg_conv1``) holds 16 pixels, y = 4 ty + dy and x = 4 tx + dx.
The DMA writes it as up to four rows. Row dy takes the bytes of pixel dx from
bytes ``8 dx`` to ``8 dx + 7`` of staging words ``(slot x 8 + kb_local) x 4 +
dy``, one word per kb. Rows at or below Ho are skipped, and pixels at or right
of Wo carry no strobe, as for 3x3 layers. The channel range is the same. ``wo_read_done`` pulses when the last staging word of the
pass has been read (the staging half is then free) and ``wo_retired`` when the
last write response of the pass has arrived. The DMA can accept the next
write-out command after ``wo_read_done``; both pulses come in command order.
The write client leaves idle only with a command held, so a state that
leaves idle without one returns the next cycle, before any staging read.

4.8 DMA stop, errors and idle
-----------------------------

While ``dma_stop`` is high the DMA abandons its read clients: it issues no new
read address, accepts and drops read data still arriving, and sends no
``af_done`` or ``wf_done`` for abandoned work. The write client is not affected.
During a stop the sequencer sends write-out commands only for committed passes,
and write bursts already started always finish with their data. When a stop or a recovery begins, the
sequencer withdraws an ``af_*`` or ``wf_*`` command of the fill walk that has
not been taken (the DMA holds its ready low during a stop). A V fill or drain command already raised is held until it
is taken and is then finished. ``wo_valid`` is withdrawn only at a timeout.
``dma_idle`` is high when no transaction is outstanding and no client is
busy. A SLVERR or DECERR on a data read or write gives one ``bus_err_valid``
pulse with the response code and the burst address. ``bus_timeout`` pulses
when the timeout of section 6.4 of the interface specification fires.

A timeout, and ``unit_clear`` (the end of the job), abandon the read
clients, the write client and the write bus engine. No address is offered
anew, and a write piece sends only the data beats of the burst addresses it
has already offered, so the second burst of a piece split at 4 KB is dropped
if the first was offered alone. Read data and write responses still owed
are accepted and dropped, with no ``af_done``, ``wf_done``, ``wo_retired``
or ``bus_err_valid``. ``bus_busy`` is high from the timeout, or from
``unit_clear`` while a client read or a write is outstanding or a write
VALID is offered, until all of them have been answered. Descriptor reads
count only after a timeout, because at ``unit_clear`` they belong to the
next job. ``bus_wait`` is high in the cycle after one in which a read or
write is outstanding or an AR, AW or W VALID is offered.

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
zero count is answered with ``vf_done`` alone. The banks return codewords
(``act_rd_data``, 72 bits per bank), which the transform decodes. The data of
a disabled bank is ignored. ``act_rd_slot`` (to the sequencer as
``xf_act_slot``) is the slot of the window whose activation data returns in
the cycle, so that an activation double error names its tile. ``act_rd_tag``
(``xf_act_tag``) and ``xf_err_tag`` give the V half of the fill that the
returning window or the report belongs to (section 3.3).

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

A 1x1 fill (``cfg_conv1`` high) runs the same pipeline with the same
latencies, commands and reports. The window of slot s starts at local pixel
(4 (ty - ty0), 4 (tx - tx0)) of the region, with tile coordinates from the
command and no padding. Its 16 pixels are therefore read from the 16 banks at
one address, window column b of every row coming from bank column (b + cb)
mod 4. A bank enable is low for a pixel at or beyond H or W. The pixels pass
through the two transform stages unchanged, so V of array p = 4 dy + dx is
pixel (dy, dx) sign-extended to 11 bits, with its parity. The sum check adds
the 16 decoded pixels of each channel with weight +1 and compares the result
with the sum of the 16 V values. ``cfg_bank_cols`` is 4 bits wide, because a
1x1 region of 8 tiles has 8 bank columns.

4.10 Accumulate issue (sk_seq, sk_spad, sk_xform, sk_cluster)
-------------------------------------------------------------

The sequencer issues one weight row and one (tile, block) per cycle. For block
n+1 row r it presents ``wt_rd_*`` in cycle t and ``wx_valid``/``wx_row`` = r in
cycle t + 2, aligned with ``wt_rd_data``, the row's nine codewords. The weight transform presents the
transformed row on ``wrow_*`` SK_WX_LAT cycles after ``wx_valid``. Slot r of
block n is issued SK_WX_LAT cycles after row r of block n + 1: ``vb_rd_*`` in
cycle t + SK_WX_LAT and ``cl_in_*`` in cycle t + SK_WX_LAT + 2, aligned with
``vb_rd_data``. At the cluster input, row r of block n + 1 and slot r of block
n therefore arrive in the same cycle.

One row tag (``wrow_valid`` and ``wrow_idx``) serves the data and checksum
columns of every array. A wrong tag would drop a row or load it, checksum
weight included, into another PE row, and the lane relation would still hold.
The tag therefore travels through the weight transform with a Hamming code of
three check bits and is corrected at the output, so a single flip anywhere in
its pipeline leaves ``wrow_*`` unchanged. This costs 12 registers and needs no
port or report path. A correction is neither reported nor counted, so a
permanent fault in one tag bit stays masked.

For a 1x1 layer the weight transform takes the 8 weights of the row from
codeword 0, weight co in byte co. Column j of U is weight j sign-extended to
12 bits in all 16 arrays, and every array's checksum weight is the sum of the
8 weights. U and the checksum weights pass through the registers of the 3x3
stages, so SK_WX_LAT is unchanged, and the checksum weights are formed on
their own path from the decoded row, as for 3x3 layers. Codewords 1 to 8 are
read and checked as usual, so a double error in any of the nine is reported
by the scratchpad as for a 3x3 row, although only codeword 0 is used.

The tag ``cl_in_*`` gives the slot, the kb within the k-group, ``cl_in_first``
(first cb of the pass: write without reading), ``cl_in_swap`` (first slot of a
block: the shadow weights become active for this and the following slots),
``cl_in_last`` (last valid slot of the last block of the pass), the
accumulator half and ``cl_in_pass``, the index of the pass's record in the
sequencer's ring. The cluster carries the pass index with every item to its
reports (``cl_err_pass``) and gives the pass of the accumulator read whose
data returns in the cycle on ``cl_acc_pass``. Accumulator address is ``slot x 8 + kb_local``. The issue can
pause between any two cycles (both streams together). The first block of a
stream is preceded by 8 cycles of weight rows alone.

In each array the swap tag of row i reaches data PE (i, j) i + j cycles after
the cluster input, through the row's skew and the PEs before it. The
checksum PE of the row takes its swap from a separate 15-stage chain at
stage i + 8, the same cycle, and never from the data PEs. A flip in either
path therefore moves the swap of the data columns or of the checksum column
alone. A cleared swap leaves those columns on the block before, and a made
swap loads the block after where its row is already in the shadow, so the
lane relation fails in both cases or the flip changes nothing.

The cluster writes each result into the accumulator (``acc_rd_*`` and
``acc_wr_*``) and pulses ``cl_pass_done`` when the write of the item tagged
last has been presented. The same address can come back 8 cycles later, so
the read-modify-write loop closes within 8 cycles. The accumulator word of
array p holds lanes 0 to 8 (lane 8 is the checksum lane) at ``[l x 32 +: 32]``
and the update count at bits 296:288. A first write stores count 1, and every
further write adds 1. A lane-relation report for an item comes up to 5 cycles after
its write, so the sequencer starts the drain of a pass no earlier than 5
cycles after its ``cl_pass_done``. The syndrome of a V parity report is the mask of the failing
channels. Tag parity reports (section 3.3) come earlier than the lane report
of the same item.

4.11 Drain (sk_seq and sk_out)
------------------------------

``dr_*`` drains accumulator half ``dr_acc_half`` into staging half
``dr_stg_half`` for ``dr_ntiles`` slots and ``dr_nkb`` kbs, using parameter
half ``dr_par_half``. One (slot, kb) is read from all 16 arrays every 2 cycles
(``dacc_rd_*``, ``par_rd_*``, the accumulator word as its ten codewords),
transformed and post-processed, and written to
staging word ``slot x 8 + kb_local``. After the last write the output unit
reads back every word written (``stg_ck_rd_*``). ``dr_done`` pulses when the
check has ended.

A 1x1 drain (``cfg_conv1``) reads one (slot, kb) every 8 cycles. The item
leaves the output transform as eight rows, row r holding pixels 2 r and 2 r +
1 (arrays 2 r and 2 r + 1) for the 8 channels, with Y = M. The 16
post-processing lanes of 3x3 layers take one row per cycle. Rows 2 dy and 2 dy
+ 1 form staging word ``(slot x 8 + kb_local) x 4 + dy``, so a word is written
in every second cycle. The output check compares, for each row, the sum of Y
over the 8 channels of each pixel with the sum of the 8 data lanes of its
array, at full width, formed by the check's own adder tree.

The check reads Y from the quotient registers, the last registers before
post-processing. They hold Y + 2 for 3x3 layers and 4 Y + 2 for 1x1 layers,
so that the quotient is bits 35:2 in both cases, and the reference is scaled
and offset to match (plus 16 for the eight channels of a pixel). A flip of
any quotient bit is then reported like a flip earlier in the transform.

The staging half has a single port, and its bank holds one write until a
cycle without a read (section 4.12). A 1x1 drain therefore reads each word
back exactly 3 cycles after its write, in the free cycle between the next two
writes. By then the word has left the held write for the RAM, so the check
reads the RAM itself. A read-back after the last write would add 256 cycles
to every 1x1 pass, against 512 cycles of array work for 8 cbs. The
interleaved read-back adds only its tail, and a drain of 8 slots and 8 kbs
took 535 cycles from the cycle after the command is taken to ``dr_done`` on
the RTL of commit 43567ab (``make test-unit``, ``dv/unit/out``). 3x3 drains keep the read-back after the last write. A double error in the check, a lane relation failure in a
drained word, an update count differing from ``dr_cnt_expect`` or a failed
address or tag check (section 3.3) is reported on ``out_err_*`` before
``dr_done``. The parameter read of an item comes 5 cycles
after its accumulator read. ``dr_done`` comes one cycle after the last possible
report, and ``dr_ready`` returns the cycle after ``dr_done``. The syndrome of a
count fault is the count read from the word, that of a staging double error is
the word address, and that of the output-transform check is the low 32 bits of
the difference. The output unit takes ``cfg_conv1`` with each command, so the
input must be stable from the cycle ``dr_valid`` is raised to ``dr_done``.

In the sparse build an item (slot s, kb) reads the home word ``s x 8 +
kb_local`` of all 16 arrays and, in the next cycle, the guest word ``(s + 4) x
8 + kb_local``, so ``dr_ntiles`` is at most 4. With each read request the
output unit asks the decoder for the expected counts of that kb and side on
``cnt_rd_*``. They return in the cycle in which the scratchpad decodes the
word, and ``sk_top`` passes the arrays whose count is 0 to the scratchpad as
``dacc_rd_skip``, which drops the ECC flags of those words. Such a word is
never written in the pass and can hold any bits after a reset. The output
unit holds the counts one cycle to meet the data. A word whose expected
count is 0 is taken as zero, count included, so it passes its checks. Every
other word must hold its array's expected count and meet the lane relation,
and a failure names the array that holds the word. M of position p is the
home word of array p plus the guest word of array p + 1 (mod 16), added lane
by lane modulo 2^32 in a stage of its own. The output check adds the two
words' lane sums with its own adders, so a fault in either add fails the
full-width check. It takes 2^32 off its sum for every lane whose home and
guest values add past 2^31 - 1, and puts 2^32 back for every lane that adds
below -2^31, so the sum it checks is that of the wrapped lanes. The item enters the output transform two cycles later than
in the dense build, and its parameter read comes 7 cycles after its home
read. ``dr_cnt_expect`` is not used.

4.12 Scratchpad ports
---------------------

The scratchpad encodes every write and checks every read. The V, accumulate,
parameter and staging ports return corrected data. The activation, weight and
drain ports return the codeword from their output register, and the reader
decodes it (``sk_secded_word``) where its datapath and its check part: the
input transform and its sum check, the U path and the checksum weights, and
the output transform and the drain checks. The ports decode with the same
module, whose single-error and double-error flags per codeword feed the
counts and reports, and the readers leave the flags unused. No register then holds decoded
data that feeds both sides of a check, and a flip in the output register is
corrected. Single errors in a stored word are
corrected and counted on ``corr_inc`` (corrections in one cycle, registered).
A double error in a read word raises ``sp_err_valid`` with the RAM's source
code, the half and an address, in the cycle its data is returned. The address
holds the bank or array in bits 31:24, the codeword within the word in bits
23:16 and the word address in bits 15:0. When several ports see a double error
in one cycle, every port reports, one per cycle, in the order activation, V,
weight, weight bank, block list, accumulate port, drain port, staging
write-out port and parameters. A port that loses the cycle holds its report,
and held reports go out ahead of any new one, so a report comes at most 8
cycles late. Several banks or codewords of one port in one cycle give one
report, for the lowest bank and codeword, and a port that reports again while
its report is held drops the newer one. Both name the same pass as the report
that is kept.
Double errors on the staging check port go only to ``stg_ck_rd_dbe``.
``corr_inc`` counts corrected codewords on every read port, 2 cycles after the
data. A low activation bank enable returns the zero codeword, which decodes to
zero data, and the other ports hold their last data when idle.

Each single-port half holds one encoded write until a cycle in which the half
is not read, so reads presented right after a write go first. A read of the
held address is answered from the held word, and a read of any other address
from the RAM. On the accumulator halves (1R1W) a read of an address in the
cycle after its write returns the old word, which the accumulate loop never
needs. Each
half of a RAM is a separate macro. A half is used by at most one stage at a
time, so requests to one half never meet. The accumulator halves have one read
and one write port each. The read port of a half is taken by ``acc_rd_*`` when
``acc_rd_en`` names it and by ``dacc_rd_*`` otherwise. The staging halves have
one port each. A half is taken by ``stg_wr_*``, then ``stg_ck_rd_*``, or by
``stg_rd_*``.

In the sparse build (``SPARSE`` 1) the scratchpad holds the RAMs below in
place of the dense V buffer and weight store. The dense weight store is kept
with its enables held low and ``wt_rd_data`` at zero, so that synthesis removes
it while both builds share one hierarchy. In the dense build the sparse ports
are ignored and their outputs are zero.

===================  ========================  ======================  ===========
RAM                  Organization              Word (data + check)     Ports
===================  ========================  ======================  ===========
V, home and guest    16 arrays x 2 halves x    2 x (96 + 8)            1RW per half
                     32 words
Weight bank          16 arrays x 256 words     2 rows, 2 x (96 + 8)    1RW
Block list           16 arrays x 64 entries    12 + 6                  1RW
Accumulator          as in the dense build     as in the dense build   1R1W per half
===================  ========================  ======================  ===========

The V fill writes through ``vb_wr_*`` as in the dense build, at address
``cb_local x 8 + slot`` with the slot below 4. The V word of array r holds the
V of array r in codeword 0 (home, bits 103:0) and that of array r - 1 (modulo
16) in codeword 1 (guest, bits 207:104), written together at ``{cb_local,
slot}``. Each codeword has its own SECDED, and a read decodes the one it
names. A half of 32 words of 208 bits is above the RAM wrapper's flop limit
of 4,096 bits, so it maps to macros. The ports added for the sparse build are
listed below.

==================  ====  ========================  ==========================================
Port                Dir   Width                     Use
==================  ====  ========================  ==========================================
``svb_rd_en``       in    SK_NARR                   V read per array, half ``vb_rd_half``
``svb_rd_guest``    in    SK_NARR                   Read the guest codeword instead of the home one
``svb_rd_addr``     in    SK_NARR x SK_SVB_AW       ``{cb_local, slot}`` per array
``wb_wr_en``        in    SK_NARR                   Weight bank write per array
``wb_wr_addr``      in    SK_WB_AW                  Word address, shared
``wb_wr_data``      in    SK_WB_DW                  Row q in bits 95:0, row q + 4 in 191:96
``wb_rd_en``        in    SK_NARR                   Weight bank read per array
``wb_rd_addr``      in    SK_NARR x SK_WB_AW        Word address per array
``wb_rd_data``      out   SK_NARR x SK_WB_CW        Codewords, row q in 103:0, row q + 4 in
                                                    207:104
``bl_wr_en``        in    SK_NARR                   Block list write per array
``bl_wr_addr``      in    SK_BL_AW                  Entry index, shared
``bl_wr_data``      in    SK_BL_DW                  Entry
``bl_rd_en``        in    SK_NARR                   Block list read per array
``bl_rd_addr``      in    SK_NARR x SK_BL_AW        Entry index per array
``bl_rd_data``      out   SK_NARR x SK_BL_DW        Corrected entry
``sacc_rd_en``      in    SK_NARR                   Accumulate read per array, half
                                                    ``acc_rd_half``
``sacc_rd_addr``    in    SK_NARR x SK_ACCB_AW      Accumulate read address per array
``sacc_wr_en``      in    SK_NARR                   Accumulate write per array, half
                                                    ``acc_wr_half``
``sacc_wr_addr``    in    SK_NARR x SK_ACCB_AW      Accumulate write address per array
==================  ====  ========================  ==========================================

V data returns on ``vb_rd_data`` and accumulator data on ``acc_rd_data``.
``vb_rd_en``, ``vb_rd_addr``, ``acc_rd_en``, ``acc_rd_addr``, ``acc_wr_en`` and
``acc_wr_addr`` are ignored in the sparse build. The latencies, the held write
of a single-port RAM and the rule that one half serves one stage at a time are
as above. A weight bank or block list has a single half, so a write and a read
of one array must never be presented in the same cycle, because the held write
would be lost. The sequencer meets this by loading a k-group only while no pass
of it reads the banks.

A double error on the sparse build's RAMs is reported as follows. In the
order given above, the weight banks take the place of the weight RAM and the
block lists follow it.

============  ======  ==============  ===================  ==================
RAM           Source  Bits 31:24      Bits 23:16           Bits 15:0
============  ======  ==============  ===================  ==================
V             17      Array           0                    ``{guest, cb_local,
                                                           slot}``
Weight bank   18      Array           Row codeword (0, 1)  Word address
Block list    27      Array           0                    Entry index
============  ======  ==============  ===================  ==================

The V double error carries the half, and the weight bank and block list report
half 0. Corrections on the sparse build's ports are counted on ``corr_inc``
with the others. The count keeps its 5 bits and saturates at 31 in one cycle,
as in the dense build.

4.13 Fault reports
------------------

``xf_err_*``, ``cl_err_*`` and ``out_err_*`` report a detected fault with its
source (array or unit), kind, slot and syndrome, in the cycle it is found.
The sequencer charges every report to exactly one pass, listed below.

=================================  ==============================================
Report                             Pass charged
=================================  ==============================================
``xf_err_*``                       The pass of the V fill in progress
Activation double error            The pass of the V fill in progress
``cl_err_*``                       ``cl_err_pass``, carried with the item
                                   (the tag's own pass for a tag report)
V double error                     The pass of ``cl_in_*`` in the cycle
Weight double error                The pass of the row at ``wx_valid``
Accumulator double error           ``cl_acc_pass`` for the accumulate port, the
                                   drain's pass for the drain port (the halves
                                   differ)
``out_err_*``                      The pass of the drain in progress
Parameter double error             The pass of the drain in progress
Staging double error, write-out    None. The pass has committed, and the job
                                   stops
Lost V fill (section 3.4)          The pass of the oldest V fill in flight
Lost drain (section 3.4)           The pass of the drain in flight, or of the
                                   drain command waiting
=================================  ==============================================

At most one report leaves a unit per cycle. The input transform reports an
address failure ahead of a sum mismatch of the same cycle, and the cluster
reports lane failures, then tag failures, then V parity failures. The output unit reports 2 cycles
after detection, in the order output transform, count, lane, lowest position
first, then address and tag checks, then a staging double error, and drops a
second fault found in the same cycle. The sequencer logs a report with the
tile of the slot and acts on it. A report charges no pass other than the one
listed, so a failure never holds back the commit of another pass.

4.14 Sparse weight load (sk_seq, sk_sparse_dec and sk_dma)
----------------------------------------------------------

In the sparse build ``sk_sparse_dec`` loads the blocks of one k-group into the
16 weight banks and block lists. The sequencer sends one ``sd_*`` command per
k-group and the decoder answers it with one ``sd_done`` pulse. The streams of
a command start at ``cfg_wt_addr`` when ``sd_first`` is set, where the streams
of the previous command ended otherwise, and where the previous command's
streams started when ``sd_again`` is set. ``sd_again`` follows a weight-bank or
list double error. It rebuilds the failing lists from the table rows kept on
chip when only lists failed, reads one block again when a single bank block
failed, and reloads the same kbs otherwise (see below).
``flush`` (the sequencer's ``dma_stop``) drops the load or rebuild, and the
decoder is idle and ready again two cycles later.

The ports of the decoder are listed below. Widths are those of
``rtl/sk_defs.vh``.

==================  ======  ==================================================
Port                Dir     Description
==================  ======  ==================================================
sd_valid, sd_ready  in/out  Load command, taken while the decoder is idle
sd_first, sd_again  in      Stream start as described above
sd_kb0, sd_nkb      in      First kb and kb count of the k-group
sd_done             out     One-cycle pulse when the k-group is loaded or failed
sd_err              out     Valid with ``sd_done``: a format error of the
                            interface specification, section 5.4
sd_rd_*             out/in  Run request: beat-aligned address and beat count
sd_beat_*           in/out  Returned beats, in request order. A beat is sent
                            only in a cycle in which ``sd_beat_ready`` is high
wb_wr_*, bl_wr_*    out     Bank word and list entry writes on two ports
                            (address and word each). ``wb_wr_en`` and
                            ``bl_wr_en`` hold one bit per array, and bit r of
                            ``wb_wr_lane`` or ``bl_wr_lane`` selects the port
                            that array r takes
wb_array_dbe,       in      Double error in a weight bank or list read of
bl_array_dbe                array r (bit r), from the scratchpad's decode
                            stage
wb_array_addr       in      Word address of each array's bank read, valid
                            with its ``wb_array_dbe`` bit
sd_len              out     List entries per array, valid from ``sd_done`` to
                            the next command
cnt_rd_*            in/out  Entries per (array, kb_local, guest), returned in
                            the cycle after ``cnt_rd_en``
==================  ======  ==================================================

A 3x3 load has two phases. The first reads the table of every kb of the
k-group, one kb after the other, because the table of kb gives the start of
kb + 1. It counts the blocks of every array, of every (array, kb_local, guest)
and of every table beat, and it finds the three format errors. The second
phase walks the chunks, and within a chunk the kbs. For each (chunk, kb) that
has blocks it takes the table beat from the row store and reads the chunk's
blocks as one run, whose length is known from the first phase, so the runs of
the second phase are requested back to back without waiting for data. A block run starts 4 x (CB
mod 8) bytes into its first beat and takes 3 beats per block and one more
when that offset is not zero. The beats are realigned, and each block is
written as four bank words at 4 n to 4 n + 3 of its array, with its list
entry in the cycle of word 0, where n is the array's entry count so far.
Block n of an array therefore sits at list entry n, and the list is in
chunk, kb, cb and position order.

The row store (``u_row``) keeps every table beat of the first phase, with its
entries past CB cleared, as 32 words of four SECDED codewords of 64 data bits.
Word i holds the beat of (kb_local, chunk) = (i div T, i mod T), where T is the
table length in beats. Every table beat is therefore read from memory once per
load, and no block can move when the table changes in memory during the load.
A single-bit error in a kept row is corrected where it is read and is not
counted in CORR_COUNT. A double error makes the decoder load the whole
k-group again from its first stream, once the runs in flight have ended.

A block takes 4 bank write cycles while the bus delivers it in 3, so the
decoder writes two blocks at once on its two write ports. A finished block
goes to a free writer unless the other writer is still writing one of its
arrays, in which case it waits for that writer's last word. The blocks of one
array are therefore written in stream order, and only two blocks in a row for
the same array cost a cycle. A 1x1 block, written to every array, waits until
both writers are free. A 64-channel k-group at 40% occupancy loads at the
rate given in section 4.14.1.

A 1x1 load (``cfg_conv1``) reads, for each chunk and kb, the chunk's 64-byte
dense blocks as one run of 2 beats per block. Every block is written to all
16 banks and lists with the guest bit clear, its weights sign-extended to 12
bits, so every list is the same. A 1x1 k-group with more than 64 blocks (C
above 512) does not fit the lists and ends with ``sd_err``.

A list double error alone does not reload the k-group. The decoder keeps a
bit per array for every ``bl_array_dbe`` and a flag for any ``wb_array_dbe``
until the next load. When ``sd_again`` finds list bits set, no bank flag, and
a 3x3 k-group whose last load ended without error, it rebuilds the list of
every flagged array (``u_fix``) instead. For each array it reads the kept rows
in list order and writes one entry per cycle on the first list port, so every
entry of the array is written once and nothing is read from memory. Each
entry write also clears the array's read-ahead head in the cluster. A kept
row with a double error ends the rebuild and the decoder loads the whole
k-group again. A 1x1 k-group is always loaded again.

A bank double error in one block does not reload the k-group either. The
decoder keeps the array and word address of the first ``wb_array_dbe``
(``wb_array_addr``) until the next load, and marks the k-group for a reload
when a later report names another block or arrays fail together. When
``sd_again`` finds one bad block, no list bit set, and a 3x3 k-group whose
last load ended without error, ``u_fix`` walks the array's kept rows in list
order up to the block's entry n (word address divided by 4). It meanwhile
sums the blocks of every row per kb, so the block's rank j within its kb
stream is the sum for the kb's earlier chunks plus the blocks below its bit
in its own row. The decoder then reads the 3 or 4 beats at 3 j beats past
the kb's block start, which the first phase kept for every kb. The block
runs through the normal assembly with a row that holds its bit alone, and
its array's next entry set back to n, so the four bank words 4 n to 4 n + 3
and list entry n are written with the values of the load. A kept row with a
double error, or an entry past the array's list, ends the search and the
decoder loads the whole k-group again.

A format error is found in the first phase, before any bank or list write.
The decoder then requests nothing more, takes the beats of the table run in
flight and ends with ``sd_done`` and ``sd_err``. A stream whose table would
pass 2^40 is not read at all.

The decoder's runs go through the weight slot of the DMA's read arbiter. The
weight fill and the decoder alternate within the slot, and the slot alternates
with activation bursts. In the dense build the decoder never requests, so
the slot serves the weight fill alone. A run is split into bursts of up to 16
beats that never cross 4 KB. While ``dma_stop`` is high, and until the
beats of abandoned runs have been dropped, ``sd_rd_ready`` is low.

4.14.1 Load rate and rebuild time
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below come from the decoder's unit testbench (``make
test-unit``, ``dv/unit/sparse_dec``, seed oak), with a memory that never
stalls for the load rate. The load rate and the rebuild time were measured
on the RTL of commit f147f53 and the refetch time on that of commit e98376f.
The bus bound of the load is 1,226 cycles. Most of the rest is the first
phase, whose table reads depend on each other and are not overlapped with the
block writes.

=====================================================  =========================
Figure                                                 Measured
=====================================================  =========================
64-channel 3x3 k-group at 40% occupancy (406 blocks,   1,316 cycles, 3.24 cycles
1,226 beats): load from command to ``sd_done``         per block (29.8 bytes per
                                                       cycle)
List rebuild of one to three arrays after a list       40 to 224 cycles from
double error, eight random 3x3 k-groups (C up to 300)  command to ``sd_done``
Block refetch after a bank double error, eight random  33 to 76 cycles from
3x3 k-groups (C up to 300), memory latency 0 to 30     command to ``sd_done``
=====================================================  =========================

4.15 Sparse accumulate (sk_seq, sk_spad and sk_cluster)
-------------------------------------------------------

In the sparse build the shared issue of section 4.10 is idle, and each array
walks its own block list. The sequencer sends one chunk command per pass and
chunk (``sw_*``). The cluster holds two commands, the one its arrays run and
one waiting behind it, and ``sw_ready`` is high while the waiting place is
empty. Every array starts the waiting command in the same cycle, the cycle
after the last bank read of the running command in any array, so the
cluster never holds two commands in one pipeline stage and a pass never
waits for the slowest array of another. Each command is answered with one
``sw_done`` pulse once every array has read the bank words of its last block
of the chunk, in the order taken. The cluster holds ``sw_tag`` with the
command in both places and returns it on ``sw_done_tag`` with the done
(section 3.5).

Each array keeps a queue of 4 list entries read ahead of its walk. An entry
belongs to the chunk when its cb shifted right by 3 equals ``sw_chunk``. The
array takes its entries of the chunk in list order, with no cycle between
blocks, and is done at the first entry of a later chunk, at the first entry
of the next pass, or at ``sd_len``. An array with no entry in the chunk is
done at once. Once the array has fetched its whole list, it reads entries 0
to 3 again for the next pass (the read-ahead), so a command with
``sw_first`` starts from the queue with no list read.

The read-ahead is valid only while the list is unchanged. Reset, ``cl_stop``
(the DMA stop, high through a job stop) and every list write of the array
(``bl_wr_en``) clear it, and so does a change of the array's ``sd_len``. A
command with ``sw_first`` and no valid read-ahead drops the queue, the reads
in flight and the first-write flags, and the walk starts again at entry 0,
as at the first pass of a k-group. A stop does not end a command that the
cluster holds; its walk completes and is answered.

A block at list index n reads bank words 4 n + q for q = 0 to 3 in 4
consecutive cycles. Row q is decoded as it returns, and its checksum weight
is summed from the decoder output before any register. Row q + 4 waits 4
cycles as a codeword and is decoded in the same way. The table below gives
the cycle of each step of row or slot q, counted from the bank read of word
q of its block.

==========================================  =======
Step                                        Cycle
==========================================  =======
Bank read ``wb_rd_*``                       0
Row q at the array's load port A            3
V read of slot q (``svb_rd_*``)             5
Row q + 4 at port B, slot q at the array    7
Accumulator read (``sacc_rd_*``)            23
Accumulator write (``sacc_wr_*``)           26
==========================================  =======

The 4 slots of a block therefore enter the array in the 4 cycles after the
next block's port A rows, and slot 0 carries the swap. Port B lags port A by
4 cycles, so every row is loaded into its shadow register between the swap
of the block before and its own swap. Slots at or above ``sw_ntiles`` take
their cycle without a V read and without a write.

A block writes accumulator word ``s x 8 + kb_local`` (home) or ``(s + 4) x 8
+ kb_local`` (guest) of its own array. The first block of each (kb_local,
guest) in the pass writes without reading. The same word can return 4 cycles
later, before its write is visible to the read, so the accumulate stage
holds each written word for 3 cycles and uses it in place of the read data
when the half and address match.

The chunk timing seen at the ports is listed below. Cycle 0 is the cycle in
which the command is taken.

==============================================  =============================
Event                                           Cycle
==============================================  =============================
First bank read, command without ``sw_first``   2
or with a valid read-ahead, cluster idle
First bank read, command with ``sw_first``      6
and no valid read-ahead, cluster idle
First bank read, command taken while another    1 cycle after the last bank
runs                                            read of the running command
                                                (5 without a valid read-ahead)
``sw_done``                                     2 cycles after the last bank
                                                read of the chunk, or cycle 2
                                                when no array has a block
``sw_ready`` low                                While a command waits
``cl_pass_done``                                25 cycles after ``sw_done`` of
                                                the chunk with ``sw_last``
==============================================  =============================

Where the V data of one pass returns in the same cycle as the list or bank
data of the next, ``cl_rd_pass`` names the older pass. A failure charged to
it reruns from the commit point, which the newer pass is behind, so the
newer pass is rerun too. Otherwise ``cl_rd_pass`` names the pass of the
list, bank and V reads whose data the scratchpad returns. ``cl_acc_pass``
names the pass of the accumulator reads returning, as in the dense build.

The accumulate tag parity covers the first flag, the accumulator address
with its guest bit, the half, the pass and the pass end, and is checked at
the accumulator read, at the add and on the write register of every array.
Each walker also checks the parity of its bank address and of its V read
address where they are presented. Such a failure is reported with source
``SK_SRC_ACC_TAG``, kind address, and syndrome bit 3 (bank address) or bit 4
(V address). Lane and V parity reports name the array and the slot of the
failing item.

The slot of a block carries a parity bit through the walker's stage
registers, and each row index leaves the walker with it. The array carries
the parity beside the index along its column load delay and checks it at
every column where the index selects the PE row to load, on both ports. The
dense build forms the same parity where the weight transform's corrected row
index enters the cluster. A failure is reported as a lane failure of the
array, with slot 0 and syndrome 0, and charged to the pass whose slots enter
the array in that cycle, so the pass is rerun.

BUSY_CYCLES in the sparse build counts the cycles in which at least one
array takes a valid (tile, block) pair (``cl_busy``). A pass of 4 tiles
therefore counts 4 cycles per block of its array with the most blocks.
5 Physical design
=================

5.1 RAM macros
--------------

Every RAM sits behind ``sk_ram_1rw`` (one port, a read or a write per cycle)
or ``sk_ram_1r1w`` (one read port and one write port). Both have a registered
read, and the read data holds until the next read. On ``sk_ram_1r1w`` a read
of the address written in the same cycle returns the old word. Simulation
uses the behavioural model of each wrapper. Synthesis defines
``SK_ASAP7_MACROS``, which selects the tiling below. The testbench
``dv/unit/ram`` checks the tiling against a reference memory on every
scratchpad shape and on shapes that reach the remaining macros (``make -C
dv/unit ram``).

An array of up to 4,096 bits stays in flip-flops. A larger array is built
from ASAP7 macros as follows:

1. The macro depth is the deepest one that does not exceed the array depth.
   A shallower array takes the shallowest macro (64 words for
   ``sk_ram_1rw``, 32 words for ``sk_ram_1r1w``).
2. ``sk_ram_1rw`` splits the word into columns of at most two macro widths of
   that depth, chosen for the fewest padding bits and then the fewest macros.
   ``sk_ram_1r1w`` has one fakeregfile width per depth.
3. Rows of macros cover the depth, and the row of the last read selects the
   read data.

The macros that the wrappers can choose are listed below. Each has one clock,
and the fakeregfile write mask is tied high.

===========  ====================================================================
Wrapper      Macros
===========  ====================================================================
1RW          fakeram7_2048x39, fakeram7_256x256, fakeram7_256x34, fakeram7_256x32,
             fakeram7_128x64, fakeram7_64x256, fakeram7_64x28, fakeram7_64x25,
             fakeram7_64x21
1R1W         fakeregfile_128x64, fakeregfile_64x64, fakeregfile_32x46
===========  ====================================================================

The scratchpad RAMs map as follows. A RAM half is one wrapper instance.

=========================  ============  =========  =======================================  ======
RAM half                   Words x bits  Instances  Macros per instance                      Macros
=========================  ============  =========  =======================================  ======
Activation bank            1024 x 72     32         4 rows of 3 fakeram7_256x32              384
V buffer (dense)           64 x 104      32         fakeram7_64x21, 3 fakeram7_64x28         128
Weight store               512 x 648     2          2 rows of 2 fakeram7_256x256 and 4       24
                                                    fakeram7_256x34
Parameters                 8 x 624       2          2 fakeram7_64x256, 4 fakeram7_64x28      12
Accumulator (1R1W)         64 x 365      32         6 fakeregfile_64x64                      192
Staging                    256 x 288     2          fakeram7_256x256, fakeram7_256x32        4
V buffer (sparse)          32 x 208      32         5 fakeram7_64x25, 3 fakeram7_64x28       256
Weight bank (sparse)       256 x 208     16         7 fakeram7_256x32                        112
Block list (sparse)        64 x 18       16         none (1,152 bits of flip-flops)          0
=========================  ============  =========  =======================================  ======

The dense scratchpad holds 744 macros and the sparse one 984 (``make
macros``). Of the sparse ones, 24 are the dense weight store, which the sparse
build keeps with its enables low and synthesis removes, so the synthesized
sparse scratchpad holds 960 (``make synth-sparse-sk_spad`` on the RTL of commit
3fe9d0e).

5.2 Synthesis and layout
------------------------

Every unit is synthesized and laid out alone by the OpenROAD flow on ASAP7,
from one configuration (``syn/config.mk``) and one constraint file
(``syn/constraints.sdc``). ``SK_SPARSE=1`` selects the sparse build's file
list and sets the top's ``SPARSE`` parameter. The constraints are listed
below. They hold no timing exception.

=======================  ==============================================
Constraint               Value
=======================  ==============================================
Clock ``clk``            2,780 ps (360 MHz)
Input delay              834 ps maximum, 139 ps minimum, every input but
                         ``clk``
Output delay             834 ps maximum, 139 ps minimum, every output
Corners                  WC (slow, setup and hold) and BC (fast, setup
                         and hold)
=======================  ==============================================

``make synth`` times each synthesized netlist at the slow corner before
placement (``syn/sta.tcl``). ``make pnr`` takes sk_regs, sk_seq and the
sparse decoder through the whole flow, at 40% core utilization and a
placement density of 0.60, and then ``syn/signoff.tcl`` reads the routed design with its extracted
parasitics. ``syn/pnr_check.py`` fails the unit on a missing report or
figure, on an unrouted net, on a router violation, or on negative setup or
hold slack at either corner.

The netlist checks run outside the flow. ``make xprop`` starts from X in
Icarus, holds every input idle, releases reset and requires every control
output to be known in each of the next 64 cycles. It runs on the routed
``sk_regs`` netlist with the platform's cell models, and on the RTL of the
dense and the sparse top, whose netlists are too large for Icarus.
``make netlist-sim`` runs one top-level test on a Yosys netlist of the dense
top in word-level cells, with the macros simulated by their models.
