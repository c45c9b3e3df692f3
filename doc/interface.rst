=====================================
Skoll-CNN Interface Specification
=====================================

.. contents::
   :depth: 2

1 Block overview
================

Skoll-CNN runs one convolution layer per job. Jobs are 64-byte descriptors that
software places in a ring in DRAM. The block fetches each descriptor through its
AXI4 manager, checks it, reads activations, weights and post-processing
parameters, and writes int8 outputs back to DRAM. Registers sit behind a 32-bit
AXI4-Lite subordinate and one level interrupt reports completion and errors.

This document specifies everything that can be seen at the ports. The testbench
and the reference model are written from it.

2 Ports
=======

2.1 Port list
-------------

The ports of ``sk_top`` are listed below. Every port is synchronous to ``clk``.

=====================  ======  =====  =============================================
Port                   Dir     Width  Description
=====================  ======  =====  =============================================
clk                    in      1      Clock
rst_n                  in      1      Reset, active low, asynchronous assertion
irq                    out     1      Level interrupt
m_axi_awid             out     1      Write address ID, always 0
m_axi_awaddr           out     40     Write address
m_axi_awlen            out     8      Burst length minus one, 0 to 15
m_axi_awsize           out     3      Always 5 (32 bytes)
m_axi_awburst          out     2      Always 1 (INCR)
m_axi_awcache          out     4      Always 4'b0011
m_axi_awprot           out     3      Always 3'b000
m_axi_awvalid          out     1
m_axi_awready          in      1
m_axi_wdata            out     256
m_axi_wstrb            out     32
m_axi_wlast            out     1
m_axi_wvalid           out     1
m_axi_wready           in      1
m_axi_bid              in      1      Ignored
m_axi_bresp            in      2
m_axi_bvalid           in      1
m_axi_bready           out     1
m_axi_arid             out     1      Read address ID, always 0
m_axi_araddr           out     40
m_axi_arlen            out     8      0 to 15
m_axi_arsize           out     3      Always 5
m_axi_arburst          out     2      Always 1
m_axi_arcache          out     4      Always 4'b0011
m_axi_arprot           out     3      Always 3'b000
m_axi_arvalid          out     1
m_axi_arready          in      1
m_axi_rid              in      1      Ignored
m_axi_rdata            in      256
m_axi_rresp            in      2
m_axi_rlast            in      1
m_axi_rvalid           in      1
m_axi_rready           out     1
s_axil_awaddr          in      12     Byte address, bits 1:0 ignored
s_axil_awprot          in      3      Ignored
s_axil_awvalid         in      1
s_axil_awready         out     1
s_axil_wdata           in      32
s_axil_wstrb           in      4      Bytes with a clear strobe are not written
s_axil_wvalid          in      1
s_axil_wready          out     1
s_axil_bresp           out     2      Always OKAY
s_axil_bvalid          out     1
s_axil_bready          in      1
s_axil_araddr          in      12
s_axil_arprot          in      3      Ignored
s_axil_arvalid         in      1
s_axil_arready         out     1
s_axil_rdata           out     32
s_axil_rresp           out     2      Always OKAY
s_axil_rvalid          out     1
s_axil_rready          in      1
=====================  ======  =====  =============================================

The top level has one parameter, ``SPARSE``. It is 0 for the dense build and 1
for the sparse build. Each build has its own file list (``rtl/sk_dense.f`` and
``rtl/sk_sparse.f``).

2.2 AXI4 manager
----------------

Every transaction uses ID 0, so read data and write responses return in issue
order. The manager keeps up to 16 read bursts and 8 write bursts outstanding.
Bursts are INCR, 32 bytes per beat, 1 to 16 beats long, and never cross a 4 KB
boundary. Addresses are aligned to 32 bytes. Write data of a burst is sent no earlier
than the cycle of its address handshake, in burst order, and ``m_axi_wstrb`` marks exactly
the bytes that belong to the output tensor. Reads may fetch bytes next to a
tensor within the 32-byte beats that hold tensor bytes.

``m_axi_rready`` and ``m_axi_bready`` can be held low by the block for a few
cycles while an internal buffer is full. Write data never waits for a response.

2.3 AXI4-Lite subordinate
-------------------------

The register space is 4 KB. Addresses that hold no register read as zero and
ignore writes. Every response is OKAY. The subordinate accepts one write and
one read at a time. A write acts in the cycle after both its address and data
have been accepted, so the register holds the new value from the second cycle
after that acceptance, and ``irq`` follows a write to IRQ_ENABLE or a W1C
clear from the third cycle. A read returns the registers as they stand in the
cycle after its acceptance, or two cycles after when a write acts in that
cycle.

2.4 Reset
---------

``rst_n`` passes through a reset synchronizer. The internal reset asserts as
soon as ``rst_n`` falls and is released two rising edges of ``clk`` after
``rst_n`` rises. While ``rst_n`` is low or the internal reset is asserted
``s_axil_awready``,
``s_axil_wready``, ``s_axil_arready``, ``s_axil_bvalid``, ``s_axil_rvalid``,
``m_axi_arvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_rready``,
``m_axi_bready`` and ``irq`` are low, so no port accepts or offers a transfer
while the logic behind it is in reset.

A reset returns every register to its reset value, drops the job in progress
and empties the queue (head and tail read 0). The AXI4 manager shares its reset
with the memory it connects to, as the AXI protocol requires, so a reset in
mid-traffic leaves no transaction that the block still expects an answer for.
The first AXI4-Lite access after reset is accepted in the third cycle after
``rst_n`` rises at the earliest.

3 Registers
===========

3.1 Register map
----------------

Every register is 32 bits wide. Reserved bits read as zero. RING_SIZE,
RING_TAIL and TIMEOUT are full 32-bit fields. The access types
are RO (read only), RW (read and write), W1C (write 1 to clear), WO (write
only, reads as zero) and RC (read only, a write of any value clears it).

======  ===============  ======  ============  ============================================================
Offset  Name             Access  Reset         Description
======  ===============  ======  ============  ============================================================
0x000   ID               RO      0x534B0100    Block identifier and version
0x004   BUILD            RO      see 3.2       Weight formats and RAM capacities
0x008   CTRL             RW/WO   0x00000000    Run, abort and restart
0x00C   STATUS           RO      0x00000000    Busy, halted, bus busy, last result
0x010   RING_BASE_LO     RW      0x00000000    Ring base address bits 31:6 in place, bits 5:0 read as zero
0x014   RING_BASE_HI     RW      0x00000000    Ring base address, bits 39:32
0x018   RING_SIZE        RW      0x00000000    Ring size in descriptors
0x01C   RING_HEAD        RO      0x00000000    Index of the next descriptor to run
0x020   RING_TAIL        RW      0x00000000    Index one past the last descriptor written
0x024   IRQ_STATUS       W1C     0x00000000    Interrupt causes
0x028   IRQ_ENABLE       RW      0x00000000    Interrupt enables
0x02C   TIMEOUT          RW      0x00010000    Bus timeout in cycles
0x030   CORR_COUNT       RC      0x00000000    Corrected single-bit RAM errors
0x034   SUSPECT          RO      0x00000000    Source logged as suspect
0x038   ERR_ADDR_LO      RO      0x00000000    Address of the last bus error, bits 31:0
0x03C   ERR_ADDR_HI      RO      0x00000000    Address of the last bus error, bits 39:32
0x040   JOB_CYCLES       RO      0x00000000    Cycles of the last or current job
0x044   BUSY_CYCLES      RO      0x00000000    Array busy cycles of that job
0x048   JOB_COUNT        RO      0x00000000    Jobs ended since reset
0x050   ERRLOG_STATUS    RO/W1C  0x00000000    Error log fill level and overflow
0x054   ERRLOG_DATA0     RO      0x00000000    Oldest error log entry, word 0
0x058   ERRLOG_DATA1     RO      0x00000000    Oldest error log entry, word 1
0x05C   ERRLOG_POP       WO      0x00000000    Write any value to drop the oldest entry
======  ===============  ======  ============  ============================================================

3.2 Fields
----------

The fields of the registers with more than one field are listed below.

=============  =======  ===========================================================
Register       Bits     Field
=============  =======  ===========================================================
BUILD          3:0      Weight formats supported, bit n set for format n (dense build
                        0x1, sparse build 0x3: sparse for 3x3, dense for 1x1)
BUILD          7:4      Operations supported, bit n set for operation n (this
                        version 0x7)
BUILD          15:8     log2 of activation words per bank half (10)
BUILD          23:16    log2 of weight rows per store half (9)
BUILD          31:24    Number of arrays (16)
CTRL           0        RUN (RW). While set and not halted the block takes jobs
CTRL           1        ABORT (WO). Writing 1 stops the job in progress
CTRL           2        RESTART (WO). Writing 1 clears HALTED
STATUS         0        BUSY. Set from the cycle after the start conditions of
                        section 4.1 hold, before the descriptor read is offered,
                        until the job's status is set
STATUS         1        HALTED. The last job failed; no job is taken until RESTART
STATUS         2        BUS_BUSY. Transactions of an ended job are still unanswered
STATUS         15:8     LAST_RESULT. Status code of the last job (section 6)
IRQ_STATUS     0        DONE. A job with IRQ_ON_DONE ended successfully
IRQ_STATUS     1        ERROR. A job failed
IRQ_ENABLE     1:0      Enables, same positions as IRQ_STATUS
SUSPECT        4:0      Source of the third failure (section 6.3)
SUSPECT        31       VALID
ERRLOG_STATUS  7:0      Number of entries held (0 to 16)
ERRLOG_STATUS  8        OVERFLOW (W1C). An entry was dropped because the log was full
=============  =======  ===========================================================

``irq`` follows ``IRQ_STATUS & IRQ_ENABLE`` with one cycle of delay.

3.3 Writes that meet hardware events
------------------------------------

The cycle of a write in this section is the cycle in which it acts (section
2.3). A hardware set of a status bit wins over a W1C clear or a RESTART written
in the same cycle. A write that clears CORR_COUNT still counts the corrections of
that cycle. ERRLOG_POP frees room for an entry pushed in the same cycle into a
full log. A write to CTRL acts only when byte 0 is strobed, and the clear of
OVERFLOW needs byte 1. ERRLOG_POP and the CORR_COUNT clear act on a write with
at least one strobe set. ABORT written while no job runs, while halted or
while a job is already stopping does nothing. RESTART written while not
halted does nothing. A write to TIMEOUT
takes effect in the next cycle, also for the job in progress. CORR_COUNT counts
one per read of a word whose single error was corrected. ABORT written after the descriptor fetch
has started and before the job is handed over ends that job as ABORTED before
any data moves, whatever its checks give, unless the fetch failed, which
gives DESC_BUS_ERROR. An AXI4-Lite response follows 2 cycles after the last
accepted channel, and 3 cycles after it for a read accepted in the same cycle
as the last channel of a write, because the write is performed first.

``JOB_CYCLES`` counts the cycles from the first cycle in which the job's
descriptor read is offered (``m_axi_arvalid``) to the first cycle in which the
job's status can be read, both included. ``BUSY_CYCLES`` counts the cycles of
the same job in which the arrays take a valid (tile, weight block) pair. Both
saturate, and both are cleared in the cycle before the next job's descriptor
read is offered.
JOB_COUNT wraps and CORR_COUNT saturates. SUSPECT keeps its value until reset. The multiplier
utilization of a job is BUSY_CYCLES over JOB_CYCLES, and section 7.5 gives the
busy cycle count of a dense 3x3 layer.

The C header ``include/sk_regs.h`` holds these offsets and fields. The
testbench takes its register offsets from that header, so the two cannot drift.

3.4 Error log
-------------

The error log is a FIFO of 16 entries. Each failure that the block detects
pushes one entry. When the log is full the entry is dropped and OVERFLOW is
set. Word 0 holds the tile and the source, word 1 the syndrome.

==========  ======  ===============================================================
Word        Bits    Field
==========  ======  ===============================================================
DATA0       11:0    Tile column (tile x index)
DATA0       23:12   Tile row (tile y index)
DATA0       28:24   Source: 0 to 15 array or position, 16 and up as in section 6.3
DATA0       31:29   Kind (section 6.3)
DATA1       31:0    Syndrome (checksum lane minus lane sum; for a RAM double error
                    the bank or array in bits 31:24, the codeword within the word
                    in bits 23:16 and the word address in bits 15:0; for kind 7
                    the mask of the failing checks)
==========  ======  ===============================================================

The tile is the index of a 2x2 output tile for a 3x3 layer and of a 4x4
output tile for a 1x1 layer, whose tile (ty, tx) holds the outputs (4 ty + dy,
4 tx + dx) for dy and dx from 0 to 3.

DATA0 and DATA1 read zero while the log is empty. A pop of an empty log does
nothing, also when an entry is pushed in the same cycle. Otherwise a push and
a pop in the same cycle are both performed. A push does not change DATA0 and
DATA1 while the log holds an entry. Failed descriptor checks, descriptor bus
errors and aborts are not logged.

Each read of a bad word is checked and logged, so one bad word read several
times (a parameter word is read once per tile) gives several entries. Double
errors that different scratchpad ports find in the same cycle are each logged
and charged, one cycle apart. Bad words that one port reads in the same cycle
(in two activation banks, for example), or while a report of that port still
waits, give one entry. The entry names the lowest bank and fails the same
pass.

A bus error (SLVERR or DECERR) is logged with source 24, kind 6, tile 0 and the
burst address bits 31:0 as syndrome. A timeout is not logged. An activation
double error is logged with the tile whose input window read the word. A
weight or parameter double error, which belongs to no single tile, is logged
with the first tile of the pass that read it. Failures that a retry recovers
are logged as well (section 6.5), so a job that ends OK can leave entries in
the log.

4 Descriptor ring
=================

4.1 Ring operation
------------------

The ring holds RING_SIZE descriptors of 64 bytes at RING_BASE (64-byte
aligned). Software writes descriptors at index TAIL and then advances TAIL
modulo RING_SIZE. The block runs the descriptor at HEAD. When the job ends,
whatever its result, HEAD becomes HEAD + 1, or 0 when HEAD + 1 is not below
the RING_SIZE of that cycle. The ring is empty
when HEAD equals TAIL. Software must keep one entry free, so the ring is full
when (TAIL + 1) modulo RING_SIZE equals HEAD.

The block starts a job when RUN is set, HALTED and BUS_BUSY are clear, no job
is in progress and HEAD differs from TAIL. When a job fails, HALTED is set and
the queue stops until software writes RESTART. A job that ends successfully
leaves the queue running.

A write to RING_BASE_LO, RING_BASE_HI or RING_SIZE while STATUS.BUSY is set
takes effect for the next descriptor fetch. A write to RING_TAIL at any time is
taken for the next comparison with HEAD, so a tail written during a descriptor
fetch neither cancels nor repeats that fetch. A RING_SIZE of 0 or 1 stops the
queue.

4.2 Descriptor layout
---------------------

A descriptor is 16 little-endian 32-bit words. Words 12 to 15 are reserved and
ignored. Bits outside the listed fields are ignored.

====  ==============  =======  ===================================================
Word  Name            Bits     Field
====  ==============  =======  ===================================================
0     CONFIG          1:0      OP: 0 3x3 with pad 0, 1 3x3 with pad 1, 2 1x1
0     CONFIG          5:4      WFMT: 0 dense int8, 1 sparse Winograd
0     CONFIG          8        RELU
0     CONFIG          9        IRQ_ON_DONE
1     SIZE_HW         12:0     H, input height in pixels
1     SIZE_HW         28:16    W, input width in pixels
2     SIZE_CK         11:0     C, input channels
2     SIZE_CK         28:16    K, output channels
3     IN_ADDR         31:0     Input tensor address, bits 31:0
4     OUT_ADDR        31:0     Output tensor address, bits 31:0
5     WT_ADDR         31:0     Weight address, bits 31:0
6     PAR_ADDR        31:0     Parameter table address, bits 31:0
7     ADDR_HI         7:0      Input address, bits 39:32
7     ADDR_HI         15:8     Output address, bits 39:32
7     ADDR_HI         23:16    Weight address, bits 39:32
7     ADDR_HI         31:24    Parameter address, bits 39:32
8     IN_PIX_STRIDE   31:0     Bytes between horizontally adjacent input pixels
9     IN_ROW_STRIDE   31:0     Bytes between vertically adjacent input pixels
10    OUT_PIX_STRIDE  31:0     Bytes between horizontally adjacent output pixels
11    OUT_ROW_STRIDE  31:0     Bytes between vertically adjacent output pixels
====  ==============  =======  ===================================================

4.3 Descriptor checks
---------------------

Before any data moves the descriptor is checked in the order below. The first
check that fails gives the job's status and the job ends without a data read.

=====  ===================================================================  ======
Order  Condition for failure                                                Status
=====  ===================================================================  ======
1      OP is 3                                                              0x01
2      WFMT is not one the build runs for OP (dense build 0, sparse         0x02
       build 1 for 3x3 and 0 for 1x1)
3      H or W outside 1 to 4,096, C outside 1 to 2,048, K outside 1 to       0x03
       4,096, or OP 0 with H or W below 3
4      WT_ADDR or PAR_ADDR not a multiple of 32                             0x04
5      IN_PIX_STRIDE below C, OUT_PIX_STRIDE below K, IN_ROW_STRIDE below   0x05
       W x IN_PIX_STRIDE, or OUT_ROW_STRIDE below Wo x OUT_PIX_STRIDE
6      A layer within the limits that the block does not run (section 8).   0x06
       No descriptor fails this check
=====  ===================================================================  ======

The products in check 5 are exact. A pixel stride of 2^16 bytes or more is
checked like any other, and a product of 2^32 or more fails against every row
stride.

5 DRAM formats
==============

5.1 Activations and outputs
---------------------------

Activations and outputs are int8 in NHWC order with byte-granular addresses
and strides. Input element (y, x, c) is at IN_ADDR + y x IN_ROW_STRIDE + x x
IN_PIX_STRIDE + c. Output element (y, x, k) is at OUT_ADDR + y x
OUT_ROW_STRIDE + x x OUT_PIX_STRIDE + k. All address arithmetic is modulo
2^40.

The output size is Ho = H - 2 and Wo = W - 2 for OP 0, and Ho = H and Wo = W for
OP 1 and OP 2. A job writes every output byte exactly once and writes no other
byte. Bytes between pixels (where OUT_PIX_STRIDE exceeds K) and between rows
are never written.

5.2 Dense weights
-----------------

Dense 3x3 weights are packed as [kb][cb][ci][co][r][s] int8, where kb = k / 8,
cb = c / 8, ci = c mod 8, co = k mod 8, and (r, s) is the filter tap (row,
column). Entries for c >= C or k >= K are zero. The (kb, cb) block is 576 bytes
at WT_ADDR + (kb x CB + cb) x 576, with CB = ceil(C / 8). Within a block, row ci
is 72 bytes, and filter co of that row is 9 bytes at offset co x 9, tap (r, s)
at offset r x 3 + s.

Dense 1x1 weights use the same order with one tap: a (kb, cb) block is 64
bytes at WT_ADDR + (kb x CB + cb) x 64, and weight (ci, co) is at byte
ci x 8 + co.

5.3 Parameter table
-------------------

The parameter table holds 16 bytes per output channel at PAR_ADDR + k x 16.

======  =====  ===========================================
Offset  Width  Field
======  =====  ===========================================
0       4      bias[k], int32, little endian
4       4      mult[k], int32, little endian
8       1      shift[k], bits 5:0 used, 0 to 63
9       7      Ignored
======  =====  ===========================================

The block reads the entries of channels 0 to K - 1.

5.4 Sparse weights
------------------

In the sparse build a 3x3 layer with WFMT 1 takes its weights already in the
Winograd domain. U[k][c][p] is the 12-bit signed weight of output channel k,
input channel c and Winograd position p = 4 i + j, the value that the arrays
multiply with V[c][p]. For a dense filter g it is (2G) g (2G)^T, whose entries
lie within 1,152 (section 7.4), but every value from -2,048 to 2,047 is taken.
The weights are stored in blocks of 8 x 8, one block per (kb, cb, p), and a
block that is not stored is zero.

The weights of each kb form one stream. The streams of kb = 0 to KB - 1 follow
each other from WT_ADDR, and each is padded to a multiple of 32 bytes, so every
stream starts on a bus beat. With B_kb the number of blocks stored for kb, the
length of stream kb and its start are

``L_kb = 32 x ceil((4 x CB + 96 x B_kb) / 32)``

``S_kb = WT_ADDR + L_0 + ... + L_(kb - 1)``

A stream begins with a table of CB entries of 4 bytes, entry cb at S_kb +
4 x cb. The fields of an entry are listed below. Bit p of either bitmap
belongs to position p.

======  =====  ================================================================
Offset  Width  Field
======  =====  ================================================================
0       2      OCC, little endian. Bit p set: the block of (kb, cb, p) is stored
2       2      GUEST, little endian. Bit p set: the block of (kb, cb, p) is
               computed by array (p + 1) mod 16 instead of array p
======  =====  ================================================================

The blocks follow the table at S_kb + 4 x CB, 96 bytes each and without gaps,
in order of cb ascending and, within one cb, of p ascending. Only positions
whose OCC bit is set have a block. The padding bytes after the last block are
ignored.

A block holds 8 rows of 12 bytes. Row ci, at offset 12 x ci, belongs to input
channel c = 8 x cb + ci. Read as a 96-bit little-endian number, the row holds
U[8 x kb + co][c][p] in two's complement at bits 12 x co to 12 x co + 11, for
co from 0 to 7. Weights of channels c >= C or k >= K are ignored.

A block of position p is computed by array p when its GUEST bit is clear and
by array (p + 1) mod 16 when it is set. The marks change only the time of a
pass, never its result. Each array computes its blocks for the 4 tiles of a
sub-block in 4 cycles per block, and the arrays meet at the end of every chunk,
so the array with the most blocks in a chunk sets the time of that chunk. In
the sparse build chunk j of a pass holds cbs 8 j to min(CB, 8 j + 8) - 1 (Unit
Specification, section 3.5). Software balances the marks of each chunk by the
ring prefix sum. With n_r the blocks of position r in the chunk, S their sum and
t_r = floor((r + 1) x S / 16) - floor(r x S / 16), array r + 1 takes
x_(r+1) = x_r + n_r - t_r blocks of position r, where x_16 = x_0 and x_0 is the
smallest value that keeps every x_r non-negative. Every array then computes
floor(S / 16) or ceil(S / 16) blocks. This needs x_(r+1) <= n_r for every r,
which fails when the blocks crowd into a few neighbouring positions (at the
extreme, blocks of one position can go only to two arrays). Software then
chooses the split with the smallest largest count. Of 2,000 random masks of
410 blocks in 1,024, the ring prefix sum fails for 19, and 4 cannot be split
into 25 or 26 blocks for every array (``make test-model``,
test_balance_target_rates).

The block holds the blocks of one k-group (Unit Specification, section 2.1) at
a time, at most 64 per array: a weight bank of 256 two-row words and a block
list of 64 entries. Array r counts the blocks of position r without a GUEST bit
and those of position (r - 1) mod 16 with one, over every kb and cb of the
k-group. Every dense weight set with C up to 512 fits without guests, because
each position then holds at most n_kb x CB <= 64 blocks of a k-group. A layer
with C above 512 fits only when it is sparse enough.

The decoder checks the streams of a k-group as it loads them, before any pass
of that k-group runs. A stream that breaks one of the rules below stops the job
as in section 6.4. A format error acts as a stop cause when the decoder ends
its load, which is after the beats of the table read that shows it have
arrived, or without that read when the table itself would end past the top
of the address space. The status is 0x07, BAD_WEIGHTS (section 6.2). No output
of the failing k-group or of a later one is written, and outputs of earlier
k-groups are either written correctly or not at all. The error is not logged
and ERR_ADDR does not change.

The format errors are listed below.

=====  ======================================================================  ======
Error  Condition                                                               Status
=====  ======================================================================  ======
1      A GUEST bit is set where the OCC bit is clear                           0x07
2      One array has more than 64 blocks in one k-group                        0x07
3      A stream ends past the top of the address space (S_kb + L_kb > 2^40)    0x07
=====  ======================================================================  ======

The tables of a k-group are read from memory once per load of that k-group,
and the checks above, the block offsets and the array and list entry of every
block are taken from that one read. Table bytes that change in memory while a
k-group loads are therefore either not seen at all or seen as a whole table
read later, and a block never moves to another array or entry within the load.
Each block is read once when it is loaded. After a double error in one
weight bank word of a 3x3 k-group, that block alone is read again, at the
offset given by the tables of the first read. Double errors in two or more
blocks, or in a 1x1 k-group, reload the k-group and read the tables again.

The result of a sparse layer is the Winograd convolution of section 7.1 with U
taken from the stream. For every tile, k and p the accumulation M[p] is the sum
over all c of U[k][c][p] x V[c][p], modulo 2^32 as a signed value, whichever
array computes each block. Then Y = A^T M A, acc = (Y + 2) >>> 2 and section 7.2
gives the output. When every U is (2G) g (2G)^T of a dense filter, acc equals
the direct convolution of section 7.1 bit for bit. For other weights acc can
exceed 32 bits, and step 1 of section 7.2 saturates it.

In the sparse build 1x1 layers take dense int8 weights (section 5.2) with WFMT
0. Every (kb, cb) block of a 1x1 k-group is then held by every array, so a 1x1
layer with C above 512 does not fit and ends with BAD_WEIGHTS (section 8). The
dense build rejects WFMT 1 with BAD_FORMAT (descriptor check 2).

6 Job results
=============

6.1 Job end
-----------

A job ends with a status code. The code goes to STATUS.LAST_RESULT, HEAD
advances, JOB_COUNT increments and, for a failure, HALTED and IRQ_STATUS.ERROR
are set. For success IRQ_STATUS.DONE is set when the descriptor has
IRQ_ON_DONE. Before the status is set every write of the job has been answered,
so software can read the outputs on the interrupt, except when a timeout ends
the job.

6.2 Status codes
----------------

The status codes are listed below.

======  ===================  ====================================================
Code    Name                 Meaning
======  ===================  ====================================================
0x00    OK                   Job completed; every output byte written once
0x01    BAD_OP               Descriptor check 1
0x02    BAD_FORMAT           Descriptor check 2
0x03    BAD_SIZE             Descriptor check 3
0x04    BAD_ALIGN            Descriptor check 4
0x05    BAD_STRIDE           Descriptor check 5
0x06    UNSUPPORTED          Descriptor check 6
0x07    BAD_WEIGHTS          A sparse weight stream breaks a rule of section 5.4
0x10    DESC_BUS_ERROR       The descriptor read returned SLVERR or DECERR
0x11    BUS_SLVERR           A data read or write returned SLVERR
0x12    BUS_DECERR           A data read or write returned DECERR
0x13    TIMEOUT              No progress on the bus within TIMEOUT cycles
0x14    ABORTED              ABORT was written during the job
0x20    FAULT                One tile pass failed three times, a staging
                             word failed after its pass was committed
                             (section 6.5), or the job made no progress
                             within the bound of section 6.4
======  ===================  ====================================================

For the bus errors, and for DESC_BUS_ERROR, ERR_ADDR holds the address of the
first failing burst of the job.

6.3 Fault sources and kinds
---------------------------

The error log source and kind codes are listed below.

======  ================================  ======  ==============================
Source  Meaning                           Kind    Meaning
======  ================================  ======  ==============================
0-15    Array or Winograd position        0       Lane relation
16      Activation RAM                    1       V parity
17      V RAM                             2       Input-transform check
18      Weight RAM                        3       Output-transform check
19      Accumulator RAM                   4       Update count
20      Staging RAM                       5       RAM double error
21      Parameter RAM                     6       Bus error
22      Input transform                   7       Address, tag or progress
23      Output transform
24      Bus
25      Accumulate address and tags
26      Sequencer progress check
27      Block list RAM (sparse build)
======  ================================  ======  ==============================

Kind 7 reports a check on the registers that route data, or on the progress
of a unit, rather than on the data. Source 22 with kind 7 is the input transform's check of its V fill
command, window issue, activation read requests and V writes, and source 25
with kind 7 is the check of the accumulate tags and the accumulator read and
write requests. Source 26 with kind 7 is the sequencer's own check that
every V fill and drain inside the block is taken and ended within 1,024
cycles, with syndrome 1 for a V fill and 2 for a drain. All three are retried like
any other failure of the pass, so no job waits without a bound on a unit
that has lost the end of its work.

6.4 Stop
--------

A stop (a FAULT of section 6.5, SLVERR or DECERR on any read or write, or
ABORT) issues no new transaction and discards every uncommitted pass. Passes
that committed before the stop finish their writes, write bursts already
started finish with their data, and read data still arriving is accepted and
dropped. When every outstanding transaction has been answered, the status is
set. The bound from the stop to the status is the answer time of 16 reads and
8 writes plus the write-out of two committed passes. Commands that a unit
inside the block has already taken are finished as well. In the sparse build
these include the chunk commands that the arrays hold, at most two of up to
256 array cycles each, and their array work adds to the bound.

A stop cause acts inside the block 3 cycles after it shows at the ports for
a write error response or the acceptance of the ABORT write, and 4 cycles
after for a read error response. New reads can be issued until then. The 4
cycles of a read error grow by any cycles in which its beat waits in the
block's two-beat read buffer behind a beat whose unit is not ready. Of two
causes, the one that acts first gives the status, and of causes that act in
the same cycle a bus error goes before FAULT, BAD_WEIGHTS and ABORTED. Read
data taken after the stop has acted is dropped before its response is
checked, so an error on it is not logged. A bus error that would act after
the stop has acted (a write error, or a read error on data taken before
then) is logged and changes neither the status nor ERR_ADDR.

A job whose sequencer neither commits nor retires a pass and stays in one
state for 131,072 cycles in which the AXI4 manager is quiet is stopped as for
a FAULT, with SUSPECT 26 and no error log entry. The manager is quiet in a
cycle when no transaction of the block is outstanding and no address or data
VALID is offered, so the bound counts only the work of the block itself. A
memory that is slow but answers never stops a job through it, and a memory
that stops answering is left to TIMEOUT. A job is stopped in the same way, at
once, when its pass walk leaves a region with a tile count other than the
region's or ends a walk over the layer with regions that do not cover it, or
when a DMA client reports the end of an activation or weight fill, a staging
read or a write-out that no command asked for. A stop that has not ended
after the same count of quiet cycles sets its status once the manager is
quiet, without waiting further. A stop that waits for a write response
therefore waits for it or for TIMEOUT. So every job ends, whatever control
state a fault leaves behind. The end of a job also returns the control state
of every unit to idle, so the next job starts from the same state as after a
reset, apart from the registers.

A timeout ends the job at once, also during the descriptor fetch, which then
ends with TIMEOUT rather than DESC_BUS_ERROR. TIMEOUT counts the cycles in
which a transaction is outstanding or a VALID is offered and no handshake, read
beat or write response occurs on the AXI4 manager. The count is compared in
every cycle with the TIMEOUT value of that cycle, so a value written during a
stall acts at once, and a value of 0 acts as 1. Once a job has ended, whatever
ended it, the block offers no new address for it and no write data other than
the beats of an address already offered. Read data and write responses still
owed to it are accepted and dropped, and never reach the next job. When a job
ends with transactions outstanding, as after a timeout, STATUS.BUS_BUSY is set no later than the status and stays set until every
outstanding transaction, including an address or data VALID offered and not yet
accepted, has been answered or the block is reset. It blocks new jobs while set.

The job times out in the TIMEOUT-th such cycle in a row, and its status is
visible 3 cycles later, or 2 cycles later during the descriptor fetch.
BUS_BUSY is set in the cycle after the TIMEOUT-th. A timeout during a stop
ends the job with TIMEOUT.

6.5 Retry
---------

A tile pass is one sub-block of up to 8 tiles times one k-group (units
specification, section 2.1). A detected fault that is not corrected fails the
pass in which it was found, and the pass runs again from the inputs and
weights still held on chip, together with every later pass that had started.
A fault found while the pass's results are drained from data still held on
chip (a lane relation or output-transform failure on the final values, a
staging double error in the read-back before the write-out) repeats only
the drain of that pass. A single correctable error never fails a pass.

Each pass can fail twice. Its third failure stops the job with status FAULT
and sets SUSPECT to the source of that failure (section 6.3). A double error
in a staging word that is read for the write-out also stops the job with
FAULT and SUSPECT 20, because the pass has already been committed. Failures
of different passes are counted apart, so transients spread over many passes
never stop a job.

A retry reads DRAM again only after a double error in a RAM that holds DRAM
data. An activation double error rereads the 4 x 4 input patch of the tile
whose window read the word, for every channel. Every channel is read because
the activation banks are written whole pixels at a time (C bytes from DRAM,
in channel order). At C = 2,048 the refetch reads 16 pixels of 2,048 bytes
(1,024 beats). A weight double error rereads
the (kb, cb) block that holds the failing row (576 bytes, or 64 for a 1x1
layer). In the sparse build a weight bank double error rereads the 96-byte
block of the failing word (3 beats, or 4 when C is not a multiple of 8),
and double errors in more than one block reload the k-group (section 5.4).
A parameter
double error the parameters of the pass's k-group. In a layer with C above
512 the weight rows of every pass are read again by its rerun, so a weight
double error there needs no refetch of its own.

Every output byte of a job that ends OK is written exactly once, after the
last retry of its pass. After a stop, only passes that completed before the
stop are written, each exactly once. JOB_CYCLES includes the time of every
retry, and BUSY_CYCLES counts the array cycles of reruns as well.

7 Arithmetic
============

7.1 Convolution
---------------

Inputs d and weights g are int8. For a 3x3 layer with pad p (0 or 1) the exact
result is

``acc[y][x][k] = sum over c < C, r < 3, s < 3 of d[y + r - p][x + s - p][c] x g[k][c][r][s]``

where input pixels outside the tensor are zero. A 1x1 layer gives
``acc[y][x][k] = sum over c of d[y][x][c] x g[k][c]``. The block computes 3x3
layers as Winograd F(2x2, 3x3) with the scaled weight transform 2G, so its
output transform yields 4 x acc, which is divided by exactly 4 as
``(Y + 2) >>> 2``. The dense result equals acc bit for bit.

7.2 Post-processing
-------------------

Each output channel k has bias b, multiplier m and shift s (section 5.3). The
int8 output is computed from acc with 64-bit intermediate values:

1. t = sat32(acc + b), where sat32 clamps to [-2^31, 2^31 - 1].
2. p = t x m, a signed 64-bit product.
3. q = p for s = 0, and q = (p + 2^(s - 1)) >>> s for s > 0 (half up,
   arithmetic shift). The sum is exact, so it needs 65 bits; the same value is
   (p >>> s) + bit s - 1 of p.
4. q = max(q, 0) when RELU is set.
5. out = q clamped to [-128, 127].

7.3 Partial tiles and channels
------------------------------

Channel counts that are not a multiple of 8 are padded with zero channels on
chip. Output tiles at the right and bottom edges can be partial. Their missing
pixels are computed and never written.

7.4 Accumulator range
---------------------

The transformed values are bounded by the int8 operands. Each entry of V = B^T
d B is a sum of four pixels with signs, so abs(V) is at most 4 x 128 = 512. Each entry of U = (2G) g (2G)^T is a sum over the taps with a
total weight of at most 3 x 3 = 9, so abs(U) is at most 9 x 128 = 1,152. One
Winograd position accumulates C products of a V and a U, which for the
largest C gives the bound below.

``abs(M) <= 2,048 x 512 x 1,152 = 1,207,959,552 < 2^31``

So the 32-bit accumulators of the data lanes never wrap for any layer within
the limits. The checksum lane adds the eight data lanes and can reach eight
times that bound, so it wraps, and its relation to the data lanes is checked
modulo 2^32. Each output Y = A^T M A adds nine entries of M with weights 1 and
-1, so abs(Y) is at most 9 x 1,207,959,552 = 10,871,635,968, which is below
2^34 and fits the 36-bit output transform with its sign. The exact result is
Y = 4 acc, and abs(acc) is at most 2,048 x 9 x 128 x 128 = 301,989,888.

7.5 Busy cycles
---------------

A dense 3x3 layer keeps the arrays busy for T x KB x CB cycles, with T the
number of 2x2 output tiles, ceil(Ho / 2) x ceil(Wo / 2), KB = ceil(K / 8) and CB =
ceil(C / 8), when no sub-block is partial. The 56 x 56 x 64 to 64 layer with pad
1 has 784 tiles and 50,176 busy cycles.

A 1x1 layer keeps the arrays busy for T x KB x CB cycles in the same way, with
T the number of 4x4 output tiles, ceil(H / 4) x ceil(W / 4). Each array
computes one pixel of a tile, so a 56 x 56 x 64 to 64 layer has 196 tiles and
12,544 busy cycles.

In the sparse build the arrays take their blocks at their own pace, and a
cycle counts as busy when at least one array takes a valid (tile, weight
block) pair. A pass of T tiles counts, in each chunk, T cycles per block of
the array with the most blocks in that chunk, so the 56 x 56 x 64 to 64 layer
with every array at 25 or 26 blocks per pass counts 196 x 26 x 4 = 20,384
busy cycles.

8 Limits
========

The layer limits are H and W from 1 to 4,096 (at least 3 for OP 0), C from 1
to 2,048 and K from 1 to 4,096. The dense build runs 3x3 and 1x1 layers over
all of these limits. The sparse build runs 3x3 layers over all of them when
no array has more than 64 blocks in a k-group (section 5.4), and 1x1 layers
with C up to 512. A 1x1 layer with C above 512 ends with BAD_WEIGHTS in the
sparse build.

A layer with C above 512 streams its weights once per pass, so each weight
byte serves fewer multiplies. A 3x3 layer is then bound by the weight fetch
(about 72 bytes per busy cycle against the bus's 32) and runs at well under
the utilization of a shallower one. The README gives measured figures. A 1x1
layer needs 8 bytes per busy cycle, which the bus carries, and its weight
rows are written into the store at the rate the arrays read them.
