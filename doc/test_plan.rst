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
dv/unit/spad_bank                      Read-after-write order of one RAM bank against
                                       a reference memory and SECDED encoder: held
                                       write answered only for its own address,
                                       one-port and two-port halves
dv/unit/xform                          V fill against a reference transform, padding
                                       at every edge, weight rows and checksum
                                       weights, sum check silent on clean data and
                                       firing on forced flips
dv/unit/cluster                        Accumulator words after every pass, n_kb 1 and
                                       8, partial sub-blocks, checksum wrap, lane and
                                       V parity checks on forced flips in V (column
                                       0 included), partial sums and weights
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
stride_limits                          Pixel strides of 2^16 bytes and more: row
                                       strides one below the product and products
                                       past 2^32 end with BAD_STRIDE, exact row
                                       strides run and are checked
vfill_ready_hold                       Transform ready held low for random stretches;
                                       every V fill command is held until taken and
                                       the output is exact (C from 65 to 200)
=====================================  ===============================================

2.4 Mutants
-----------

The mutant table ``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs:
one-line RTL faults drawn once with shuf (seed kestrel) across the seven built
units, 15 in control logic and 15 in datapath. ``dv/mutants/draw.py`` lists and
classifies the candidate lines and picks each fault from its fixed operator
list. ``dv/mutants/run.py`` applies each fault to a copy under the build folder
and runs its test. The test is a unit testbench, a top-level test on all of its
seeds, or an eqy proof (``eqy:<row>``, configured in ``dv/mutants/eqy``) that
the clean and the mutated unit are equivalent. A failing test, including the
cycle watchdog and the bound assertions, kills the mutant. A build error or a
wall-clock time-out does not, and neither does an eqy run that ends without
PASS.

The first run of ``make mutants`` killed 23 of the 30 mutants. The seven
survivors were dealt with as listed below.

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

The mutants' share of CI is ``make mutants-ci``, which is part of the test
command in the README. It runs the ten rows whose test is a unit testbench (m16
and m18 to m26) and the three eqy proofs (m02, m08, m15), prints the tally per
unit, and fails on any row that is neither killed nor proved. The runs below
were made on the shared eight-core machine with a load average of 18 to 25
from other work, so their wall-clock times are several times those of an idle
machine (the bank testbench builds in 25 s idle and took 141 s under that
load). No run on an idle machine was made. The target therefore belongs with
the coverage and formal targets, whose CI aims at half an hour, rather than in
the ten-minute set.

=====================================  ===========  ==========  ==========
Run                                    Rows         Wall clock  CPU time
=====================================  ===========  ==========  ==========
``make mutants-ci``, three at a time   10 killed,   19.7 min    32.5 min
                                       3 proved
Unit testbench rows alone, an earlier  10 killed    25.2 min    21.8 min
run
eqy proof of m15 alone                 1 proved     14 s        22 s
eqy proof of m08 alone                 1 proved     3.0 min     5.1 min
eqy proof of m02 alone                 1 proved     6.0 min     3.5 min
=====================================  ===========  ==========  ==========

The 17 top-level rows (m01, m03 to m07, m09 to m14, m17, m27 to m30) stay
outside CI and run only under ``make mutants``, because each needs its own
build of the top-level testbench. On a nearly idle machine (load average
about 2) the clean build took 3 min 40 s with three compile jobs. Under the
load above the clean build took 358 s and the rebuilds for m04 and m07 took
466 s and 527 s, although ccache (installed through apt) held the clean
build's objects. A one-line RTL change makes Verilator regenerate the whole
model, and 18 of the 52 compiler calls of the two rebuilds still missed the
cache, so a rebuild cost no less than a clean build. Seventeen such builds,
three at a time, take six rounds of a build: about 22 minutes at the idle build
time and 36 to 53 minutes under the load above, which leaves no room for the
other CI targets. Lowering the C++ optimization of these builds was not
measured.

3 Planned tests
===============

The cases below are specified and not yet built, because the retry, the 1x1
layers or the sparse build they cover are not built. Each names the design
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
retry_bound (DR-16, DR-2)              A permanent fault in one array with passes in
                                       flight: exactly two retries of the failing
                                       pass; three single transients in three passes
                                       in flight complete the job
fault_campaign                         2,000 single-bit flips in array registers,
                                       transform pipelines and RAM words, at least 99%
                                       corrected, detected or harmless
recovery_cost (DR-8)                   One transient per stage on the target layer,
                                       added cycles against two passes plus a refetch
sparse_target (DR-1)                   Sparse build, 60% zero blocks at random places,
                                       at most 0.5 of dense cycles
conv1x1 (DR-6)                         Random 1x1 layers with zero detections
=====================================  ===============================================
