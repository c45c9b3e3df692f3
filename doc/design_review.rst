=====================================
Skoll-CNN Design Review
=====================================

1 Findings
==========

The plan was reviewed before design by reviewers who had only the requirements
and the plan. Each finding below was shown with a concrete failing case, and
the plan carries its fix. A second reading of the plan added findings DR-13
to DR-16. The covering test column names the test or run
that shows each case. Where no such test exists, the column says so.

The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-1
     - Sparse target layer with zero blocks at random places. Every pass reuses
       the same weights, so the position with the most nonzero blocks sets the
       pace of every pass, giving 0.53 to 0.55 of dense.
     - High
     - Guest scheme: array r also computes blocks of position r - 1, marked per
       block in the weight stream. Software balances the arrays to within one
       block by a ring prefix sum. Sparse sub-blocks are 4 tiles.
     - ``sparse_target`` runs the target layer with 410 of 1,024 blocks
       stored at random places on three seeds and fails above 0.5 of the
       dense cycles. On the RTL of commit 5b52450 it measured 0.488 to
       0.489 (``make test``), and 0.52 to 0.58 with the guest bitmaps
       cleared, so the guests do what the fix claims. The README gives the
       cycle counts.
   * - DR-2
     - A fault in pass i while pass i - 1 is still writing. A checkpoint at the
       oldest unretired pass restarts pass i - 1 and rewrites its tiles, and
       its failure count can clear while pass i keeps failing.
     - High
     - A commit point (oldest uncommitted pass) holds the restart record; a
       separate retire point tracks write completion; resources are released
       at commit.
     - ``fault_last_tile`` and, for 1x1 layers, ``conv1_retry`` (a fault in
       the last pass with writes outstanding) and ``retry_third_failure`` (three failures of the last
       pass with writes outstanding: FAULT, suspect, committed passes written
       once). The sequencer checker bounds rewinds between commits.
       ``make formal`` at small sizes proves that a third failure stops the job
       (task third), and by k-induction the write order, that no committed pass
       runs again, the retry bound at the commit point (task pipeline) and that
       no tile is written twice (task once). A failure reported in the
       rewind cycle is counted but leaves its pass uncharged, because a pass
       left charged with no rerun would let the next pass commit in its
       place. The stop-time bound is not decided (known issue formal_stop). The sequencer unit test stops jobs with committed passes waiting for the
       write client. The write-once checker of every top-level test covers
       the write side.
   * - DR-3
     - A double error in a staging word found while the pass's bursts are
       being sent. Earlier bursts are already in DRAM, so a retry writes those
       tiles twice.
     - High
     - The staging half is read back and checked before the pass commits and
       before its first write address. A failure there repeats the drain from
       the held accumulator half.
     - Staging read-back runs in every top-level test. ``error_log``,
       ``ram_double_errors``, ``fault_last_tile``, ``retry_stages`` and
       ``retry_target`` put double errors in staging words; each checks that
       no byte is written twice. The sequencer unit test repeats the drain
       once, twice and three times (a stop), and while the next pass
       accumulates.
   * - DR-4
     - Memory drops a read response or never raises WREADY. The timer fires but
       the stop waits for every answer, so no status or interrupt comes.
     - High
     - A timeout ends the job at once with status and interrupt. A bus-busy bit
       blocks new jobs until every transaction is answered or the block is
       reset. The timer also runs while a VALID is not accepted.
     - ``timeouts``: a dropped read burst, WREADY held low and AWREADY held
       low, each ending with TIMEOUT and BUS_BUSY.
   * - DR-5
     - A flip in the first PE's V register of a row changes the 8 data lanes
       and the checksum lane alike, so the lane relation holds while 8 outputs
       are wrong.
     - Medium
     - Per-channel parity travels with V along the whole row and is checked at
       its far end.
     - Cluster unit test with flips in column 0's V register. ``fault_campaign``
       flips the V register of every PE, with column 0 as a class of its own.
   * - DR-6
     - A 1x1 pass with a pixel in the last row of a tile fails the input sum
       check with s = (1, 1, 1, -1) on healthy data.
     - Medium
     - The 1x1 check uses s = (1, 1, 1, 1).
     - ``conv1_clean`` (random 1x1 jobs, a third with only -128 and 127: an
       empty error log and CORR_COUNT 0) and the 1x1 slice of the fault
       campaign, ``conv1_campaign``.
   * - DR-7
     - Bit 33 of a 36-bit Y register flips. A check modulo 2^32 passes while the
       output saturates.
     - Medium
     - The output-transform check compares the sum over k of Y with A^T (sum
       over k of M) A at full width, from an independent tree.
     - ``fault_campaign`` flips random bits of every output-transform
       register, Y included. A slice aimed at the upper bits of Y is not
       built.
   * - DR-8
     - Sparse target, checksum mismatch found in the drain. The rerun needs a V
       refill and overlaps the next pass, adding more than two passes.
     - High
     - The lane relation is checked on every accumulator write, so array faults
       are found while the pass still holds its V half. Drain-stage faults
       repeat the drain.
     - ``retry_target`` measures the added cycles of one transient per stage
       and one activation double error on the dense target layer against two
       passes plus one refetch, and ``retry_stages`` the same on a 12x12x64 to
       64 layer. ``sparse_recovery_cost`` measures the same on the sparse
       target layer, where the V fill transient and the weight bank double
       error miss the bound (known issue sparse_recovery_cost.morel).
   * - DR-9
     - A flipped kb bit in a sparse block-list entry sends later blocks to the
       wrong accumulator slot, and both slots still meet the lane relation.
     - High
     - SECDED on block lists, parity on address pipelines, and an update count
       per accumulator word checked in the drain.
     - Update count is built and checked in every drain. Parity on the
       accumulate tags and on the accumulator read and write requests, and
       on the input transform's read requests, V writes and fill command:
       ``detect_acc_tag`` and ``detect_xform_addr`` flip each of them and
       check the report, the rerun and exact output. ``fault_campaign``
       flips the accumulate-stage address and tag registers. ``sparse_retry``
       puts a double error in a block list word and checks the reload, the
       rerun and exact output. The sparse accumulate tags carry the guest
       bit and the per-array address in their parity. The drain's addresses
       and tags carry parity too (``detect_drain_addr``).
   * - DR-10
     - Double error in the activation RAM on the target layer. Refetching the
       whole region or k-group costs far more than a tile.
     - Medium
     - Refetch in place only the failing tile's 4x4 patch, or the failing
       (kb, cb) weight block. The activation refetch reads the patch's 16
       pixels with every channel, not one cb, because the DMA writes the
       activation banks whole pixels at a time. A patch of one cb would need
       a run type of its own, and even at C = 2,048 the whole patch (32 KB)
       stays inside the recovery limit.
     - ``ram_double_errors`` puts a double error in each RAM, and
       ``retry_stages`` measures the added cycles of an activation refetch.
       ``act_refetch_deep`` measures it at C = 2,048 (8x8x2048 to 64, pad
       1) against two passes of 4,608 cycles plus one refetch of 1,080
       cycles.
       ``retry_weight_dbe`` checks that a weight double error reads only the
       failing block again.
   * - DR-11
     - 56x56x256 to 256 layer with 150 to 200-cycle write responses. With 8
       writes outstanding and one piece per pixel the layer is write-bound.
     - Medium
     - The budget states the write-response bound (under 128 cycles) for layers
       whose K exceeds one k-group.
     - Performance test of a K > 64 layer at a stated write latency. Not
       built.
   * - DR-12
     - A sparse weight stream sent to the dense build runs and gives wrong
       output that no check can see.
     - Low
     - The descriptor carries a weight format, and a build that lacks the
       format fails the job as invalid.
     - ``desc_errors`` top-level test (dense build with WFMT 1), and
       ``sparse_wfmt`` on both builds (a 3x3 descriptor with the other
       build's format and a 1x1 descriptor with WFMT 1).
   * - DR-13
     - C = 192, so a pass has three chunks and V halves are reused. A lane
       error in chunk 2 restarts accumulate with the held V half, which now
       holds chunk 2, so chunk 2's data meets chunk 0's weights and all checks
       pass. A flip between the parity generator and the V encoder is stored
       with good ECC and bad parity, so every rerun fails the same way.
     - High
     - Every retry in accumulate refills V from the activation half, starting
       at chunk 0, before accumulating again. The activation half is held until
       commit.
     - Every rewind refills V from chunk 0. ``retry_chunks`` (both builds)
       puts a partial sum flip, and in another job a V parity bit flipped
       before the V encoder, in chunk 2 of a pass of a 16x16x192 to 80 layer,
       and requires one rewind whose first V fill starts at cb 0, the
       failure logged by its array, OK and exact output.
   * - DR-14
     - A 32-byte activation beat holds 32 channels of one pixel. With the bank
       chosen by (y mod 4, x mod 4) its four words go to one single-port bank,
       so the fill takes 8 bytes per cycle and the sparse target is missed.
     - High
     - The bank is (y mod 4, (x + cb) mod 4). A beat's four words go to four
       banks, and a tile window of one cb still reads each bank once.
     - ``act_fill_rate`` top-level test: the fills of a 16x16x64 layer must
       carry a read beat in every cycle, 32 bytes per cycle, when the memory
       never stalls.
   * - DR-15
     - A transient drops one accumulator update. All nine lanes are lost
       together, so the lane relation holds and the update count is short.
       Repeating the drain reads the same short word three times and stops
       the job with a healthy array logged as suspect.
     - High
     - An update-count mismatch reruns the pass from refilled V, like an
       accumulator double error. Only faults that arise in the drain repeat
       the drain.
     - Update-count and accumulator double errors found in the drain rerun
       the pass. ``ram_double_errors`` covers the accumulator double error.
       ``retry_dropped_update`` (both builds) clears the accumulate stage's
       valid bit of one item in chunk 1 and in chunk 2 of a three-chunk pass
       and requires update count entries with the count one short, one
       rewind, no drain repeat, OK and exact output. ``retry_dropped_first``
       drops the only update of a word whose pass expects a count of 1
       (C = 8). The word left by the pass two before then holds that count,
       and the job ends OK with wrong output and no log entry in both builds
       (known issue retry_dropped_first).
   * - DR-16
     - One failure count serves the three uncommitted passes in flight. A
       permanent fault can get four retries when the count clears on an older
       pass's commit, and three single transients in three passes stop a job.
     - High
     - Each pass in flight keeps its loop indices and failure count. A failure
       is charged to the pass in which it occurred, and its count clears only
       when that pass commits.
     - Each ring record holds its own failure count and charged flag.
       ``retry_third_failure`` and ``retry_weight_dbe`` (two failures of one
       pass, job completes). ``retry_bound`` runs on three-chunk passes of a
       three-k-group layer two failures of one pass and then two of the
       next (OK, four rewinds), and three of one pass (FAULT, SUSPECT), in
       both builds, and in the dense build one failure in each of three
       passes in flight in one attempt on a two-k-group layer (OK, one
       rewind). The sequencer unit test runs two and three
       failures of one pass and one failure in each of three passes.
       ``make formal`` proves that a third failure stops the job (task third)
       and the retry bound at the commit point (task pipeline).
   * - DR-17
     - Target layer with arrays of 25 and 26 blocks. A walker that starts the
       next pass when its own list ends puts two passes in the cluster for 4
       cycles, so one array uses the other pass's V and accumulator half, and
       a lane failure in the slower array must also pull back the array that
       started early.
     - High
     - Every walker starts the next pass in the cycle after the last array's
       last block, from list heads read ahead during the pass. The next
       command waits in the cluster, and a failure of a pass reruns from the
       commit point, so the pass started behind it is rerun as well.
     - ``dv/unit/cluster_sparse``: passes back to back start in the cycle after
       the last bank read; a lane failure in the last block of the slowest
       array with the next pass waiting is reported for its own pass, and
       both passes rerun exactly. ``sparse_target`` prints the job's cycles
       by part. Both pass in the ``make test`` run of commit 5b52450.
   * - DR-18
     - 56x56x64 to 128 (two k-groups). A head read ahead in k-group 0's last
       pass is used by k-group 1's first pass after the lists are rewritten,
       so a different first cb gives silently wrong output and a different
       slot fails the update count on every attempt. The same holds after a
       list repair, a stop or reset, and for list pieces written per chunk.
     - High
     - A read-ahead is valid only until its list is written. Reset, stop,
       every list write of the array and a change of its list length clear
       it, and the pass then reads entry 0 after its command.
     - ``dv/unit/cluster_sparse``: k-group load with the same lengths and
       other first blocks and slots, repair of one list, stop while idle and
       in a pass, reset in mid-traffic, each followed by exact passes. List
       pieces per chunk are not built in the sparse build, so no test covers
       them. The cases pass in the ``make test`` run of commit 5b52450
       (seeds oak and rowan).
   * - DR-19
     - The next k-group's load overlaps the last pass's drain. A drain-port
       double error reruns that pass after the banks partly hold the next
       k-group, and the checksum weights formed after the bank keep the lane
       relation, so the corruption is silent.
     - High
     - Banks and lists stay single-buffered. A load is raised only when every
       pass of the k-group before has committed, and the decoder writes two
       blocks at once so that the load runs near the bus rate instead.
     - The load condition is in the sequencer. ``sparse_acc_group`` puts an
       accumulator double error in the last pass of k-group 0 of a
       two-k-group layer, as the drain reads it, and requires a logged
       error, OK and exact output. The unit testbench of the decoder
       measures the load rate.
   * - DR-20
     - A block-list double error on the sparse target layer. The lost entry
       can be rebuilt only from all kb tables, whose addresses depend on the
       popcounts before them, so chained re-reads or a k-group reload exceed
       two passes plus one refetch.
     - Medium
     - The decoder keeps every table row of the k-group on chip with SECDED.
       After a list double error alone it rebuilds the failing arrays' lists
       from those rows, one entry per cycle, with no memory read. A row with
       a double error falls back to a reload.
     - The decoder's unit testbench (rebuilt lists, fallbacks, rebuild time).
       sparse_retry places a list double error at the top level.
       ``sparse_recovery_cost`` (``make test``, seed morel) measured 253
       added cycles on the target layer on the RTL of commit 5b52450,
       against the bound of 296.
   * - DR-21
     - The planned wrap test (C = 2,048, V = -512, U = -2,048 on every
       product of one lane) puts no guest marks on that lane. Its guest slot
       then holds zero, full width equals modulo 2^32, and the test passes
       while the output check adds the home and guest lane sums at full
       width and would fail a pass whose home and guest lane values add to
       2^31 or more.
     - Medium
     - The wrap test splits the lane's blocks between home and guest with
       guest marks. The output check takes 2^32 off, or puts it back, for
       every lane whose home and guest values add outside the int32 range,
       as the transform's lane-by-lane add does.
     - ``dv/unit/out`` in the sparse build: wrap drains with home and guest
       lanes of 2^30 or more in magnitude, no report and exact staging
       words. ``sparse_wrap`` (``make test``) splits the lane's blocks
       between home and guest, 2^30 on each, at the top level.

2 Smaller corrections
=====================

The largest magnitude of V is 512, which still fits 11 bits. Output rows are
contiguous only where one k-group covers all K. The pass pipeline has four
stages.
