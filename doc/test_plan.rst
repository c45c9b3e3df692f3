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

2 Tests
=======

2.1 Model
---------

The model tests are listed below (``make test-model``).

=====================================  ===============================================
Test                                   Checks
=====================================  ===============================================
test_model.py, ConvInteger             int32 accumulations against onnxruntime on the
                                       layers in ``dv/tests/cases``
test_model.py, Winograd                Winograd accumulations equal direct ones
test_model.py, requantization          7.2 against Python integers, extremes included
=====================================  ===============================================

2.2 Unit testbenches
--------------------

Only the hardest units have testbenches of their own (``make test-unit``).

=====================================  ===============================================
Testbench                              Checks
=====================================  ===============================================
dv/unit/secded                         Every single flip corrected, double flips
                                       detected, at widths 9, 32, 64, 70 and 96
dv/unit/xform                          V fill against a reference transform, padding
                                       at every edge, weight rows and checksum
                                       weights, sum check silent on clean data and
                                       firing on forced flips, the slot named with
                                       every returned activation read
dv/unit/cluster                        Accumulator words after every pass, n_kb 1 and
                                       8, partial sub-blocks, checksum wrap, lane and
                                       V parity checks on forced flips in V (column
                                       0 included), partial sums and weights, the
                                       pass tag of every report
dv/unit/seq                            Sequencer with stub neighbours: every V fill,
                                       drain and write-out against the loop nest of
                                       the unit specification; one failure in V fill,
                                       accumulate and drain and a V double error,
                                       each rerun from the commit point; two
                                       failures of one pass retried and a third
                                       stopping the job with no further attempt;
                                       one failure in each of three passes; aborts,
                                       SLVERR, DECERR and timeout with passes in
                                       flight and with committed passes still
                                       waiting for the write client
=====================================  ===============================================

2.3 Top-level tests
-------------------

The top-level tests are listed below (``make test-top``).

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
act_fill_rate                          Read beats in at least 90% of cycles while the
                                       activation and weight fills run (DR-14)
reset_mid                              Reset in mid-traffic on reads and on writes,
                                       an AXI4-Lite access in the first cycle after
                                       reset, then a full job
retry_third_failure                    One partial sum flipped in the last pass on
                                       each of three runs, writes outstanding:
                                       FAULT, SUSPECT names the array, three log
                                       entries, every earlier pass written once and
                                       the last pass not at all (DR-2, DR-16)
retry_weight_dbe                       A lane failure, then a weight double error
                                       read by the rerun: the k-group is refetched
                                       and the job ends OK and exact
retry_stages                           One transient in V fill, accumulate and
                                       drain, and one activation double error, on a
                                       12x12x64 to 64 layer: OK, exact, and the
                                       added cycles printed and held to two passes
                                       plus one refetch (DR-8, DR-10)
=====================================  ===============================================

2.4 Mutants
-----------

The mutant table ``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs:
one-line RTL faults drawn once with shuf (seed kestrel) across the seven built
units, 15 in control logic and 15 in datapath. ``dv/mutants/draw.py`` lists and
classifies the candidate lines and picks each fault from its fixed operator
list. ``make mutants`` applies each fault to a copy under ``build/mut`` and runs
its test, the unit testbench or the named top-level test on all of its seeds. A
failing test, including the cycle watchdog, kills the mutant. A build error or
a wall-clock time-out does not. ``make mutants`` is not part of CI yet.

One run of ``make mutants`` killed 23 of the 30 mutants, and the table below
lists the survivors. None has a new test or an equivalence proof yet, and none
is waived.

======  ===========  ======================================================
Row     Unit         What survives
======  ===========  ======================================================
m01     registers    Reset value of the descriptor-check start pulse
m02     registers    Reset value of the check-done pulse
m04     registers    Upper half of the output stride product stuck at zero
                     (only strides of 2^16 bytes or more)
m07     sequencer    V fill command accepted without its ready
m08     sequencer    Pass tag of a bus-error log entry
m15     scratchpads  Codeword pick of a weight double error
m16     scratchpads  Held-write hit without its address compare
======  ===========  ======================================================

2.5 Formal
----------

``make formal`` runs SymbiYosys on the sequencer, one run per task of
``dv/formal/sk_seq.sby``, and fails when a run fails, times out or ends
undecided. It is not part of CI yet. The harness ``dv/formal/sk_seq_formal.sv``
leaves every neighbour free, constrained only by these rules of the unit
specification, written as assumptions:

* Fills, V fills, drains and write-outs are taken one at a time and answered
  once, in order. No fill is taken or answered during a stop, and a timeout
  abandons every client.
* Transform reports come only during a V fill, output-unit reports only
  during a drain and before its done, and cluster reports only while items
  are in flight, naming a pass between the commit point and the walk.
* ``cl_pass_done`` follows the item tagged last by a fixed latency of 1 to
  24 cycles.
* The DMA is idle only with nothing outstanding, and bus errors and timeouts
  come only with a transaction outstanding.

The descriptor is held to small checked layers: 3x3 with pad 0 or 1, H and W
up to 18, C up to 16 (CB up to 2) and K up to 72 (KB up to 9, so two
k-groups). Where a property does not depend on the loop order, the pass walk,
the fill commands and the error-log queue are cut to free values, which only
widens the behaviour checked. Each property is also written as concurrent SVA
beside its proof form in ``rtl/chk/sk_seq_order_chk.sv``, which is bound to
``sk_seq`` in every Verilator build.

The tasks and their results are listed below.

=========  ============================================  ==========================
Task       Property                                      Form and result
=========  ============================================  ==========================
order      A write-out only of a committed pass; at      Bounded, depth 40: passes
           most two committed passes wait; no commit
           of a drain with an output-unit report or
           after a stop
fields     Write-outs in commit order, each with the     Bounded, depth 48: fails
           fields of its own drain                       at depth 44, passes at 40
                                                         (known issue)
rerun      Every V fill and drain is of a pass between   Bounded, depth 40: passes
           the commit point and the walk, so no
           committed or written pass runs again
once       No (tile, kb) pushed by the walk or sent to   Bounded, depth 48, walk
           write-out twice in a job; region offsets      kept: not run to the end
           never overlap the region origin               (known issue)
retry      The failure count at the commit point stays   abc pdr, unbounded:
           within two while the job runs                 undecided (known issue)
third      A failure charged to a pass that already has  k-induction, depth 8:
           two stops the job in the next cycle           proved
stop       A stop reaches the idle state within 96       abc pdr, unbounded:
           cycles in which no neighbour owes an answer   undecided (known issue)
=========  ============================================  ==========================

A bounded run starts from reset, so it cannot reach a third failure of one
pass: every recovery waits 64 cycles without an item before its rewind. The
third-failure path is covered by the ``third`` proof, by the unit test and by
the SVA form in every top-level retry test.

3 Planned tests
===============

The cases below are specified and not yet built. Each names the design
review finding it covers.

=====================================  ===============================================
Test                                   Case
=====================================  ===============================================
retry_chunks (DR-13)                   C = 192, lane fault in chunk 2; the rerun
                                       refills V from chunk 0 and the output is exact.
                                       A flip between the parity generator and the V
                                       encoder recovers in one retry
retry_dropped_update (DR-15)           A valid bit cleared in the accumulate pipeline;
                                       the count mismatch reruns the pass, not the
                                       drain
retry_bound (DR-16)                    Three single transients in three passes in
                                       flight complete the job
fault_campaign                         2,000 single-bit flips in array registers,
                                       transform pipelines and RAM words, at least 99%
                                       corrected, detected or harmless
recovery_cost (DR-8)                   One transient per stage on the target layer,
                                       added cycles against two passes plus a refetch
                                       (retry_stages measures a smaller layer)
sparse_target (DR-1)                   Sparse build, 60% zero blocks at random places,
                                       at most 0.5 of dense cycles
conv1x1 (DR-6)                         Random 1x1 layers with zero detections
=====================================  ===============================================
