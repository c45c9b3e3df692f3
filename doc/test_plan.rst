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
                                       layers in ``dv/tests/cases``, among them C =
                                       2,048 with every input -128, which reaches the
                                       largest accumulation of either sign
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
                                       read by the rerun: the failing (kb, cb)
                                       block alone is read again and the job ends
                                       OK and exact
retry_stages                           One transient in V fill, accumulate and
                                       drain, and one activation double error, on a
                                       12x12x64 to 64 layer: OK, exact, and the
                                       added cycles printed and held to two passes
                                       plus one refetch (DR-8, DR-10)
retry_stream                           C = 520 and 600 (streamed rows): a lane
                                       failure in the second pass, and a double
                                       error in a streamed row after its first
                                       write. Each job ends OK and exact, and a
                                       rerun pass streams its rows again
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
=====================================  ===============================================

The tests from deep_channels to rate_c2048 run their jobs one at a time,
except wide_random, which keeps a ring full. Each of those single jobs also
checks that BUSY_CYCLES equals tiles x KB x CB, since each valid (tile, weight
block) pair takes the arrays for exactly one cycle. Backpressure is on in every
one of these tests except the rate tests, whose memory never stalls, as in
dense_target.

``one_layer`` runs a single packed layer whose H, W, C, K, pad and memory
latencies come from plusargs (``+H= +W= +C= +K= +PAD= +RLAT= +WLAT=``, and
``+BP=1`` for backpressure). It checks the output against the model and
prints the job and busy cycles. It is a measuring aid and is not part of
``make test``.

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
