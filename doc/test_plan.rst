=====================================
Skoll-CNN Test Plan
=====================================

1 Approach
==========

Expected values come from the layer reference model in ``dv/model`` or from an
independent implementation inside a unit testbench, never from the design. The
reference model's int32 accumulations are checked against onnxruntime's
ConvInteger, and its requantization against an independent Python
implementation of the interface specification, section 7.2.

Every top-level run starts from random register state
(``+verilator+rand+reset+2``), has the bound checkers and assertions on, and
uses the AXI4 memory model with random latency and backpressure on every
channel. The write-once checker sees every write beat of every job. A cycle
watchdog fails a run that hangs. Seeds are fixed and named in
``dv/run_tests.py`` and ``dv/unit/Makefile``.

A failing run fails CI unless ``dv/known_issues.txt`` lists it with what may
fail: a unit testbench run with the case that its failure lines name ahead of
their first colon (after any time stamp), a top-level run with a regular
expression that must match the whole text of each of its failure lines. Such a
run passes the tally only when every failure that its testbench counts is
printed and matches, and the run ends as its testbench ends a failed run. A
crash, a time-out, the watchdog, a simulator error or a failure of any other
case or check still fails it. An entry for a feature not yet built, a missed
figure or a weakness excuses no run.

2 Tests
=======

2.1 Model
---------

The model tests are listed below (``make test-model``).

=====================================  ===============================================
Test                                   Checks
=====================================  ===============================================
test_model.py, ConvInteger             int32 accumulations against onnxruntime on the
                                       layers in ``dv/tests/cases``, among them C =
                                       2,048 with every input -128, which reaches the
                                       largest accumulation of either sign
test_model.py, 1x1 ConvInteger         int32 accumulations of 12 random 1x1 layers
                                       against onnxruntime: H and W from 1, C in the
                                       range of every 1x1 region shape up to 2,048,
                                       K to 149, and every input -128 in three of them
test_model.py, Winograd                Winograd accumulations equal direct ones and
                                       a NumPy Winograd reference over the whole
                                       12-bit range of U. A C = 2,048 layer whose M
                                       reaches 2^31 wraps as int32, and a U of 2,048
                                       is rejected
test_model.py, packing and checks      3x3 and 1x1 weights packed at the addresses
                                       of 5.2, and ten layers with an illegal
                                       operation, H, W, C, K or ReLU rejected by the
                                       descriptor check
test_model.py, requantization          7.2 against Python integers, extremes
                                       included, and through the parameter table of
                                       a 1x1 layer with its ignored bits random
test_model.py, sparse format           The byte layout of one block by example.
                                       Random layers with 60% zero blocks (C up to
                                       600, several k-groups and chunks), with
                                       balanced and with random guest marks: the
                                       stream equals an independent packer byte for
                                       byte, has the length of 5.4, and reads back
                                       exactly through the model and through an
                                       independent reader
test_model.py, sparse format errors    A guest mark on an empty position, 65 blocks
                                       for one array (in the first and in a later
                                       k-group, and dense weights with C = 520), a
                                       stream that ends 32 bytes past 2^40 while one
                                       that ends at 2^40 is read, short streams and
                                       weights outside 12 bits. Each gives its own
                                       code, and the independent reader agrees
test_model.py, guest balancing         Over 400 sets of block counts per position,
                                       among them all-zero and all-full positions and
                                       one position holding every block. The split
                                       equals an independent ring prefix sum wherever
                                       that is valid. Every array gets the floor or
                                       ceiling of the mean wherever a max-flow shows
                                       it possible, and otherwise the largest count
                                       meets the bound of the fullest arc of
                                       positions and the smallest is the largest the
                                       max-flow allows. Eight target-layer masks of
                                       410 blocks give 25 or 26 blocks per array and
                                       104-cycle passes, and over 2,000 such masks
                                       the largest count meets the arc bound and the
                                       masks that defeat the ring prefix sum or the
                                       split into 25 or 26 are counted and printed.
                                       Per-chunk counts and pass cycles for layers
                                       with several chunks
test_model.py, sparse layer            Every 3x3 case in ``dv/tests/cases``,
                                       transformed and stored with every block, with
                                       no, balanced and random guest marks: output
                                       and accumulations equal the dense model and
                                       direct convolution, or the overflow code where
                                       an array would hold more than 64 blocks (C
                                       above 512, some random marks). Small random
                                       sparse layers with weights over all 12 bits
                                       against an independent NumPy reader, Winograd
                                       convolution and requantization
test_model.py, sparse lane sum         C = 2,048, every input -128 and U = -2,048 at
                                       position 5 on one and on eight lanes: all
                                       256 cbs stored overflow the 64-block limit,
                                       and 128 cbs give every such lane 2^30, the
                                       largest legal lane sum (DR-21)
=====================================  ===============================================

The sparse tests check the model and the format of the interface
specification, section 5.4. The top-level tests of the sparse build are in
section 2.7.

2.2 Unit testbenches
--------------------

Only the hardest units have testbenches of their own (``make test-unit``).

=====================================  ===============================================
Testbench                              Checks
=====================================  ===============================================
dv/unit/secded                         Every single flip corrected, double flips
                                       detected, at widths 9, 32, 64, 70 and 96;
                                       the word decode of the activation, weight
                                       and accumulator shapes with 0, 1 or 2 flips
                                       in each codeword, data and both flags per
                                       codeword
dv/unit/spad_bank                      Read-after-write order of one RAM bank against
                                       a reference memory and SECDED encoder: held
                                       write answered only for its own address,
                                       one-port and two-port halves
dv/unit/ram                            The ASAP7 macro tiling of ``sk_ram_1rw`` and
                                       ``sk_ram_1r1w`` (``SK_ASAP7_MACROS``, with the
                                       macro models) against a reference memory, on
                                       14 shapes: every scratchpad RAM shape, shapes
                                       that reach the macros no scratchpad RAM uses,
                                       and depths that leave a row of macros partly
                                       empty. Each RAM is filled, then takes random
                                       reads and writes, at times confined to four
                                       words so that reads meet recent writes. Read
                                       data is compared in every cycle, because it
                                       must hold between reads, and a two-port read
                                       of the word written in the same cycle must
                                       return the old word
dv/unit/spad_sparse                    Scratchpad of the sparse build against the
                                       testbench's own memories and SECDED encoder:
                                       home and guest V reads (codeword 1 of the V
                                       word of array r holds the V of array r - 1),
                                       weight bank codewords, block list entries,
                                       per-array accumulator addresses beside drain
                                       reads, reads right after a write; single
                                       flips corrected and counted on corr_inc,
                                       double flips reported with source, half and
                                       address, the per-array bank and list
                                       double error flags of the decoder with
                                       the bank word address, the
                                       report order when several meet in one
                                       cycle, bank and list writes through either
                                       of the two write ports, and a reset in
                                       address, double errors on five ports in one
                                       cycle (V, weight bank, block list,
                                       accumulate and drain) each reported once,
                                       one per cycle in the port order, and a
                                       reset in
                                       mid-traffic followed by writes in its first
                                       cycle that are read back in the next
dv/unit/xform                          V fill against a reference transform, padding
                                       at every edge, weight rows and checksum
                                       weights, sum check silent on clean data and
                                       firing on forced flips, the slot named with
                                       every returned activation read. 1x1 windows
                                       and weight rows in every region shape and
                                       bank rotation, with pixels past the bottom
                                       and right edges, each window read at one
                                       address. Flips in the tile select, window
                                       and rotation registers reported as address
                                       failures. A flip on either side of the
                                       weight transform leaves the other intact,
                                       and a flip of any bit of the row tag
                                       pipeline leaves every row unchanged
dv/unit/cluster                        Accumulator words after every pass, n_kb 1 and
                                       8, partial sub-blocks, checksum wrap, lane and
                                       V parity checks on forced flips in V (column
                                       0 included), partial sums and weights, the
                                       pass tag of every report; swap tags cleared
                                       and made in the row skew and in the checksum
                                       column's chain, with the slot and syndrome of
                                       the first lane report
dv/unit/cluster_sparse                 Sparse build: random lists per array (kb,
                                       guest and cb in list order, up to 3 chunks),
                                       1 to 4 slots, back-to-back passes on
                                       alternating halves, every accumulator word
                                       (lanes, checksum lane, count, words not
                                       written) against the sum of U x V in the
                                       testbench; blocks back to back, first read
                                       and ``sw_done`` cycles, ``cl_rd_pass`` on
                                       every return, single-bit flips in bank
                                       codewords corrected, a partial sum flip
                                       reported by its own array; commands taken
                                       while another runs start in the cycle after
                                       its last bank read (DR-17); the read-ahead
                                       dropped by a k-group load with the same
                                       lengths, a list repair, a stop while idle,
                                       a stop in a pass held high until that pass
                                       and the one waiting behind it are answered
                                       and the issue has been quiet for 64 cycles
                                       (as the sequencer holds it), and reset
                                       (DR-18); reset in mid-traffic with sw_ready
                                       low and a command in the first cycle after
                                       it; a lane failure in the last block of the
                                       slowest array with the next pass waiting,
                                       then both passes rerun exactly
dv/unit/out                            3x3 and 1x1 drains against the interface
                                       specification's post-processing written again
                                       in the testbench: every staging word written
                                       and read back once, nothing outside the pass,
                                       no report on clean data; the staging writes
                                       and read-back go through the scratchpad's
                                       own staging bank and check port, every word
                                       poisoned with a double error beforehand, and
                                       each read-back must return the word last
                                       written to its address; a corrupted lane, a
                                       wrong update count, a flip in the output
                                       transform's copy of M and a staging double
                                       error each give exactly the expected report;
                                       a flip in the held command, drain loop,
                                       accumulator read address, item tag, output
                                       row or staging write address gives exactly
                                       one kind 7 report naming its check, and the
                                       drain ends;
                                       resets in mid-drain with the next command
                                       raised in the first cycle after reset; drain
                                       length of 64 items; a flip of any quotient
                                       bit while it feeds post-processing gives
                                       one output-transform report for its slot
                                       before dr_done. The sparse build of this
                                       bench (SPARSE = 1) runs the same cases on
                                       4-slot drains, with home and guest words,
                                       expected counts from a model of the
                                       decoder's count port and a third of the
                                       words unreached and filled with stale data;
                                       it adds a count fault in a guest word, a
                                       lane fault in a home word, a double error
                                       in a guest word and a flip in the home and
                                       guest add, and wrap drains whose home and
                                       guest lanes are 2^30 or more in magnitude
                                       with one sign per lane, so that many add
                                       past the int32 range, with no report and
                                       exact staging words (DR-21). A second bench
                                       (tb_dma_wr) checks every output byte of 3x3
                                       and 1x1 write-out passes, written once at its
                                       NHWC address from the right staging byte,
                                       with partial tiles, random strides and piece
                                       backpressure. A third bench (tb_dma_bus)
                                       runs the whole DMA against a memory that
                                       withholds answers: the timeout pulse is
                                       checked in every cycle against the interface
                                       specification's rule, with TIMEOUT lowered
                                       and raised during stalls; after a timeout or
                                       the units' clear, with a pixel split at 4 KB
                                       in every position of the write order, no
                                       address is offered anew, nothing is
                                       reported, and BUS_BUSY is high while an
                                       answer is owed and clears after the last
dv/unit/seq                            Sequencer with stub neighbours: every V fill,
                                       drain and write-out against the loop nest of
                                       the unit specification, and in dense cases
                                       every k-group fill (half, kb0, nkb, cb0,
                                       ncb, rows, parameters, row0) and the fill
                                       count; one failure in V fill
                                       and accumulate and a V double error, each
                                       rerun from the commit point; a V double error
                                       of one pass while another pass drains, which
                                       still commits; one output-transform failure
                                       in the drain, which repeats only the drain;
                                       one, two and three drain failures of one pass
                                       (the third stops the job with the output
                                       transform as suspect, with no V refill and no
                                       rewind); a staging double error in a drain
                                       while the next pass accumulates; an update
                                       count failure, rerun from the commit point; a
                                       lost V fill done, a lost drain done, and an
                                       output unit that stops taking drains (FAULT,
                                       source 26, within three progress bounds); two
                                       failures of one pass retried and a third
                                       stopping the job with no further attempt;
                                       one failure in each of three passes; aborts,
                                       SLVERR, DECERR and timeout with passes in
                                       flight and with committed passes still
                                       waiting for the write client. The transform
                                       stub keeps the V fill timing (vf_near, two
                                       fills in flight, tagged reports), and no V
                                       read may meet the writes of a fill. In the
                                       sparse build the walker stub holds a running
                                       and a waiting command and returns each tag
                                       with its done; a dropped chunk command
                                       followed by answered ones, for a first chunk
                                       and for a last chunk answered by the next
                                       pass's first, gives one lost-command entry at
                                       the next done, well inside the bound. With
                                       a DMA stub that keeps the bus waiting: a
                                       slow fill and a slow k-group load past the
                                       job and load bounds end OK with no entry,
                                       a stop owed a write response waits for it,
                                       and a lost load or reload is repeated or
                                       rewound only once the decoder is idle
dv/unit/sparse_dec                     Sparse decoder against streams packed by the
                                       model from random U: 40 random 3x3 layers (C
                                       1 to 300, K 1 to 80, occupancy 10% to 90%,
                                       balanced and random guest marks), every
                                       k-group in turn by sd_first and then the
                                       next, a random quarter reloaded by sd_again;
                                       16 random 1x1 layers; each format error (a
                                       GUEST bit without OCC, an array past 64
                                       blocks, a stream past 2^40) and a 1x1
                                       k-group past 64 blocks, each ending with
                                       sd_err and no run left; a stream ending
                                       exactly at 2^40, which loads; a flush at a
                                       random cycle of six loads followed by a clean
                                       load; a reset at a random cycle of four
                                       loads, with every port idle in reset and the
                                       next command raised in the first cycle after
                                       it. Every bank word and list entry is
                                       checked against the testbench's own list
                                       built from U, written exactly once and never
                                       past sd_len, with sd_len and every
                                       (array, kb_local, guest) count. The memory
                                       model answers runs in order with random
                                       latency, beat gaps and run backpressure. A
                                       second build (VIA_DMA) runs the same cases
                                       through sk_dma to an AXI4 memory, with
                                       random parameter fills of the weight client
                                       in the same read slot, each checked against
                                       the parameter table, and the flushes as
                                       dma_stop. Eight loads whose table bytes are
                                       rewritten in memory once every table of the
                                       k-group has been read must keep the layout
                                       of that first read. Eight random 3x3
                                       k-groups get list double errors on one to
                                       three arrays: the rebuilt lists are checked
                                       entry by entry, with no memory read and no
                                       bank write; with a bank double error as
                                       well, and with two flipped bits in a kept
                                       table row, the k-group is loaded again and
                                       checked whole; one flipped bit in a kept
                                       row still allows the rebuild. A list error
                                       on a 1x1 k-group reloads it. Eight more
                                       random 3x3 k-groups get a bank double
                                       error in one block, reported once or
                                       twice: exactly that block's run is read,
                                       and its four bank words and its list
                                       entry are written once with the loaded
                                       values, nothing else; bad words in two
                                       blocks reload the k-group. The load rate
                                       of a 64-channel k-group is printed
=====================================  ===============================================

2.3 Top-level tests
-------------------

The top-level tests of the dense build are listed below. ``make test-top``
runs every one of them except rate_c256, rate_c512, rate_c2048 and
conv1_rate, which run in ``make test-long`` only (section 4), and
one_layer.

=====================================  ===============================================
Test                                   Checks
=====================================  ===============================================
regs_reset                             Reset value and access type of every register
desc_errors                            Every descriptor check with its status, HALTED,
                                       RESTART, interrupt, no data read
dense_random                           Rings of random dense 3x3 layers (odd and small
                                       H and W, C and K not multiples of 8, pad 0 and
                                       1, strides with slack) against the model
dense_target                           56x56x64 to 64, pad 1: exact output, busy
                                       cycles 50,176, utilization against 85%, and
                                       the memory latency used
act_fill_rate                          A read beat in every cycle, 32 bytes per cycle,
                                       from the first beat after the descriptor to the
                                       last before the first write address (DR-14)
reset_mid                              Reset in mid-traffic on reads and on writes,
                                       an AXI4-Lite access in the first cycle after
                                       reset, then a full job
ring_wrap                              Rings of 2, 3 and 5 entries, each running twice
                                       its size plus one random jobs with the ring
                                       refilled as the head moves, and RING_SIZE and
                                       RING_BASE changed while the queue is idle. In
                                       the ring of 5, a full ring written with RUN
                                       clear starts nothing until RUN is set,
                                       RING_BASE moves while a long job runs, and a
                                       job with a bad size halts the queue with jobs
                                       behind it until RESTART. Each end is checked
                                       for STATUS, JOB_COUNT, IRQ_STATUS and the
                                       output. Every descriptor is fetched once, from
                                       its own slot, in ring order, in the rings of 3
                                       and 5 some RING_TAIL writes land during a job,
                                       and the drained ring starts nothing
irq_status                             DONE pending with the enables clear raises irq
                                       only once enabled. IRQ_STATUS is
                                       write-one-to-clear, and writes of 0, of ERROR,
                                       of the reserved bits and with byte 0's strobe
                                       clear leave DONE set. A job without IRQ_ON_DONE
                                       sets nothing. A bad OP, a read SLVERR, a write
                                       DECERR, ABORT and a RAM double error each raise
                                       ERROR alone and halt the queue with a job
                                       waiting, and ERROR is cleared before or after
                                       RESTART. RESTART while not halted changes
                                       nothing. RUN cleared during a job lets that job
                                       end and holds the next two until RUN is set
error_log                              Two single-bit RAM flips: OK, CORR_COUNT 2 on
                                       two reads, an empty log, no suspect, and
                                       CORR_COUNT cleared by a write. A double error
                                       put back after every write in an activation
                                       word, a weight row and a staging word (of the
                                       first and of the second pass): FAULT, three log
                                       entries with source, tile and syndrome,
                                       SUSPECT, no byte of the failing pass and the
                                       committed passes exact and once, and ERRLOG_POP
                                       empties the log. 17 bus errors: 16 entries kept
                                       in order with ERR_ADDR, the last dropped with
                                       OVERFLOW, which clears only on a write of 1 to
                                       its own bit. Then a clean job with an empty log
                                       and CORR_COUNT 0 (DR-3)
queue_meet                             Register writes that meet a job: IRQ_ENABLE
                                       written during a job, and TIMEOUT lowered
                                       during one (TIMEOUT, BUS_BUSY clearing, no log
                                       entry). ABORT while idle, twice in one job (one
                                       ABORTED), while halted and during the stop of a
                                       bus error (the bus error stays the result).
                                       RING_TAIL written 0 to 80 cycles after a
                                       descriptor fetch (21 delays): every job fetched
                                       once, in order, and exact. ERRLOG_STATUS and
                                       the oldest entry read while an entry is pushed,
                                       and ERRLOG_POP 0 to 50 cycles after an error
                                       beat (20 delays): the new entry is always kept.
                                       RESTART during a job is ignored
header_sync                            include/sk_regs.h against the interface
                                       specification: register names and offsets,
                                       constants and descriptor packing. The whole 4
                                       KB register space is read after reset, after
                                       writes to every read-write register, after a
                                       job with a corrected error, a bus error and a
                                       FAULT, and after a second reset: each header
                                       register holds its expected value and every
                                       other offset reads 0
bus_errors                             SLVERR and DECERR on an activation read in the
                                       last region, a weight read of the second
                                       k-group and a write of a pass in mid-layer: the
                                       bus status, ERR_ADDR of the first failing
                                       burst, a first log entry of source 24 and kind
                                       6, the status within the stop bound of the
                                       error response with nothing outstanding, and
                                       written bytes exact and once in whole passes in
                                       order. Then a clean job
timeouts                               TIMEOUT 2,000 with a read burst dropped in the
                                       first fill, WREADY held low from the start, and
                                       AWREADY held low after the first write
                                       response: TIMEOUT with BUS_BUSY, 1,998 to 2,064
                                       cycles after the last bus activity, and no log
                                       entry. A job pushed with RESTART waits, with no
                                       read, while BUS_BUSY is set, and runs OK and
                                       exact after a reset (dropped read) or once the
                                       memory answers and BUS_BUSY clears. Written
                                       bytes exact and once (DR-4)
abort_reads                            ABORT with reads in flight (read latency 60 to
                                       120), in the first fill and in mid-layer once a
                                       write has been answered: ABORTED within the
                                       stop bound, nothing outstanding at the status,
                                       read data still taken after the abort, no write
                                       in the first case and at least one whole pass
                                       written in the second, written bytes exact and
                                       once in whole passes in order. Then a clean job
edge_shapes                            14 3x3 layers of edge sizes, pad 0 and 1,
                                       through a ring of 3 entries: H and W from 1 to
                                       33 (one pixel, one row, one column), C of 1 to
                                       512 and K of 1 to 200, mostly not multiples of
                                       8, and pixel strides above C and K except on
                                       every fourth layer. Each OK and exact with its
                                       interrupt
no_hang                                12 random jobs (``+JOBS=`` sets the count),
                                       each with one random event: none, a read error
                                       in the input, weights or parameters, a write
                                       error, or ABORT 20 to 4,000 cycles after the
                                       start. The result is one that the first event
                                       allows, the status comes within the stop bound
                                       of that event (or the job bound) with nothing
                                       outstanding, ERR_ADDR names a bus error, and
                                       the output is exact, or written exact and once
                                       in whole passes
fault_last_tile                        Four passes of 8 tiles (8x16x20 to 20, pad 1)
                                       with write responses after 400 cycles, so the
                                       third pass still writes while the last one
                                       drains: a staging double error and an
                                       accumulator double error in the last tile, and
                                       a partial sum flip in the last accumulate, each
                                       in its own job with writes outstanding. Each
                                       logged with its source, kind and syndrome, the
                                       RAM errors with their tile, OK and exact after
                                       a retry of the pass, and no suspect (DR-2,
                                       DR-3)
ram_double_errors                      One double error per RAM on 8x16x20 to 20, pad
                                       1 (four passes, CB 3, KB 3), each in its own
                                       job: an activation word after the fill, a V
                                       word and an accumulator word of the last pass,
                                       a weight row before the last pass reads it, a
                                       staging word before its check and a parameter
                                       word after the fill. Each logged with its
                                       source (16 to 21), kind 5, tile and syndrome,
                                       CORR_COUNT 0, OK and exact after the refetch or
                                       rerun, and no suspect (DR-3, DR-10, DR-15)
spad_two_dbe                           An activation word read by a V fill and an
                                       accumulator word read by a drain, both with a
                                       double error in the same cycle: OK, exact
                                       output, one log entry for each, SUSPECT 0
retry_third_failure                    One partial sum flipped in the last pass on
                                       each of three runs, writes outstanding:
                                       FAULT, SUSPECT names the array, three log
                                       entries, every earlier pass written once and
                                       the last pass not at all (DR-2, DR-16)
retry_weight_dbe                       A lane failure, then a weight double error
                                       read by the rerun: the failing (kb, cb)
                                       block alone is read again and the job ends
                                       OK and exact
retry_stages                           One transient in V fill, accumulate and
                                       drain (a staging double error, which repeats
                                       the drain), and one activation double error,
                                       on a 12x12x64 to 64 layer: OK, exact, and the
                                       added cycles printed and held to two passes
                                       plus one refetch (DR-3, DR-8, DR-10)
retry_target                           The same four faults, each in its own job, on
                                       the dense target layer (56x56x64 to 64, pad
                                       1, memory latency 40) about 40 passes in: OK,
                                       exact, and the added cycles printed and held
                                       to 2 x 512 cycles plus one refetch of a 4 x 4
                                       patch, bounded at 88 cycles (the latency, 32
                                       beats and 16 cycles), 1,112 in all (DR-3,
                                       DR-8)
retry_stream                           C = 520 and 600 (streamed rows): a lane
                                       failure in the second pass, and a double
                                       error in a streamed row after its first
                                       write. Each job ends OK and exact, and a
                                       rerun pass streams its rows again
retry_chunks                           16x16x192 to 80, pad 1 (three chunks per
                                       pass, five k-groups), one fault in chunk 2 of
                                       a pass early in the layer: a partial sum
                                       flip, and in another job the parity bit of
                                       one channel flipped in a V write of that
                                       chunk before the V encoder. Each job ends
                                       OK and exact with one rewind, no drain
                                       repeat, the first V fill after the rewind
                                       at cb 0 of the commit point, and only lane
                                       or V parity entries of the flipped array in
                                       the failing pass (DR-13). Also in the
                                       sparse build's list, with every block
                                       stored
retry_dropped_update                   The same layer shape, one job each with the
                                       accumulate stage's valid bit of one item
                                       cleared in chunk 1 and in chunk 2 of a pass,
                                       neither the pass's first cb nor its last
                                       item (all 16 arrays in the dense build, one
                                       array in the sparse build): update count
                                       entries only, syndrome CB - 1, source 0 in
                                       the dense build and the array in the
                                       sparse build, one rewind and no drain
                                       repeat, OK and exact (DR-15). Also in the
                                       sparse build's list
retry_dropped_first                    16x16x8 to 80, pad 1 (one cb, so every
                                       accumulator word takes one update, written
                                       without a read): that first update of one
                                       item dropped in a pass whose accumulator
                                       half was used two passes before, so the
                                       word left there holds the expected count
                                       of 1. It must be logged and rerun, OK and
                                       exact (DR-15). Also in the sparse build's
                                       list
retry_bound                            12x12x160 to 72 (three chunks, three
                                       k-groups): a partial sum flip in a later
                                       chunk of one pass on two attempts and of the
                                       next pass on two attempts, OK and exact
                                       after four rewinds; one pass failing on
                                       three attempts, FAULT, SUSPECT naming the
                                       array, two rewinds, every entry a lane
                                       failure of that pass, the passes before it
                                       written whole and once and no other. On
                                       16x16x64 to 128 (two k-groups), three passes
                                       in flight failing in one attempt (a lane
                                       failure in the last block of the oldest, a
                                       V double error read by the first block of
                                       the next, an input-transform failure in the
                                       youngest's V fill): one rewind, the three
                                       entries in their passes, OK and exact
                                       (DR-16). The sparse build's list runs the
                                       first two jobs with every block stored, and
                                       checks the bytes written after the stop
                                       for exactness and write-once only. A lane
                                       failure is logged again at every later
                                       write of its word, in the sparse build
                                       until the arrays end the chunk commands
                                       they hold, so the log may overflow there;
                                       every entry kept must be one expected
detect_xform_addr                      One flip each in an activation read address
                                       and enable, the V fill command, the slot
                                       issue counter, and the V write address,
                                       half and enable: a kind 7 report from
                                       source 22, a rewind, OK and exact (DR-9)
detect_acc_tag                         One flip each in the cluster's kb, slot,
                                       half, first and pass tags and in the
                                       accumulator read address, write address
                                       and write half: a kind 7 report from
                                       source 25, a rewind, OK and exact (DR-9)
detect_decoded                         One flip each in the codeword output
                                       register of the drain, activation and
                                       weight ports: corrected in the reader, no
                                       report, no rewind, exact
detect_fill_overlap                    A flip of the activation read half: a kind 7
                                       report from source 22, a rewind, OK and
                                       exact. An activation double error read by
                                       the first window of the second pass while
                                       the first pass's fill is still in flight:
                                       the second pass's patch is refetched, the
                                       log names its tile, OK and exact
detect_drain_addr                      One flip each in the output unit's held
                                       drain command, kb loop counter,
                                       accumulator read address, item tag,
                                       output row and staging write address: a
                                       kind 7 report from source 23, a rewind,
                                       OK and exact (DR-9)
deep_channels                          C = 513, 520 and 2,048, pad 0 and 1, K not a
                                       multiple of 8, one tile column and row past the
                                       region shape, so edge regions and sub-blocks
                                       are partial
region_bounds                          C on both sides of every region-shape boundary
                                       of the bank rule (320 and 321, 544 and 545, 904
                                       and 905, 1,360 and 1,361), shaped as above
deep_extremes                          C = 2,048 with every input -128 and filters of
                                       all -128 or all 127, parameters centred on the
                                       largest accumulations, so an error below 128
                                       shows in the int8 output
dim_limits                             W = 4,096 with H of 2 and 3, H = 4,096 with W
                                       of 3 and 4, K = 4,096 with C of 1 and 3
thin_layers                            H or W of 1 and 2 with pad 1 across region
                                       shapes and up to C = 2,048, and C = 1
wide_random                            Rings of 12 layers drawn over the whole space
                                       (C to 2,048, K to 4,096, H and W to 300), each
                                       favouring deep C, large K, large H or W, or
                                       none, within a cycle estimate
rate_c256, rate_c512, rate_c2048       Utilization of 28x28x256 to 256, 14x14x512 to
                                       512 and 14x14x2,048 to 64, pad 1, memory
                                       latency 40 cycles, printed as information
stride_limits                          Pixel strides of 2^16 bytes and more: row
                                       strides one below the product and products
                                       past 2^32 end with BAD_STRIDE, exact row
                                       strides run and are checked
vfill_ready_hold                       Transform ready held low for random stretches;
                                       every V fill command is held until taken and
                                       the output is exact (C from 65 to 200)
detect_swap_skew                       A swap tag cleared and one made, in the skew
                                       of a data row and in the checksum column's
                                       chain of a random array: lane failures of
                                       that array only, a rewind for a cleared
                                       swap, OK and exact
flip_no_hang                           Swap tag flips in a checksum-column PE and a
                                       data PE, once and in all three runs of a
                                       pass, and a cb count of 0 and of 10 in the
                                       input transform: OK and exact, or FAULT
                                       with the array as suspect within the stop
                                       bound, never a job without an end
flip_completion                        The input transform's issue state cleared in
                                       the V fill of the last pass, its last-window
                                       marker cleared in a V fill of pass 2, and the
                                       output unit's state moved from drain to idle
                                       in the drain of pass 2: each job OK and exact,
                                       with a failure logged. The output unit's
                                       state moved from idle to its wait state
                                       between drains: OK and exact when the unit's
                                       own wait bound ends the state, otherwise FAULT
                                       with source 26 as suspect within three
                                       progress bounds of 1,024 cycles plus the stop
                                       bound, committed passes written whole
state_flips                            Every control state register (sequencer
                                       state, pass walk from scan to idle and from
                                       emit to region, recovery steps, output
                                       unit, input transform issue, DMA activation,
                                       weight and write clients, registers' job
                                       state) and the write client's read end
                                       flipped once from a working value to one
                                       bit away, each in its own job: the job ends
                                       within the stall bound of 131,072 quiet
                                       bus cycles and the stop bound after the flip, with a
                                       specified status, counted once, OK with
                                       every output byte exact and written once
                                       or any other status, and its error log may
                                       overflow; a clean job after each ends OK
                                       and exact. Also in the sparse build, where
                                       it adds the recovery's decoder load state
act_refetch_deep                       8x8x2048 to 64, pad 1 (2x2 regions, weights
                                       streamed): an activation double error after
                                       the first region's fill, OK and exact, the
                                       added cycles printed and held to two passes
                                       (4,608 cycles each, the weight fetch of 256
                                       blocks) plus one refetch of 16 whole pixels
                                       (1,080 cycles at latency 40), 10,296 in all
                                       (DR-10)
fault_campaign                         2,000 single-bit flips during jobs, at least 99%
                                       corrected, detected or harmless (section 2.5)
conv1_random                           Rings of 8 random 1x1 layers against the model
                                       and the write-once checker: H and W of 1 to 3
                                       and odd sizes, so edge tiles are partial, C
                                       in the range of each 1x1 region shape in turn
                                       (C above 512 streams the weights) and mostly
                                       not a multiple of 8, K above 64 in 40% of
                                       jobs, pixel strides above C and K, ReLU and
                                       random parameters
conv1_clean                            8 random 1x1 jobs one at a time, a third of
                                       them with only -128 and 127 as inputs and
                                       weights: OK, exact, an empty error log,
                                       CORR_COUNT 0 and no suspect (DR-6)
conv1_limits                           1x1 jobs with H = W = 1 (C of 5 and 2,048),
                                       W = 4,096 with H of 1 and 2, C = 2,048, K =
                                       4,096 with C of 3 and 1; OP 2 with WFMT 1
                                       ends with BAD_FORMAT, HALTED and no read
                                       outside the ring; a ring of a 3x3, a 1x1 and
                                       a 3x3 job
conv1_retry                            Double errors in the activation, V, weight,
                                       accumulator and staging RAMs and a partial
                                       sum flip on 1x1 jobs of four passes: each
                                       logged with its source and tile, OK and
                                       exact, the 64-byte weight block read again.
                                       The staging and partial sum faults fall in
                                       the last pass with the third pass's writes
                                       outstanding (DR-2). A weight double error
                                       read by the rerun after a lane failure:
                                       both logged, OK and exact
conv1_rate                             56x56x64 to 64 1x1 layer, memory latency 40
                                       cycles: exact output, busy cycles 12,544,
                                       utilization printed as information
conv1_campaign                         300 single-bit flips during random 1x1 jobs,
                                       the classes and rules of section 2.5, at
                                       least 99% corrected, detected or harmless
                                       (DR-6)
slow_memory_deep                       8x8x2,048 to 8, pad 1, TIMEOUT 0xFFFFFFFF, a
                                       memory that takes every address at once and
                                       presents each read beat with a chance of
                                       0.045 per cycle: OK, exact, every byte
                                       written once, an empty log, CORR_COUNT 0 and
                                       no suspect
timeout_split_write                    Four jobs of a 1x1 12x10x18 to 59 layer with
                                       its packed output at page offset 0xAE6,
                                       TIMEOUT 150, write responses held after the
                                       third burst and released 20 cycles after the
                                       status: TIMEOUT, no address of the job
                                       offered after the status, BUS_BUSY read set
                                       while any answer is owed, written bytes
                                       exact and once, an empty log; then a clean
                                       job. Also in the sparse build's list
write_owed_stall                       3x3 12x12x8 to 48, pad 1, TIMEOUT
                                       0xFFFFFFFF, the memory silent for 140,000
                                       cycles once 4 write bursts are issued with a
                                       response owed: the job waits and ends OK and
                                       exact. Then the same with ABORT written in
                                       the silence: ABORTED once the memory has
                                       answered, written bytes exact and once. In
                                       both a second job submitted at the status
                                       offers no address while the first is owed an
                                       answer and ends OK and exact, nothing of the
                                       first job follows its status, and BUS_BUSY
                                       covers every answer owed. Also in the sparse
                                       build's list
timeout_lower                          3x3 8x8x16 to 16, pad 1, TIMEOUT 100,000, the
                                       memory silent from the first data read,
                                       TIMEOUT lowered to 10 after 64 cycles of the
                                       stall: TIMEOUT within 16 cycles of the write,
                                       BUS_BUSY until the memory answers, nothing
                                       of the job after the status, then a clean
                                       job. Also in the sparse build's list
timeout_raise                          As timeout_lower with TIMEOUT 3,000 raised to
                                       100,000 after 60 cycles of the stall: no
                                       TIMEOUT before 100,000 cycles without
                                       progress, one within 64 cycles after. Also
                                       in the sparse build's list
one_layer                              A measuring aid in the dense build that no
                                       make target runs: one layer whose H, W, C, K,
                                       pad, operation and memory latencies come from
                                       plusargs (``+H= +W= +C= +K= +PAD= +OP=``
                                       ``+RLAT= +WLAT=``, 14x14x64 to 64 at latency
                                       40 by default), with ``+OP=2`` for a 1x1
                                       layer, ``+BP=1`` for backpressure and
                                       ``+EXTREME=1`` for every input and weight
                                       -128. Output against the model, and the job,
                                       busy and ideal busy cycles printed
=====================================  ===============================================

The tiles of a 1x1 layer are 4x4 output pixels (unit specification, section
2.5), so the 1x1 tests derive their passes, region shapes, RAM addresses and
expected busy cycles (tiles x KB x CB) from that geometry. The single jobs of
conv1_clean, conv1_limits and conv1_rate check BUSY_CYCLES as well.

The tests from deep_channels to rate_c2048 run their jobs one at a time,
except wide_random, which keeps a ring full. Each of those single jobs also
checks that BUSY_CYCLES equals tiles x KB x CB, since each valid (tile, weight
block) pair takes the arrays for exactly one cycle. Backpressure is on in every
one of these tests except the rate tests, whose memory never stalls, as in
dense_target.

For the bus tests the memory model can present read beats with a chance per
cycle, fall silent on every channel for a number of cycles, hold the write
responses of every burst from a given one on, and log every AR, AW and W
handshake with the cycle in which its VALID was first offered and the cycle
in which it was accepted. A job's status is taken as seen in the cycle in
which irq is first high. An address of the job offered after that cycle fails,
as does a W beat after it whose burst address was offered after it. An
address offered before the status may still be accepted later, as AXI4
requires. STATUS is then read every few cycles, and a read that finds BUS_BUSY
clear while the memory still owes an answer, or sees an address or data VALID
not yet accepted, fails.

2.4 Mutants
-----------

The mutant table ``dv/mutants/mutants.tsv`` holds 36 deliberate test bugs,
each a one-line RTL fault. Rows m01 to m30 were drawn once with shuf (seed
kestrel) across the seven built units, 15 in control logic and 15 in
datapath, and the later draws below add the others. ``dv/mutants/draw.py``
lists and classifies the candidate lines and picks each fault from its fixed
operator list. ``dv/mutants/run.py`` applies each fault to a copy under the
build folder and runs its test. The test is a unit testbench, a top-level
test on all of its seeds, or an eqy proof (``eqy:<row>``, configured in ``dv/mutants/eqy``) that
the clean and the mutated unit are equivalent. A failing test, including the
cycle watchdog and the bound assertions, kills the mutant. A build error or a
wall-clock time-out does not, and neither does an eqy run that ends without
PASS.

``make mutants`` on the RTL of commit c1d3513 killed 23 of the first 30
mutants. The seven survivors and their outcomes are listed below.

======  ===========  =================================  ==========================
Row     Unit         Mutated behaviour                  Outcome
======  ===========  =================================  ==========================
m01     registers    Reset value of the descriptor-     Waived, reason in the
                     check start pulse                  table
m02     registers    Reset value of the check-done      Proved equivalent (eqy,
                     pulse                              PDR on the job state)
m04     registers    Upper half of the output stride    Killed by stride_limits
                     product stuck at zero
m07     sequencer    V fill command accepted without    Killed by vfill_ready_hold
                     its ready                          (sequencer assertion)
m08     sequencer    Pass tag of a bus-error log entry  Proved equivalent (eqy,
                                                        PDR on the held reports)
m15     scratchpads  Codeword pick of a weight double   Proved equivalent (eqy)
                     error
m16     scratchpads  Held-write hit without its         Killed by dv/unit/spad_bank
                     address compare
======  ===========  =================================  ==========================

Each eqy proof was checked against a non-equivalent change of the same logic,
which eqy reports as failing. m01 is equivalent from reset too, but its start
pulse takes five cycles to reach the job state machine, and eqy partitions
that take RUN, RING_TAIL and the register interface as free inputs cannot show
that the machine is still idle by then. An eqy run with the check pipeline,
the job state, the register interface and the queue registers left unmatched
was stopped unfinished after 20 minutes, with 648 of its 3,168 partitions
done, so m01 is waived.

Six rows drawn with seed gannet (m33 to m38), three in control logic and three
in datapath, come from the sparse decoder (``sk_sparse_dec``,
``sk_sparse_dec_tab`` and ``sk_sparse_dec_blk``), the block walker
(``sk_sparse_walk``) and the sparse generate branches of ``sk_spad`` and
``sk_cluster``. ``draw.py`` takes only the lines inside those branches, named
by their generate labels. Each row runs sparse_random on the sparse build, the
end-to-end test of every one of these files. Row m33 is retired because its
line is gone, and m39, a sparse control line drawn with seed shearwater, takes
its place and is proved equivalent by eqy.

In the ``make mutants-ci`` run below, on the RTL of commit d5b7088,
sparse_random killed m34 to m38 on its first seed, as listed below.

======  ===================================  ==========================================
Row     Mutated behaviour                    Killed by (sparse_random, seed spruce)
======  ===================================  ==========================================
m34     Block beat taken without its valid   Decoder assertion a_write_busy
m35     Decoder ready only in a cycle that   Job ends with FAULT, no output written
        accepts a load, so never raised
m36     Kb of every queued beat stuck at 7   2,394 of 2,484 output bytes differ from
                                             the model
m37     Tile count of the walker's pass      Scratchpad assertion a_svb_written (a V
        stuck at 7                           word read that the pass did not write)
m38     V address parity without the slot    Job ends with FAULT, no output written
======  ===================================  ==========================================

Because sparse_random catches m37 only through a checker, the top-level test
sparse_unused_slots shows the same fault at the ports. A first
job writes every V word of both halves, the testbench then puts a double
error into both codewords of every V word of slots 1 to 3, and a one-tile
layer (4 x 4 x 64 to 8, pad 0) runs. That job must end OK and exact against
the model, with no error log entry and CORR_COUNT 0, because a pass of one
tile never reads those words. The test passes in the ``make test`` run of
commit 5b52450 (seeds chickweed and groundsel). It kills m37 on seed
chickweed, again first through a_svb_written, whose 1,000 failures end the
run. Run by hand on the same
binary with ``+MUTANT=37`` and the error limit raised, the test's own checks
fail as well: the job ends with FAULT, V RAM double errors fill the error log,
and no output is written. The row keeps sparse_random as its test.

Rows m19 (input transform) and m22 (the weight transform's checksum-weight
register) are retired because their lines are gone. m31, drawn with seed
merlin in the same unit and class as m19, and m32, a transform datapath line
drawn with seed peregrine, take their places. The ids of retired rows are not
reused.

The mutants' share of CI is ``make mutants-ci``, which is part of the test
command in the README. It runs all 36 rows: the ten whose test is a unit
testbench (m16, m18, m20, m21, m23 to m26, m31 and m32), the four eqy proofs
(m02, m08, m15 and m39), the 17 top-level rows of the dense build (m01, m03 to
m07, m09 to m14, m17 and m27 to m30) and the five of the sparse build (m34 to
m38). It prints the tally per unit and fails on any row that is neither killed
nor proved, other than the waived m01, and on any row whose line is found
neither at its place nor elsewhere in its unit. ``make mutants-check`` fails
on such a row as well. Such a row leaves the table, and ``draw.py --append``
draws its replacement.

The top-level rows share one testbench build per build. The rows whose test
belongs to the sparse test list alone (m34 to m38) share a sparse build,
and the others a dense build. In one copy of the RTL, the
condition or right-hand side of each row's line is rewritten as
``((sk_mut_pkg::sel == N) ? (new) : (old))``, where N is the row number.
``sk_mut_pkg`` exists only in that copy and sets ``sel`` at time zero from
the plusarg ``+MUTANT=N``, or to 0 without it. Because ``sel`` is a variable,
Verilator folds neither arm away, and a run with ``+MUTANT=N`` computes
exactly the row's one-line change with every other line at its old text. Each
row then runs its test on every seed, as a row built on its own does, and the
kill rule is unchanged. The clean runs use ``+MUTANT=0`` on the same binary.
The two arms share one context width and sign, which keeps the change exact
for the unsigned expressions that all 32 rows mutate. A row whose change does
not lie inside one condition or right-hand side, or every row when the shared
build fails, is built on its own copy instead.

The unit rows are shared in the same way, with one copy per unit testbench
(cluster, xform, secded and spad_bank) that holds every row of that testbench.
``dv/unit/Makefile`` reads the selector package ahead of the testbench's own
sources when it is named in ``MUTANT_FILES``, and adds ``MUTANT_ARGS`` to every
run. The clean run (``+MUTANT=0``) builds the testbench, and each row then
reruns its seeds on that binary with ``VERILATOR=true``, which leaves the build
as it is. The dense copy is built first and the sparse copy after it, each with
all of ``JOBS``, and the dense runs go on while the sparse copy builds. The
unit testbenches build one per four jobs (at least one), with two compile jobs
each, beside the top-level builds. ``make mutants`` builds
each row on its own copy with only its line changed. It stays outside CI and
serves as the cross-check. In the run timed below, m07 built on its own
copy was killed by ``vfill_ready_hold`` on seed wren, as in the shared build.

The table below gives the tally per unit of ``make mutants-ci JOBS=4`` on the
RTL of commit d5b7088, started alone without ``make test`` before it. It ran
every row of the table. In that run the proof of m15 failed on two partitions
(``held_addr_reg`` and ``err_addr_next``), because its configuration cut the
scratchpad's double-error path at the port flags, which also load a held
report per port. With the port flags, the grant and the address words kept
inside the partitions, as in the configuration of commit ff35dda, m15 proved
in 3.2 min on the same RTL (``python3 dv/mutants/run.py --ids m15``), and the
same configuration fails when the pick is changed to the lowest flag plus
one. The table counts m15 from that run.

===========  ====  ======  ======  ================
Unit         Rows  Killed  Proved  Survived, waived
===========  ====  ======  ======  ================
registers       4       2       1                 1
sequencer       5       4       1                 0
dma             5       5       0                 0
scratchpads     4       3       1                 0
transform       4       4       0                 0
cluster         4       4       0                 0
output          4       4       0                 0
sparse          6       5       1                 0
Total          36      31       4                 1
===========  ====  ======  ======  ================

The ``make mutants-ci`` run of the clean-clone ``.ci/run`` of commit 5b52450
gives the same tally per unit. The run of commit d5b7088 took 59.1 min on the
shared eight-core machine, with no compiler cache and a load average of 21 to
25 from other work, one more sparse testbench build of three compile jobs
among it. The two shared builds ran side
by side with two compile jobs each, beside three unit testbench builds or
proofs of two jobs each, so ``JOBS=4`` gave up to ten compile processes. The
shared builds set the length of the run, as the phases below show. In that
run every unit row was built on its own.

==========================================  ==========  =====================
Phase                                       Wall clock  Ended after
==========================================  ==========  =====================
Unit testbench rows and eqy proofs, three   46.0 min    46.0 min
at a time, from their clean builds
Shared dense build (17 rows)                49.2 min    49.2 min
Dense clean runs, two at a time             2.2 min     51.5 min
Dense rows, two at a time                   5.2 min     56.6 min
Shared sparse build (5 rows)                53.9 min    53.9 min
Sparse clean runs (sparse_random, four      1.5 min     55.4 min
seeds), two at a time
Sparse rows, two at a time                  3.7 min     59.1 min
==========================================  ==========  =====================

On the RTL of commit e81ca0e, with one shared build per unit testbench and the
top-level copies built in turn, ``make mutants-ci JOBS=4`` gave every row the
same verdict and the same first failing check as the run above, and m15
proved. It took 32.3 min on the same machine at a load average of 20 to 22,
with 60.1 min of user CPU time and 6.3 min of system time (``/usr/bin/time
-v``), and no compiler cache. Its phases are listed below.

==========================================  ==========  =====================
Phase                                       Wall clock  Ended after
==========================================  ==========  =====================
eqy proofs, three at a time                 15.4 min    15.4 min
Unit testbenches, one at a time, each       18.5 min    18.5 min
built once with two compile jobs
Shared dense build (17 rows), four jobs     20.0 min    20.0 min
Dense clean runs, two at a time             0.6 min     20.6 min
Dense rows, two at a time                   4.8 min     25.4 min
Shared sparse build (5 rows), four jobs     8.3 min     28.3 min
Sparse clean runs, two at a time            0.8 min     29.1 min
Sparse rows, two at a time                  3.1 min     32.2 min
==========================================  ==========  =====================

A run of the first 30 rows inside ``.ci/run`` on a clean clone, on the RTL
of commit 921093c (eight cores, with one synthesis run beside it and a
compiler cache), took 7.6 min, of which the shared top-level build took
3.4 min.

Runs on a machine loaded by other work were slower. On the RTL of commit
75c2fb3, with three rows at a time and a load average of 14 to 18, the unit
testbench rows and the proofs took 21.8 min, the longest being the eqy proofs
of m08 (13.7 min) and m02 (11.7 min). On the RTL of commit 921093c the
top-level rows took 15.1 min at a load average of 10 to 14, of which the
shared build took 11.1 min and the runs, two at a time, 4.0 min. A second
run of them took 9.6 min while the load average fell from 15 to 6 (build
7.2 min, runs 2.4 min). In ``make mutants-ci`` the shared build runs beside
the unit testbench rows. With the compiler cache that ``.ci/run`` keeps in
the build folder, 181 of the 355 compiler calls of the timed ``.ci/run`` and
the second top-level run, both on the RTL of commit 921093c, hit the cache,
which started empty.

The figures below show where a top-level build spent its time on commit
54b3355 (the RTL of commit 921093c), whose build joined Verilator's output
into unity files. The top-level builds of the Makefile compile file by file
(section 4). The figures were taken on the shared eight-core machine with two
compile jobs while other work kept the load average between 10 and 16, so
they are well above those of an idle machine. Only the clean build started near idle (load 0.2, rising to
12 while it ran).

=====================================  ==========  ================================
Build                                  Wall clock  Split
=====================================  ==========  ================================
Clean testbench, C++ at -O2, no        11.2 min    Verilator 43 s, C++ 10.4 min
ccache
One row (m07) on its own copy, C++     4.8 min     Verilator 52 s, C++ 3.9 min
at -O0
Shared build of the 17 top-level       11.1 min    Verilator 3.3 min (68 s of CPU
rows, C++ at -O1                                   time), C++ 7.7 min
=====================================  ==========  ================================

Verilator inlines all of the RTL into its root module except ``sk_array``,
which holds public registers for the fault campaign. In that build it joined
its 137 output files into as many unity files as there were compile jobs,
two for the evaluation code and two for the setup code. In the clean build
these took 443 s, 438 s, 150 s and 98 s, the runtime library 48 s and the
precompiled headers 17 s. A one-line change altered every unity file, so
ccache could reuse only the runtime library and a few small files, and a
build per row cost as much as a clean build.
The options below were weighed on that build.

=====================================  ================================================
Option                                 Result
=====================================  ================================================
C++ at -O0                             C++ time down from 10.4 to 3.9 min, but the
                                       runs about a hundred times slower: seed cedar
                                       of dense_random ran past 4 min against 5 s at
                                       -O2, so rejected
C++ at -O1                             Kept for the shared build. The four
                                       dense_random seeds ran in 38 s, two at a time
One build for all top-level rows       Kept. 17 builds become one, and the rows'
                                       runs take about 4 min two at a time
Hierarchical Verilation                Not tried. The testbench reaches into
                                       sk_cluster, sk_xform, sk_seq, sk_out and
                                       sk_spad by hierarchical reference and through
                                       VPI, which Verilator does not allow into a
                                       hierarchical block. Only sk_dma and sk_regs
                                       could be blocks, and a row outside them would
                                       still rebuild the root
Output groups, split size and no       Not measured. A stuck-at row lets Verilator
inlining, with ccache                  drop variables from the root module's header,
                                       which every file includes through the
                                       precompiled header, so most objects would miss
                                       the cache all the same
Testbench without VPI and public       Not built. It would save about 13% of a build
registers                              (section 2.5), which matters little once one
                                       build serves every row
=====================================  ================================================

2.5 Fault campaign
------------------

``fault_campaign`` flips 2,000 single bits while jobs run and puts each flip in
one class by what the block reports and what it writes. Register bits are
inverted through VPI. ``dv/tb/sk_campaign.vlt`` makes the registers (names
ending in ``_reg``) of sk_cluster, sk_array, sk_pe, sk_acc_stage, sk_xform_in,
sk_xform_wt, sk_out_xform and sk_out_check public, ``dv/tb/sk_vpi_flip.c``
lists them at run time under their instances, and a flip is deposited on a
falling clock edge. RAM words are inverted by hierarchical reference with the
helpers of ``dv/tb/sk_fault.svh``. Nothing in the RTL exists for injection, and
no site table is generated.

The jobs are random dense 3x3 layers, pad 0 or 1, packed or with stride
slack, and two jobs on the target shape (56x56x64 to 64, pad 1). The random
layers are drawn in four kinds, listed below with their share of the jobs.
A deeper pass takes more cycles, so the deeper kinds keep C and K near the
smallest values that give two chunks or two k-groups. Their weight load and
first fill cost more than several passes, so they keep H and W of at least 8
for several passes per job. The memory answers after 8 to 30 cycles with
ready rates of 90 to 100%.

================  =====  =======  =========  =========  ======  ========
Kind              Share  H and W  C          K          Chunks  K-groups
================  =====  =======  =========  =========  ======  ========
Shallow           65%    6 to 24  1 to 24    1 to 24    1       1
Several chunks    15%    8 to 20  65 to 96   1 to 16    2       1
Several k-groups  10%    8 to 20  1 to 16    65 to 136  1       2 or 3
Both              10%    8 to 14  65 to 80   57 to 64   2       2
================  =====  =======  =========  =========  ======  ========

A pass of more than 8 cbs fills each V half again for every chunk while the
arrays work through the chunk before (unit specification, section 4.9). A
layer of more than one k-group loads the weights of each k-group into the
other weight half within every region, so the passes of one tile in the
second k-group read reloaded weights. A tile belongs to one pass in every
k-group, and an output byte to the pass of its tile and of the k-group of its
channel.

Every pass of a job gets one flip. Its site class is drawn with the shares
below, and inside a class every register bit is equally likely. A register flip
falls at a random cycle of the span in which its site holds the pass's own
data, counted from the start of the stage that uses the site in that pass (V
fill, accumulate or drain, taken from the command interfaces at sk_top). The
span is shifted as follows, so that the flip hits its own pass and no
neighbour:

- A V fill flip is aimed at one chunk of its pass, drawn at random. It falls
  10 cycles (the input transform's depth) into the fill of that chunk or
  later, within one cycle per window of the chunk. It fires at once when the
  next fill is taken first, before that fill's windows enter the transform.
- A PE flip is delayed by the skew of its PE (row plus column plus one), a
  V skew flip by its row, a deskew flip by 16 cycles and an accumulate stage
  or array check flip by 24 cycles, within 8 cycles per block of the pass.
- A flip on the weight path (weight transform, shadow weights, weight delay,
  row index) falls within the pass's blocks after the first, and ends 12 cycles before
  the last block, because the rows of a pass's first block are transformed
  during the pass before and those of the next pass during its last block.
  A pass of one block cannot be aimed at, and its class is drawn again.

A flip fires only within 2 cycles of its aim. A RAM flip goes into a word that
the pass reads afterwards: an activation word of one of the pass's tile windows
at the start of the V fill of its chunk, a V word after that fill writes it, a weight row
of the k-group during accumulate, an accumulator word after one of its writes,
and a staging word after the drain writes it. After a detection no flip fires
until a drain that started after it has ended. Drains run in pass order, so
the failed pass has then been drained again and its rerun met no new flip. A
flip that has not fired by then waits until its stage starts again.

The site classes are listed below with their share of the flips.

==========================  =====  =========================================  ==========
Class                       Share  Registers or words                         Stage
==========================  =====  =========================================  ==========
PE partial sum              8%     ``psum_reg``, columns 0 to 7               Accumulate
PE product                  5%     ``prod_reg``, columns 0 to 7               Accumulate
PE V, column 0              4%     ``v_reg`` of the first PE of every row     Accumulate
PE V, columns 1-8           5%     ``v_reg`` of every other PE                Accumulate
PE active weight            5%     ``w_active_reg``, columns 0 to 7           Accumulate
PE shadow weight            4%     ``w_shadow_reg``, columns 0 to 7           Accumulate
PE valid and swap           3%     ``v_valid_reg``, ``v_swap_reg``            Accumulate
Checksum column             4%     Column 8 partial sum, product, weights     Accumulate
Skew and weight delay       3%     sk_array skew, weight delay and load       Accumulate
Deskew                      3%     sk_array deskew                            Accumulate
Accumulate stage            4%     sk_acc_stage, sk_cluster tags              Accumulate
Array checks                2%     V parity results, cluster fault report     Accumulate
Input transform             7%     sk_xform_in, outside the sum check         V fill
Input sum check             3%     sk_xform_in sum tree and fault report      V fill
Weight transform            4%     sk_xform_wt, checksum weights included     Accumulate
Row index and parity        2%     Weight transform row tag, each array's     Accumulate
                                   row load index, its parity and check
Output transform            5%     sk_out_xform                               Drain
Output checks               4%     sk_out_check                               Drain
Activation RAM              5%     Word of the pass's tile windows            V fill
V RAM                       5%     Word of the pass's chunk                   V fill
Weight RAM                  5%     Row of the k-group                         Accumulate
Accumulator RAM             5%     Word of the pass's half                    Accumulate
Staging RAM                 5%     Word of the pass's half                    Drain
==========================  =====  =========================================  ==========

The stages are followed on the command interfaces at sk_top. A V fill
command names its tiles and its first cb but no k-group, so its pass is taken
from the sequencer's V fill pointer (``vf_ptr_reg`` of sk_seq_pass, the pass
count of the job modulo 32). The campaign fails when a V fill does not match
the tiles and one chunk of that pass in its plan. A first chunk of a pass
that was filled before marks a rewind, and the accumulate and drain commands
after it belong to that pass and the ones that follow. Every fault log push is
taken at sk_top with its cycle. It is credited to a flip only when its source
names the flipped site, as listed below. The logged tile has one pass in each
k-group, and those filled before the push are tried latest first, each with
the flip of its own pass, then of the pass after or before it. Then the push
goes to the latest flip of a fitting site. A push that names no flipped site
is kept on the latest flip as a report naming another unit and is not a
detection.

=========================  ====================================================
Flipped site               Sources that name it
=========================  ====================================================
A RAM                      The RAM's own source (16 to 20)
Array p (PE, checksum      Array p (0 to 15), or the accumulate address check
column, skew, deskew)      (25)
Shared cluster registers   Any array, or the accumulate address check
Input transform and its    The input transform (22), or a V parity failure of
sum check                  any array
Weight transform and its    A lane relation failure of any array
row tag
Output transform           The output unit (23)
Output checks              The output unit, or a drained position (0 to 15)
Any site                   The sequencer's progress bound (26)
=========================  ====================================================

Wrong, missing and repeated output
bytes are charged to the flip of the pass that owns their tile and channel. Every read of
a flipped RAM word is seen at the RAM and must be followed by one count on the
scratchpad's correction output within 12 cycles, and CORR_COUNT must equal the
corrections counted in the job. A hang, a write outside the output tensor and
a job status other than OK or FAULT are charged to the latest flip. An effect
that no flip of its pass explains goes to the latest earlier flip and is
marked as charged by time. The classes are listed below.

======================  =======================================================
Class                   Condition
======================  =======================================================
Corrected               RAM flip whose reads were corrected and counted; the
                        pass's output is exact
Detected and recovered  A log entry; the job ends OK with exact output
Detected and stopped    A log entry; the job ends with FAULT
Harmless                No report; the pass's output is written and exact
Missed                  Wrong, missing or repeated output bytes, a hang, a write
                        outside the output, or another end status
======================  =======================================================

Two kinds of flip are not counted, and the campaign runs until 2,000 are. A
register flip in a pass that is rerun, or discarded by a stop, for another
flip's detection is not judged, because its effect is thrown away. A RAM flip
whose word is not read again before the job ends is not in the target set. The test fails when fewer
than 99% of the 2,000 flips are corrected, detected or harmless, and every
miss is printed with its site, bit, cycle, layer and effect.

Write-check failures of a campaign job (bytes written twice or outside the
output) are effects of its flips. They are classified as above and taken out
of the run's tally, and an effect that no flip explains stays a failure.
Assertions are switched off while a campaign job runs and on again between
jobs. A flip breaks the invariants of the unit checkers by construction, and
one stuck register can fail an assertion on every cycle until the error limit
ends the run. Verilator switches every assertion at once, so the AXI protocol
checkers are off during the jobs as well, and each job is judged only at the
status, the fault log, CORR_COUNT, the output bytes and the write-once check.

One run of ``make test`` (``fault_campaign``, seed lichen) on the RTL of
commit a39205d counted 2,000 flips in 360 jobs and 1,002,948 cycles. 78 jobs
had two chunks and 80 two or three k-groups, and 389 and 553 of the counted
flips fell in them. None was missed and no job stopped, so 100.00% were corrected,
detected or harmless, against the target of 99%. Three flips of the input
transform's window registers also drew a report naming another unit, in the
jobs that saw the 12 corrections with no flipped word read, and one flip was
charged by time. The run left 46 flips in passes discarded or rerun for
another flip and 60 RAM flips whose word was not read again out of the count.
It took 176 s of processor time, against 131 s for the draw of one chunk and
one k-group per pass (410 jobs, 773,813 cycles, on RTL that is not recorded,
of commit d5b7088 or of a later commit up to a39205d), because a flip in a
deeper pass costs more cycles. The table gives the classes per site class.
The ``make test`` run of commit 5b52450 gives the same counts and the same
table.

==========================  =====  =========  =========  =======  ========  ======
Class                       Flips  Corrected  Recovered  Stopped  Harmless  Missed
==========================  =====  =========  =========  =======  ========  ======
PE partial sum                179          0        163        0        16       0
PE product                    110          0        106        0         4       0
PE V, column 0                104          0         98        0         6       0
PE V, columns 1-8             120          0        113        0         7       0
PE active weight              102          0         80        0        22       0
PE shadow weight               76          0         71        0         5       0
PE valid and swap              49          0         17        0        32       0
Checksum column                85          0         78        0         7       0
Skew and weight delay          76          0         57        0        19       0
Deskew                         51          0         46        0         5       0
Accumulate stage               76          0         66        0        10       0
Array checks                   38          0         34        0         4       0
Input transform               129          0        120        0         9       0
Input sum check                50          0         45        0         5       0
Weight transform               72          0         66        0         6       0
Output transform              109          0         50        0        59       0
Output checks                  95          0         30        0        65       0
Row index and parity           33          0         30        0         3       0
Activation RAM                102        102          0        0         0       0
V RAM                          47         47          0        0         0       0
Weight RAM                     93         93          0        0         0       0
Accumulator RAM               104        104          0        0         0       0
Staging RAM                   100        100          0        0         0       0
Total                       2,000        446      1,270        0       284       0
==========================  =====  =========  =========  =======  ========  ======

The checksum PE has its own swap chain, which covers the swap skew register of
a PE row. The window registers carry parity, which covers an input-transform
column offset, and the drain tags carry parity, which covers the
output-transform tag. The weight transform's row tag is corrected (section
4.10 of the units specification), and the output-transform check reads Y from
the quotient registers, so a flip of a quotient bit is reported (section 4.11
of the units specification).

A job without an end is charged to the latest flip of the job, which need not
be its cause, so the log lists every flip of the job. Without the loop bounds
of section 3.3 of the units specification, a flip that sets the input
transform's cb count from 1 to 9, which the cb counter can never match,
leaves a V fill without an end, and a flip 28 cycles later of the swap tag
of a checksum-column PE, a register with no reader, is charged with the
hang. ``flip_no_hang`` keeps both flips as directed cases.

``conv1_campaign`` runs a 1x1 slice of the campaign with the same classes,
shares, stages and rules. It counts 300 flips on random 1x1 layers, packed or
with stride slack, of the four kinds and C and K ranges of the 3x3 draw. H
and W run from 3 to 40 in the shallow kind, from 3 to 20 in the kinds of
several chunks or k-groups and from 3 to 11 in the kind with both. A 1x1 layer runs the chunks and k-groups of a 3x3 layer (unit
specification, section 2.5). A chunk is up to 8 cbs of a pass whose input
pixels fill one V half, so C above 64 gives two chunks. A k-group is the n_kb
kbs whose 1x1 weight rows fill one weight half, so K above 64 (with C up to
64) gives two or three k-groups. The site of a staging flip is one of the
four words of a 1x1 (slot, kb), and a flip in the drain falls within 8
cycles per (slot, kb). Misses are printed in the format above, and the test
fails below 99%. Its figure is kept apart from the 2,000-flip figure. One
run (seed bracken) on the RTL of commit a39205d counted 300 flips in 112
jobs and 316,691 cycles. 30 jobs had two chunks and 20 two or three k-groups,
and 42 and 49 of the counted flips fell in them. 70 were corrected, 171 detected and
recovered, 59 harmless, none stopped and none missed, so 100.00% against the
target of 99%. No flip was charged by time. The run left 13 flips in passes
rerun for another flip and 13 RAM flips whose word was not read again out of
the count. It took 55 s of processor time, against 45 s for the draw of one
chunk and one k-group per pass (82 jobs, 289,943 cycles, on RTL that is not
recorded, of commit d5b7088 or of a later commit up to a39205d). The table
gives the classes. The ``make test`` run of commit 5b52450 gives the same
counts and the same table.

==========================  =====  =========  =========  =======  ========  ======
Class                       Flips  Corrected  Recovered  Stopped  Harmless  Missed
==========================  =====  =========  =========  =======  ========  ======
PE partial sum                 29          0         23        0         6       0
PE product                     11          0         11        0         0       0
PE V, column 0                 15          0         13        0         2       0
PE V, columns 1-8              16          0         14        0         2       0
PE active weight               14          0         13        0         1       0
PE shadow weight               10          0         10        0         0       0
PE valid and swap              13          0          1        0        12       0
Checksum column                15          0         13        0         2       0
Skew and weight delay          10          0          8        0         2       0
Deskew                          2          0          1        0         1       0
Accumulate stage               14          0          9        0         5       0
Array checks                    6          0          6        0         0       0
Input transform                31          0         29        0         2       0
Input sum check                10          0          7        0         3       0
Weight transform               11          0          2        0         9       0
Output transform                8          0          4        0         4       0
Output checks                  10          0          4        0         6       0
Row index and parity            5          0          3        0         2       0
Activation RAM                 16         16          0        0         0       0
V RAM                          14         14          0        0         0       0
Weight RAM                     14         14          0        0         0       0
Accumulator RAM                11         11          0        0         0       0
Staging RAM                    15         15          0        0         0       0
Total                         300         70        171        0        59       0
==========================  =====  =========  =========  =======  ========  ======

The public registers cost build and run time in every top-level test, because
the tests share one testbench binary. A second binary for the campaign alone
would cost a whole testbench build, more than the slowdown, so there is one
build. The figures below are CPU seconds, measured side by side on a shared
machine with 8 cores. The build and top-level figures are of commit cc6a7d5,
with the same RTL in both builds. They come from the testbench build and the
top-level test list of ``make test-top`` of that commit, with
``dv/tb/sk_campaign.vlt`` and, built by hand, without it.

=========================================  =========================  ======================
Figure                                     Without public registers   With
=========================================  =========================  ======================
Testbench build (Verilator and C++)        568 s                      644 s (+13%)
Top-level tests without the campaign       50.5 s                     59.1 s (+17%)
dense_target                               7.6 s                      10.0 s (+31%)
fault_campaign                             (none)                     84.7 s
=========================================  =========================  ======================

2.6 Formal
----------

``make formal`` runs SymbiYosys on the sequencer, one run per task of
``dv/formal/sk_seq.sby``, two runs at a time (``FORMAL_JOBS``), and fails when
a run fails, reaches its time limit or ends undecided. It is part of the CI
command. ``make formal-extra`` runs the other tasks outside CI. The harness
``dv/formal/sk_seq_formal.sv`` leaves every neighbour free, constrained only
by these rules of the unit specification, written as assumptions:

* Fills, V fills, drains and write-outs are taken one at a time and answered
  once, in order. No fill is taken or answered during a stop, and a timeout
  abandons every client.
* The units' clear (``unit_clear``), which the sequencer holds while idle
  between jobs, abandons the DMA clients. From the cycle after a clear the
  transform, the output unit and the write client hold their ready low and the
  write client reports no read end, as their RTL resets those registers. A V
  fill or drain already taken may still answer and report, and the write
  responses of bursts already sent are taken without a retirement.
  ``a_clear_fill``, ``a_clear_drain`` and ``a_clear_write`` in the
  transform, output-unit and DMA checkers assert this in every top-level run
  of both builds.
* No job is offered while a write-out of the job before is still being read or
  has to retire. In the block, BUS_BUSY holds new jobs while an ended job is
  owed an answer.
* Transform reports come only during a V fill, output-unit reports only
  during a drain and before its done, and cluster reports only while items
  are in flight, naming a pass between the commit point and the walk.
* ``cl_pass_done`` follows the item tagged last by a fixed latency of 1 to
  24 cycles, and a lane report comes at most 5 cycles after that.
* The DMA is idle only with nothing outstanding, and bus errors and timeouts
  come only with a transaction outstanding.

The descriptor is held to small checked layers: 3x3 with pad 0 or 1, H and W
up to 18, C up to 16 (CB up to 2) and K up to 72 (KB up to 9, so two
k-groups). Where a property does not depend on the loop order, the pass walk,
the fill commands and the error-log queue are cut to free values, which only
widens the behaviour checked. The cut walk may push only while the sequencer
runs (``go``), as the walk does under its halt input. Each property is also
written as concurrent SVA beside its proof form in
``rtl/chk/sk_seq_order_chk.sv``, which is bound to ``sk_seq`` in every
Verilator build.

The tasks of ``make formal`` are listed below. Every limit is SymbiYosys's
own ``timeout``, and a run that reaches it fails. The times are from one
``make formal`` run on commit 8e42404, which took 159 s of wall time with
two runs at a time on a shared machine with a load average near 23 on 8
cores.

===========  ============================================  ==========================
Task         Property                                      Form and result
===========  ============================================  ==========================
pipeline     A write-out only of a committed pass; at      k-induction, depth 4,
             most two committed passes wait; no commit     smtbmc bitwuzla, limit
             of a drain with an output-unit report or      600 s: proved (60 s)
             after a stop; write-outs in commit order,
             each with the fields of its own drain; every
             V fill and drain is of a pass between the
             commit point and the walk, so no committed
             or written pass runs again; the failure
             count at the commit point stays within two
             while the job runs
once         No (tile, kb) is sent to write-out twice in   k-induction, depth 2,
             a job                                         smtbmc bitwuzla, limit
                                                           600 s: proved (114 s)
third        A failure charged to a pass that already has  k-induction, depth 8,
             two stops the job in the next cycle           smtbmc yices, limit 600
                                                           s: proved (13 s)
reach_third  Cover: a third failure of one pass after two  smtbmc yices, depth 32,
             reruns                                        short quiet time, limit
                                                           600 s: reached at step
                                                           16 (72 s)
walk         No (tile, kb) is pushed twice in a job, and   abc bmc3, depth 22, job
             region offsets never overlap the region       states cut free, limit
             origin                                        600 s: passes (34 s)
walk_end     Cover: a walk ends after two or more pushes   smtbmc yices, depth 22,
                                                           limit 600 s: reached at
                                                           step 15 (9 s)
===========  ============================================  ==========================

The tasks of ``make formal-extra`` are listed below. They are outside CI.
The results and times of order, fields and retry were taken with ``make
formal-<task>`` on commit ea8754b, whose RTL is that of the ``make formal``
run, on the same machine.

===========  ============================================  ==========================
Task         Property                                      Form and result
===========  ============================================  ==========================
order        As in pipeline, first three properties        abc bmc3, depth 40: passes
                                                           (69 s)
fields       As in pipeline, write-out order and fields    abc bmc3, depth 48: passes
                                                           (269 s)
retry        As in pipeline, retry bound                   abc bmc3, depth 32, short
                                                           quiet time: passes (59 s)
stop         A stop reaches the idle state within 96       abc pdr, on the harness of
             cycles in which no neighbour owes an answer   commit f8748f0: timed out
             or reports a fault                            after 25 minutes, and not
                                                           run on a later harness
                                                           (known issue formal_stop)
walk_pdr     As walk, unbounded                            abc pdr, on commit
                                                           4fbbdb4: not decided after
                                                           20 minutes, at frame 21
                                                           (known issue formal_walk)
===========  ============================================  ==========================

The pipeline task reads the harness with ``INDUCTION`` defined, which adds the
strengthening invariants. They state the order of the pass pointers (retire,
write read, write, commit, drain, walk), the drain running only the pass at
the commit point, the checker's records against the pass records, the V fill
count in flight and the failure count of every pass between the commit point
and the walk. They also state that a job is open exactly in the states from
setup to stop, that only a timeout leads to the flush state, and that the
harness's counts of write-outs and retirements owed follow the pointers while
a job is open and no timeout has abandoned the write client. A job that the
stall bound stops can leave a V fill, a drain or a write-out open in the idle
state until the next job, so the invariants on those are relaxed in the idle
state. The pipeline proof is unbounded and uses the full quiet time, so it
covers reruns, which no bounded run from reset reaches, and it replaces the
bounded order, fields, retry and rerun runs. The first three are kept outside
CI as a cross-check with another engine, and the rerun run, which never
reached its depth, is dropped.

The once task cuts the walk and takes the walk's two properties (p_push_once
and p_push_aligned) as assumptions. It also takes the pipeline invariants as
assumptions, which is sound because the pipeline task proves them under the
same rules with a wider walk, so the two tasks are only valid together and
``make formal`` runs both. Its own invariants follow the (tile, kb) that the
order checker picks: it sits in at most one pass record between the retire
point and the walk, in none before the walk pushes it, and in none from the
write-out pointer on once it has been written, and a waiting write-out
command carries the tiles of the record at the write-out pointer. Every
reachable state meets the assumed invariants, so they exclude no trace of
the design. A cover of a write-out of the picked (tile, kb) under the once
task's assumptions was tried as a further check and had not been reached
after 25 minutes (depth 25), so it is not kept.

The walk and walk_end tasks keep the walk and the layer setup, cut the next
job state free and drop the neighbours' rules (``WALK_ONLY``). The job states
may follow only the transitions of the sequencer's state machine, setup may
end in the run state only with its ready, and only a job accept leaves the
idle state for setup. The setup drops an older job's stages on every load,
because a job stopped during its setup and a job accepted four cycles later
would otherwise leave setup on the first job's ready (the accept delayed
through the five setup stages), and the walk would push one pass twice. The
registers never offer jobs that close together, and the walk task passes
with no rule on job spacing. The walk task is bounded. Its
depth of 22 cycles from reset holds whole walks of one-tile layers with two
k-groups (walk_end reaches the end of such a walk at step 15) and the first
passes of larger layers, but not the whole walk of a larger layer, so for
those the once proof rests on ``a_push_once`` and ``a_push_aligned`` in the
top-level tests (known issue formal_walk). Each added cycle of depth roughly
doubles the run time, and an abc pdr run on the walk model of commit
4fbbdb4, which had a rule on job spacing, did not decide the two properties
in 20 minutes (walk_pdr, frame 21).

The stop task is not decided (known issue formal_stop). The harness lets a
scratchpad report come at any time and lets the DMA drop its idle signal
without a transaction outstanding. A report in every other cycle, with the
DMA not idle in the same cycle, then keeps one error-log entry pending in
every cycle that counts, so in the harness a stop can wait without end. A
real scratchpad reports only on a read, and no unit reads once the quiet
time has passed. The bound needs a harness that ties scratchpad reports to
reads in flight and an invariant that ranks the cycles still owed, and
neither exists.

A bounded run starts from reset. A rerun waits 64 cycles without an item
before its rewind, which puts reruns out of reach of a bounded run. The
retry and reach_third tasks therefore cut the sequencer's quiet signal free
and let it rise once the issue has been idle for 8 cycles and the harness's
cluster has nothing left to report. Every trace of the design is a trace of
these runs, provided that the real cluster never reports once the quiet
time has passed. ``a_quiet_drained`` in the order checker asserts exactly
that. It is bound in both top-level testbenches, so every top-level run
checks it, and a failure is a simulator error that fails the run, even a run
listed as a known issue (section 1).

An abc witness is traced by converting it and replaying it in Yosys's
simulator. The conversion tool stops on AIGER inputs that have no signal,
and dropping those inputs gives a trace that fails at the same step with
every assumption holding.

A failure charged to a pass while no rerun can be raised would leave the
pass charged, so its drain would end without commit or repeat, the next
pass's drain would advance the commit point past it, and the failed pass
would be written. The sequencer therefore counts a failure reported in the
rewind cycle but leaves the pass uncharged, and repeats a failed drain when
no recovery starts. A reset or clear in the rewind step of the recovery
sets the V fill pointer to zero, not to the commit point.

2.7 Sparse build
----------------

The sparse build has its own testbench binary, built from ``rtl/sk_sparse.f``
with ``SPARSE=1`` (``make test-top-sparse``, which ``make test-top`` runs beside
the dense tests). Its jobs take sparse 3x3 weights packed by the model
(``sk_model_sparse_pack``) with the model's balanced GUEST marks
(``sk_model_sparse_mark``), and the scoreboard compares each output with
``sk_model_sparse_layer``. A 1x1 job takes dense int8 weights with WFMT 0 and
is compared with the dense model. The write-once check runs on every job.
regs_reset and desc_errors run on this build as well, with the BUILD value and
the weight formats of the sparse build.

The sparse tests are listed below.

=====================================  ===============================================
Test                                   Checks
=====================================  ===============================================
sparse_random                          Rings of random 3x3 layers (H and W 3 to 40, C
                                       1 to 200, K 1 to 72, pad 0 and 1, 5 to 95% of
                                       blocks stored, strides with slack), one in four
                                       with transformed int8 filters and the rest
                                       with random 12-bit U, several k-groups and
                                       chunks, against the model
sparse_dense_equal                     U = (2G) g (2G)^T of random filters, once with
                                       every block stored and once with the zero
                                       blocks left out: output equal to the direct
                                       convolution and to the sparse model
sparse_conv1                           1x1 layers with C up to 200 and K up to 72
                                       (several chunks and k-groups) against the
                                       dense model
sparse_format                          The three stream errors, each in the second
                                       k-group: status 0x07 and HALTED, nothing of
                                       the failing k-group or later written, the
                                       first k-group written correctly or not at
                                       all, no log entry, ERR_ADDR unchanged, then a
                                       good job (the model must report the same
                                       error)
sparse_wfmt                            A 3x3 descriptor with the other build's format
                                       and a 1x1 descriptor with WFMT 1 fail with
                                       BAD_FORMAT and move no data, then a 3x3 and a
                                       1x1 job run (DR-12); also in the dense
                                       build's list
sparse_target                          The 56x56x64 to 64 layer, pad 1, with 410 of
                                       1,024 blocks stored at random places and no
                                       quota per position, memory latency 40 cycles:
                                       exact output, job cycles at most 0.5 of the
                                       dense build's (DR-1), the job's cycles by part
                                       (k-group load, first V fill, block reads, pass
                                       gaps, wait for commit, other waits, last drain
                                       and write-out), and the same blocks with
                                       every GUEST bit clear for information
sparse_retry                           A double error in a block list word, in a
                                       weight bank word and in a guest V word, and a
                                       partial sum flip in array 5, one per job of 16
                                       passes: each logged with its source and kind,
                                       OK, exact and written once
sparse_reset                           A reset with a sparse job's reads in flight and
                                       one with its writes in flight, an access in the
                                       first cycle after each, the reset state, then a
                                       sparse job to its end
sparse_head_group (DR-18)              16x16x64 to 128, pad 1: two k-groups whose
                                       first list entries name different cbs in
                                       most arrays (kb 0 stores every position of
                                       cb 0, k-group 1 stores nothing in cb 0), some
                                       on a different slot: exact, no log entry
sparse_head_repair (DR-18)             A double error in list entry 0, 1 or 3 of one
                                       array, flipped in mid-pass so that the walker
                                       reads it ahead: logged (source 27, kind 5),
                                       OK, exact
sparse_head_stop (DR-18)               A job aborted in mid-pass and one stopped by
                                       FAULT (a lane flip in every attempt of array
                                       6), each followed by a job whose lists start
                                       at other cbs: the stop status, then exact
sparse_head_deep (DR-18)               3x3 layers with C from 513 to 2,048 (one kb per
                                       k-group, many chunks per pass, an empty chunk,
                                       first entries of k-groups 0 and 1 on different
                                       cbs): exact
sparse_lane_last (DR-17)               16x16x64 to 64 with 410 random blocks (25 or
                                       26 per array): a partial sum flip in the last
                                       block of the array with the most blocks while
                                       the others wait: lane failure logged, OK, exact
sparse_acc_group (DR-19)               16x16x64 to 128: a double error in an
                                       accumulator word of the last pass of k-group 0,
                                       flipped as the drain reads it: logged (source
                                       19, kind 5), OK, exact
sparse_wrap (DR-21)                    C = 2,048, every input -128, U = -2,048 at
                                       position 5 with guest marks alternating by cb:
                                       all 256 cbs stored ends with BAD_WEIGHTS (model
                                       and block), 128 cbs on lane 0 and on all eight
                                       lanes end OK and exact, lane 0 cancelled to 0
sparse_space                           Layers at the corners of the legal space with
                                       small H and W (C to 2,048, K 4,096, H to 300,
                                       W to 300, no block, every block, 1x1 at C =
                                       512 and K = 4,096), occupancy drawn per cb
                                       from 0 to 100%, balanced marks and, in a wide
                                       and a deep layer, marks drawn at random, then
                                       six layers drawn on a log scale over the
                                       whole space (3x3 pad 0 and 1, 1x1, C to
                                       2,048, K to 4,096, H and W to 300) within a
                                       work budget: exact. The three stream errors
                                       at C above 1,100 end with BAD_WEIGHTS, with
                                       nothing of the failing k-group or later
                                       written, earlier k-groups exact or not
                                       written, and no log entry, ERR_ADDR or
                                       SUSPECT change. A 1x1 layer with C above 512
                                       ends with BAD_WEIGHTS
sparse_space_long                      Outside CI: 200 to 300 pixels square, 56x56 at
                                       C = 1,024, 12x12 at C = 2,048 and at K = 512,
                                       and a wide 1x1 layer: exact
sparse_conv1_limits                    The 1x1 size limits of conv1_limits on the
                                       sparse build, seven jobs run one at a time
                                       through a ring of three entries (one pixel
                                       at C = 5 and at C = 2,048, one and two rows
                                       of 4,096 pixels, 5x6 at C = 2,048, and
                                       K = 4,096 at 3x2 and at one pixel): each
                                       expected OK, exact and written once, and the
                                       queue is restarted after a job that ends
                                       HALTED, so all seven run. In the
                                       ``make test`` run of commit 5b52450 the five
                                       supported sizes end OK and exact, and the two
                                       C = 2,048 jobs end with BAD_WEIGHTS and fail
                                       their STATUS, IRQ_STATUS and output checks
                                       (known issue sparse_conv1_limits.enoki,
                                       caused by sparse_conv1_deep)
sparse_recovery_cost (DR-8, DR-20)     Sparse target layer, memory latency 40 and no
                                       backpressure: a V write flip, a partial sum
                                       flip, a staging, weight bank and block list
                                       double error, each in its own job about 40
                                       passes in: logged, OK, exact, and added cycles
                                       against a clean job at most two passes (4
                                       cycles per block of the busiest array) plus a
                                       refetch (read latency, 32 beats and 16 cycles)
sparse_campaign                        500 random single-bit flips during sparse jobs
                                       (section 2.8): at least 99% corrected, detected
                                       or harmless
sparse_unused_slots                    An 8x8x64 to 8 job fills every V word, then a
                                       double error in both codewords of every V word
                                       of slots 1 to 3 and a one-tile 4x4x64 to 8
                                       job, pad 0: OK, exact, no log entry, CORR_COUNT
                                       0 (section 2.4)
slow_memory_sparse                     8x8x64 to 64, pad 1, 410 of 1,024 blocks
                                       stored, TIMEOUT 0xFFFFFFFF, the memory of
                                       slow_memory_deep, then a fast memory silent
                                       for 20,000 cycles from the first weight
                                       address: OK, exact, an empty log, CORR_COUNT
                                       0, and each weight byte read once (no
                                       k-group reload)
=====================================  ===============================================

The dense figure of sparse_target is the job cycle count that dense_target
prints on its first seed, which the Makefile passes as ``+DENSE_CYCLES``.
sparse_target fails when the figure is missing. sparse_retry finds the sparse
scratchpad's RAMs through VPI by depth and word width (the V RAMs hold 32
words of two 104-bit codewords, and ``+GUEST_V=`` can narrow them by a word
of their path), so it depends on no instance name of the sparse scratchpad.
It fails when no RAM of the shape is found. The double errors are placed once
the first output burst has been accepted, when every block list and weight
bank word of the single k-group is read again by every later pass. Bits 104
and 105 of word 0 of every V RAM, in its guest codeword, are flipped once
word 0 of the first has been written after that, so the array that next
reads a guest word of cb 0 and tile 0 finds the error.

2.8 Sparse fault campaign
-------------------------

``sparse_campaign`` runs the flips of section 2.5 on the sparse build, with
the same classes of outcome, the same rules of attribution and the same
printed list of misses, and stops at 500 counted flips. The jobs are random
sparse layers of the four kinds of section 2.5, with their shares, H and W, C
and K (20 to 95% of blocks stored, one layer in eight a 1x1 layer, one in four
with transformed int8 filters), and every 25th job a 16x16x64 to 64 layer with
40% of its blocks, whose lists hold about 26 blocks per array. The sparse
build walks the k-groups outermost. The decoder loads the block lists and
weight banks of the next k-group once every pass of the one before has
committed, and the regions are filled again for it, so a layer of two or three
k-groups runs each of its tiles once after every reload. V fills take chunks
of 8 cbs, so C of 65 to 96 gives two. A sparse pass is an aligned 2x2 square
of tiles in the region's Z order, so an edge square holds only the tiles that
exist, and the passes are found from the V fill pointer as in section 2.5. The
accumulate stage of a pass starts when the command of its first chunk is
taken (``sw_*``). A command whose pass record matches a pass still in flight
is that pass's rerun.

``dv/tb/sk_sparse.vlt`` also makes the registers of sk_sparse_walk and of the
sparse decoder public. The sparse RAMs are found through VPI by their place in
the hierarchy, and a V, accumulator or staging flip goes into the word of the
n-th write of its half after the stage starts, n drawn over the writes that
the pass makes. A weight bank or list flip goes into a word of the k-group's
list length (``sd_len``) during accumulate, and array sites are aimed with
the block counts of the pass's own k-group. One job in five carries a single
decoder flip during the load of one of its k-groups, drawn at random, and no
other flip, so that every effect of the job belongs to it, and a decoder flip
whose aim falls after that load ends is not fired. The classes that differ from section 2.5 are listed below.

==========================  =====  =========================================  ==========
Class                       Share  Registers or words                         Stage
==========================  =====  =========================================  ==========
PE registers (7 classes)    26%    As in section 2.5                          Accumulate
Checksum column             3%     As in section 2.5                          Accumulate
Skew, deskew, accumulate    11%    As in section 2.5, with array checks       Accumulate
List walkers                6%     sk_sparse_walk, outside the row index      Accumulate
Row index and parity        4%     Walker slot and row index registers and    Accumulate
                                   their parity, each array's row load
                                   index, its parity and check
Sparse decoder              4%     sk_sparse_dec and its table and block      K-group load
                                   units
Input transform, sum check  7%     As in section 2.5                          V fill
Output transform, checks    7%     As in section 2.5                          Drain
Activation RAM              3%     As in section 2.5                          V fill
V RAM, home                 4%     Word written by the pass's V fill          V fill
V RAM, guest                5%     Word written by the pass's V fill          V fill
Weight bank RAM             6%     Word of one block of the array's list      Accumulate
Block list RAM              5%     Entry within the array's list length       Accumulate
Accumulator RAM             6%     Word written by the pass, home or guest    Accumulate
Staging RAM                 3%     Word written by the pass's drain           Drain
==========================  =====  =========================================  ==========

A flip in an array site is aimed at the 4 cycles per block of its own array,
after 9 cycles from the command to PE (0, 0) plus the PE's skew (27 cycles for
the accumulate stage). A walker flip may be reported by its array, the array
before it, the accumulate address check or the list, bank or V RAM, and a
decoder flip by any array, the accumulate address check, the list or the bank
RAM. An array site may be reported under its own position or the one before,
because a guest block of position p runs on array p + 1. The dense weight
transform and its row tag are left out, because they run only in the 1x1
jobs.

One run of ``make test`` (``sparse_campaign``, seed chanterelle) on the
RTL of commit a39205d counted 500 flips in 56 jobs and 173,195 cycles. 16
jobs had two chunks and 17 two or three k-groups, and 129 and 190 of the
counted flips fell in them. One flip was missed and no job stopped, so 99.80% were
corrected, detected or harmless, against the target of 99%. The miss is a
flip of a list entry held in a walker's prefetch queue (known issue
sparse_walker_queue_flip), listed below as the run prints it. No log push
named a site other than the flipped one, and no flip was charged by time. The
run left 22 flips in passes rerun for another flip and 34 RAM flips whose
word was not read again out of the count. It took 30 s of processor time,
against 17 s for the draw of one chunk and one k-group per pass (53 jobs,
93,639 cycles, on RTL that is not recorded, of commit d5b7088 or of a later
commit up to a39205d). The table gives the classes. The ``make test`` run of
commit 5b52450 gives the same counts, the same table and the same miss.

::

    MISS sk_tb_top.u_dut.u_cluster.g_sparse.g_walk[5].u_walk.queue_reg[2] bit 2,
    cycle 52433, sparse_campaign_19 pass 17 (list walkers): 17 output bytes wrong

==========================  =====  =========  =========  =======  ========  ======
Class                       Flips  Corrected  Recovered  Stopped  Harmless  Missed
==========================  =====  =========  =========  =======  ========  ======
PE partial sum                 23          0         16        0         7       0
PE product                     18          0         12        0         6       0
PE V, column 0                 16          0         15        0         1       0
PE V, columns 1-8              21          0         18        0         3       0
PE active weight               24          0         12        0        12       0
PE shadow weight               15          0         12        0         3       0
PE valid and swap              11          0          0        0        11       0
Checksum column                18          0         14        0         4       0
Skew and weight delay          20          0         15        0         5       0
Deskew                         11          0          4        0         7       0
Accumulate stage               22          0          7        0        15       0
Array checks                   10          0          9        0         1       0
Input transform                25          0         19        0         6       0
Input sum check                 9          0          8        0         1       0
Output transform               29          0         11        0        18       0
Output checks                  15          0          3        0        12       0
List walkers                   38          0          9        0        28       1
Sparse decoder                  8          0          0        0         8       0
Row index and parity           20          0         14        0         6       0
Activation RAM                 15         15          0        0         0       0
V RAM, home                     9          6          0        0         3       0
V RAM, guest                   15          3          0        0        12       0
Weight bank RAM                41         41          0        0         0       0
Block list RAM                 27         26          1        0         0       0
Accumulator RAM                28         28          0        0         0       0
Staging RAM                    12         12          0        0         0       0
Total                         500        131        199        0       169       1
==========================  =====  =========  =========  =======  ========  ======

A run of commit cbe43d9 (RTL of commit d5b7088), whose campaign grouped the
next 4 tiles of a region into a pass instead of an aligned 2x2 square, failed
its own plan check (284 V fills outside the plan), with 500 flips and none
missed.
One of its flips, in the sparse decoder's table counts during a k-group load,
failed the update count of every attempt of its pass, so the job stopped with
FAULT (known issue sparse_decoder_flip_stop). A home or guest V flip counts as
harmless when its word was read only for the other codeword, and two bank or
list flips of one job can meet in one word (known issues
sparse_campaign_v_word and sparse_campaign_same_word).

``sparse_recovery_cost`` (seed morel) measures 309, 181, 61, 305 and 253
added cycles for the V fill, accumulate and drain transients and the weight
bank and block list double errors on the RTL of commit 5b52450, against a
bound of 296. It fails for the V fill and the weight bank, as listed in the
known issues. On the RTL of commit d5b7088, ``sparse_space`` passed on both
seeds (stinkhorn and earthstar, 203 s and 230 s of wall time on a loaded
machine), with its six drawn layers and the format-error checks of section
2.7. In those runs the first two errors left the 8 channels of k-group 0
written exactly and the third left 16 and 48 channels of the k-groups before
the failing stream.

Every campaign (fault_campaign, conv1_campaign and sparse_campaign) prints
per class the drawn flips that were not counted and why: not fired (the aim
passed during a recovery, the stage did not start again, a RAM word waited
for a write that did not come, or a decoder aim fell after the load),
unresolved (the pass was rerun or discarded for another flip), never read, and
spare (fired after the campaign had its flips). Each also prints its jobs and
counted flips on layers of two or more chunks and of two or more k-groups.

3 Coverage
==========

Both top-level testbenches are built with line and user coverage (Verilator
``--coverage-line --coverage-user``), so each build is compiled once and the
CI runs of ``make test`` are also its coverage runs. Every run writes its own
coverage file under ``build/coverage/dense`` or ``build/coverage/sparse``.
``make coverage`` merges the files of each build with verilator_coverage and
counts the points of the RTL files in the build's file list. A point is
counted once per source position, with its hits summed over every instance,
so a line of ``sk_array`` counts once and not sixteen times. The checkers and
the testbench are not counted.

The point kinds and their limits are listed below.

==========================  ==========  =====================================
Point                       Kind        Limit
==========================  ==========  =====================================
Statement block             Line        90% per build
If, else or case arm        Branch      90% per build
Cover property              Cover       Listed with its count, never fails
==========================  ==========  =====================================

The target fails when a CI run of a build left no coverage file, when a line
of ``dv/coverage/exclusions.txt`` cannot be read, or when the lines or the
branches of a build are below 90%. It prints the uncovered points per file
and writes annotated sources to ``build/coverage/<build>/annotated``. A cover
property that is never hit stays in and is printed as never hit.

3.1 Exclusions
--------------

Each exclusion names its file and lines, its build and its reason. The three
below are functions that run only at elaboration, to compute a parameter, and
never in simulation.

==========================  =====  ==========================================
Lines                       Build  Reason
==========================  =====  ==========================================
sk_secded_enc.v 20 to 36    Both   cover_masks, for the MASKS parameter
sk_secded_dec.v 19 to 33    Both   data_position, for the POSITION parameter
sk_secded_word.v 21 to 32   Both   check_bits, for the lane and tail widths
==========================  =====  ==========================================

3.2 Cover points
----------------

The cover points are cover properties in bound checkers. Those below cover
the corner cases of the requirements and of section 2.3. The
checkers of the cluster and the array hold six more (c_fast_return,
c_err_lane, c_err_vpar, c_err_tag, c_load_at_swap and c_sw_waiting).

===================  ====================================================
Cover point          Event
===================  ====================================================
c_retry_first        A rewind with no other since the last commit
c_retry_second       A second rewind before the next commit
c_refetch            An in-place refetch after a double error
c_refetch_again      A second refetch before the next commit
c_third_failure      The third failure of one pass
c_suspect_done       A job ends with a suspect source logged
c_abort_running      An abort while a job runs
c_bus_error          A bus error reported to the sequencer
c_stream_fill        A weight fill of a streamed layer (C above 512)
c_drain_stall        A drain command held by the output unit
c_reads_16           16 read bursts outstanding
c_writes_8           8 write bursts outstanding
c_abort_reads        Reads abandoned with bursts outstanding
c_abort_writes       A stop with write bursts outstanding
c_timeout            A bus timeout abandons every client
c_read_slverr        A read beat with SLVERR
c_read_decerr        A read beat with DECERR
c_write_error        A write response with an error
c_split_4k           A write piece split at a 4 KB boundary
c_empty_list         A sparse array starts a walk of an empty block list
c_guest_block        A sparse array reads a guest block
c_walk_addr_fail     The walker's weight or V address check fails
===================  ====================================================

3.3 Results
-----------

The figures below come from the runs of ``make test`` in a clean-clone
``.ci/run`` of commit 5b52450, read by ``make coverage``. A run that fails only as its known issue lists
(section 1) stops before it writes a coverage file, so ``make coverage``
judges its log in the same way and names it and leaves it out:
retry_dropped_first in both builds, and sparse_conv1_limits and
sparse_recovery_cost in the sparse build.

========  ====  ==============  ==============  ===================
Build     Runs  Lines           Branches        Cover points hit
========  ====  ==============  ==============  ===================
Dense     94    622 of 648,     1,268 of 1,320  21 of 24
                96.0%           96.1%
Sparse    50    853 of 884,     1,590 of 1,662  21 of 28
                96.5%           95.7%
========  ====  ==============  ==============  ===================

The cover points never hit are listed in the known issues
(cover_points_unhit). Instrumentation added about a third to the compile
time of a top-level testbench and about 30% to its run time (the testbench
of ``make test-top``, built and run with and without coverage on RTL that is
not recorded, of commit ff57eb8 or of a later commit up to 523ddd0), which
is less than a second build and a second run of the CI lists would cost.

4 Continuous integration
========================

``.ci/run`` installs the Python packages, checks the tools and runs the test
command of the README, ``make lint elab test coverage formal mutants-ci``,
one goal after the other. Inside ``make test``, the model tests, the unit
testbenches and the two top-level builds run side by side, and then the dense
and the sparse runs, each on half the cores, with the longest runs started
first. Verilator's C++ is compiled file by file with long functions split
(``--output-groups 0 --output-split-cfuncs 1000``), and the code that runs
once at start-up is compiled without optimization, so a top-level build takes
a few minutes instead of a quarter of an hour. ``make coverage`` reads the
files of the same runs, and ``make mutants-ci`` builds one guarded copy per
unit testbench and per top-level build.

A clean-clone run of ``.ci/run`` of commit 5636e1c, limited to two cores
(``taskset -c 0,1``) with an empty HOME, took 70 min 16 s, of which the test
command took 70 min 10 s, within the 120 minutes that CI must stay well
inside on such a machine. The same run of commit 69bcfb1 (the same RTL, with
every job of sparse_conv1_limits run) took 60 min 34 s on two cores
(``taskset -c 6,7``) while top-level simulations ran on the other six. The
same run of commit 5cd19d0 on all eight cores took 22 min 5 s, and that of
commit 80cd90a 25 min 54 s, within the half hour.

The layer figures for information and the further seeds of the random tests
run in ``make test-long``, outside CI, on the same binaries. They are listed
below.

==========================  ===================================================
Test                        Runs in make test-long only
==========================  ===================================================
rate_c256, rate_c512,       Every seed
rate_c2048, conv1_rate
dense_random                Seeds fir and hazel
wide_random                 Seeds egret, godwit, lapwing and merlin
conv1_random                Seeds aspen and poplar
sparse_random               Seeds holly and sloe
==========================  ===================================================

Every target measurement stays in ``make test``: dense_target,
sparse_target, fault_campaign, conv1_campaign, sparse_campaign, retry_target,
retry_stages, sparse_recovery_cost, act_refetch_deep and act_fill_rate.
