# Skoll-CNN

Skoll-CNN is an INT8 convolution engine for camera perception. It runs stride-1
3x3 layers as exact integer Winograd F(2x2, 3x3), and 1x1 layers as plain
GEMM, on 16 weight-stationary 8x8 arrays (1,024 multipliers), one per Winograd
position, each with a ninth checksum column. Two builds share every unit but
the weight path: the dense build transforms raw 3x3 weights on chip, and the
sparse build takes 3x3 weights pruned and transformed in the Winograd domain
and skips their zero 8x8 blocks. Jobs are layer descriptors in a ring in DRAM. Data moves over
one 256-bit AXI4 manager, registers sit behind a 32-bit AXI4-Lite subordinate,
and one level interrupt reports completion and errors.

```
 s_axil --> sk_regs --job--> sk_seq ==== commands / status / faults ==== every unit
              | irq           |
 m_axi <--> sk_dma --> act banks --> sk_xform (B^T d B) --> V banks --> sk_cluster --> acc banks --> sk_out --> staging --> sk_dma
                   --> weight store --> sk_xform (2G g 2G^T) ---------------^  (16 arrays x 8x9 PEs)
                   --> sk_sparse_dec --> 16 weight banks and block lists ---^  (sparse build)
```

## Features

- Dense 3x3 layers, pad 0 or 1, bit-exact against direct convolution, with
  per-channel bias, int32 multiplier, shift with half-up rounding, ReLU and
  int8 saturation.
- 1x1 layers on the same arrays and checks, one output pixel of a 4x4 tile
  per array, with the same post-processing.
- Any H and W from 3 to 4,096 (1 with pad 1 and for 1x1 layers), C from 1 to
  2,048, K from 1 to 4,096, byte-granular NHWC addresses and strides. Above
  C = 512 the weight rows of each pass stream through the weight store.
- Sparse build (`rtl/sk_sparse.f`): weights pruned in the Winograd domain,
  stored as 8x8 blocks of 12-bit transformed weights with an occupancy bitmap
  and a guest bitmap per (kb, cb) (`doc/interface.rst`, section 5.4). A
  decoder reads each table beat once, keeps the tables on chip with SECDED
  and writes two blocks at a time into 16 per-array weight banks and block
  lists. Every array walks its own list and skips zero blocks, all arrays
  start the next pass together from list heads read ahead, and a block of
  position p can run on array p + 1 (guest) so that software can balance
  the arrays. A block-list double error is repaired from the kept tables,
  and a weight bank double error in one block reads only that block again.
  Every chunk command carries a tag that returns with its done, so a
  dropped command is found at the next done.
  The home and guest V of an array share one RAM word. 1x1 layers take
  dense int8 weights in this build and run with C up to 512 (known issue
  sparse_conv1_deep).
- Z-Morton region and sub-block order, double-buffered activation, weight, V,
  accumulator and staging halves, and a four-stage pass pipeline (V fill,
  accumulate, drain, write) with commit and retire points.
- SECDED on every scratchpad word, checksum column per array with the lane
  relation checked on every accumulator write and in the drain, per-channel V
  parity along every row, input-transform and full-width output-transform
  checks, an update count per accumulator word, and parity on the address and
  tag registers of the input transform and the accumulate path.
- Tile-pass retry: a detected fault that is not corrected reruns the
  uncommitted passes from the commit point, after an in-place refetch for a
  double error in the activation, weight or parameter RAM. A fault found in
  the drain on data still held repeats only that drain from the held
  accumulator half. The third failure of one pass stops the job with status
  FAULT and its source as suspect. A V fill or drain that loses its end
  fails its pass after a bound of 1,024 cycles, and a job that neither
  commits nor retires a pass for 131,072 cycles, not counting cycles in
  which the bus owes it an answer, stops with FAULT, as does,
  at once, a pass walk that loses its place in the layer or a DMA end that
  no command asked for. The end of
  every job returns the units' control state to idle.
- Descriptor ring with checks, status codes, error log, interrupt, and job and
  busy cycle counters. The register map is in `include/sk_regs.h`.

## Measured results

Measured results are filled in by the runs named beside them.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Dense 56x56x64 to 64, pad 1: multiplier utilization (50,176 busy cycles over job cycles, memory read and write latency 40 cycles) | at least 85% | 95.3% (52,660 cycles) | `make test` (`dense_target`), on the RTL of commit 5b52450 |
| Sparse build, 56x56x64 to 64, pad 1, 60% of all 8x8 blocks zero at random places with no per-position quota, memory latency 40 cycles: job cycles against the dense build's 52,660 on the same layer | at most 0.5 | 0.488 to 0.489 (25,721 to 25,727 cycles on three seeds); 0.52 to 0.58 with the guest bitmaps cleared, as information | `make test` (`sparse_target`), on the RTL of commit 5b52450 |
| Recovery cost, dense 56x56x64 to 64, pad 1 (98 passes of 512 array cycles, memory latency 40 cycles, no backpressure): cycles added by one transient in V fill, accumulate and drain, and by an activation double error, each in its own job against a clean job | at most two passes plus one refetch (2 x 512 + 88 = 1,112 cycles, the refetch bounded by the latency, 32 beats and 16 cycles) | 691, 257, -43 and 718 | `make test` (`retry_target`), on the RTL of commit 5b52450 |
| Recovery cost, 12x12x64 to 64, pad 1 (five passes of 512 array cycles, as above) | at most 1,112 cycles, as above | 684, 307, 5 and 412 | `make test` (`retry_stages`), on the RTL of commit 5b52450 |
| Recovery cost, sparse target layer (196 passes of 104 array cycles, no backpressure): cycles added by one transient in V fill, accumulate and drain, and by a weight bank and a block list double error | at most two passes plus one refetch (2 x 104 + 88 = 296 cycles) | 309, 181, 61, 305 and 253 (seed morel), missed for V fill and the weight bank (known issue sparse_recovery_cost.morel) | `make test` (`sparse_recovery_cost`), on the RTL of commit 5b52450 |
| Recovery cost of an activation double error, 8x8x2,048 to 64, pad 1 (whole-pixel refetch) | at most two passes plus one refetch (2 x 4,608 + 1,080 = 10,296 cycles) | 3,094 | `make test` (`act_refetch_deep`), on the RTL of commit 5b52450 |
| Fault campaign: 2,000 random single-bit flips during jobs in array registers, transform pipelines and RAM words, corrected, detected or leaving the output unchanged. Random 3x3 layers, 65% with H and W of 6 to 24 and C and K up to 24 (one chunk and one k-group per pass), and with H and W of 8 to 20, 15% with C of 65 to 96 and K up to 16 (two chunks), 10% with C up to 16 and K of 65 to 136 (two or three k-groups) and 10% with C of 65 to 80 and K of 57 to 64 (two chunks and two k-groups, H and W up to 14), and two 56x56x64 to 64 jobs | at least 99% | 100.00% (446 corrected, 1,270 detected and recovered, 284 harmless, none stopped or missed; 389 flips in layers of two chunks, 553 in layers of two or three k-groups) | `make test` (`fault_campaign`), on the RTL of commit 5b52450 |
| Coverage of the CI runs, dense and sparse build: lines and branches of the RTL | at least 90% of each | dense 96.0% of lines, 96.1% of branches; sparse 96.5% and 95.7%; cover properties never hit are listed (known issue cover_points_unhit) | `make coverage`, on the RTL of commit 5b52450 |
| Mutants killed | every row killed, or proved equivalent (at most two waived) | 31 killed, 4 proved equivalent (m02, m08, m15, m39), 1 waived (m01); m34 to m38 are killed by `sparse_random`, and row m33 is retired because its line is gone | `make mutants-ci`, on the RTL of commit 5b52450 |
| Fill rate, dense build, 16x16x64 to 64, pad 1, memory latency 40 cycles and never stalling: bytes of the read beats between the descriptor and the first write address (activations, weights and parameters), over the cycles from the first to the last of those beats | the bus rate, 32 bytes per cycle | 32.0 bytes per cycle (1,712 read beats in 1,712 cycles) | `make test` (`act_fill_rate`), on the RTL of commit 5b52450 |
| Dense 28x28x256 to 256, pad 1: multiplier utilization (200,704 busy cycles over job cycles, memory latency 40 cycles) | none, information | 95.6% (209,835 cycles) | `make test-long` (`rate_c256`), on the RTL of commit f8a0b9a, where `make test` ran it |
| Dense 14x14x512 to 512, pad 1: multiplier utilization (200,704 busy cycles, as above) | none, information | 84.9% (236,334 cycles) | `make test-long` (`rate_c512`), on the RTL of commit f8a0b9a, where `make test` ran it |
| Dense 14x14x2,048 to 64, pad 1: multiplier utilization (100,352 busy cycles, as above) | none, information | 15.5% (649,393 cycles) | `make test-long` (`rate_c2048`), on the RTL of commit f8a0b9a, where `make test` ran it |
| Fault campaign, 1x1 slice: 300 random single-bit flips during random 1x1 jobs, same classes and rules. The shares, C and K of the 3x3 draw, so one or two chunks and one to three k-groups per layer, with H and W of 3 to 40 for one chunk and one k-group, of 3 to 11 for two chunks and two k-groups, and of 3 to 20 otherwise | at least 99% | 100.00% (70 corrected, 171 detected and recovered, 59 harmless, none stopped or missed; 42 flips in layers of two chunks, 49 in layers of two or three k-groups) | `make test` (`conv1_campaign`), on the RTL of commit 5b52450 |
| Fault campaign, sparse build: 500 random single-bit flips during random sparse jobs, same classes and rules, with walkers, decoder, block lists, weight banks and guest V words. The layers of the 3x3 draw, so one or two chunks and one to three k-groups per layer, each k-group loaded through the decoder, one in eight a 1x1 layer, and every 25th job a 16x16x64 to 64 layer | at least 99% | 99.80% (131 corrected, 199 detected and recovered, 169 harmless, none stopped, 1 missed: a walker's queued list entry, known issue sparse_walker_queue_flip; 129 flips in layers of two chunks, 190 in layers of two or three k-groups) | `make test` (`sparse_campaign`), on the RTL of commit 5b52450 |
| 1x1 56x56x64 to 64: multiplier utilization (12,544 busy cycles over job cycles, memory latency 40 cycles) | none, information | 47.1% (26,622 cycles) | `make test-long` (`conv1_rate`), on RTL that no commit holds, from before commit 461bfda joined the 1x1 units, where `make test` ran it |

The sparse figure's busy cycle count equals the model's pass
work (20,384 cycles), and the rest of its 25,722 cycles (seed larkspur) is
the k-group load (2,697), the first V fill (9), gaps between passes (513),
waits for the commit of the pass two back (1,456), other waits (337) and the
last drain and write-out (327), as `sparse_target` prints them on the RTL
of commit 5b52450. These parts add to 25,723, one cycle more than the job's
count, and the difference is not traced.

A drain repeat runs under the next pass's accumulate and adds no array
cycles, so its figures only reflect the later write-out of the repeated pass,
a few tens of cycles either way. The requirements set no utilization target
for the three deeper layers. The
known-issues list gives the cause of each figure below 85%.

## Synthesis

`make synth` runs the OpenROAD flow on ASAP7 for each unit from one configuration (`syn/config.mk`) and one constraint file (`syn/constraints.sdc`), then times each netlist with `syn/sta.tcl`. `SK_SPARSE=1` selects the sparse build's file list (`make synth-sparse-sk_sparse_dec`, `make synth-sparse-sk_spad`). The clock is 2.78 ns (360 MHz), and every input and output carries an external delay of 834 ps maximum and 139 ps minimum. The whole top level is about 2.1 million cells, so each unit runs alone. Timing is taken at the slow corner before placement, with ideal clocks and high-fanout nets buffered in memory. The table gives each unit's result, with slacks rounded down to whole picoseconds, and the commit whose RTL was measured.

| Unit | Cells | Flops | Macros | Internal slack (ps) | Port slack (ps) | RTL of commit |
|---|---|---|---|---|---|---|
| sk_regs | 16,219 | 2,298 | 0 | +1,465 | +955 | 3fe9d0e |
| sk_seq | 30,486 | 3,960 | 0 | +1,255 | +563 | a95931c |
| sk_dma | 75,257 | 11,514 | 0 | +1,557 | +351 | 5636e1c |
| sk_spad | 302,031 | 30,713 | 744 | +1,110 | +1,067 | 3fe9d0e |
| sk_xform | 68,702 | 10,713 | 0 | +1,493 | +674 | 3fe9d0e |
| sk_out | 288,165 | 27,939 | 0 | +311 | +124 | 3fe9d0e |
| sk_cluster | 1,363,674 | 146,549 | 0 | +760 | +261 | 75c2fb3 |
| sk_acc_stage (part of sk_cluster) | 96,622 | 10,501 | 0 | +1,417 | +828 | 3fe9d0e |
| sk_sparse_dec (sparse build) | 60,215 | 8,996 | 7 | +1,095 | +673 | 3fe9d0e |
| sk_spad (sparse build) | 446,259 | 54,543 | 960 | +1,008 | +1,027 | 3fe9d0e |

The constraints hold no timing exception. The sequencer and DMA RTL of commits a95931c and 5636e1c is that of commit 3fe9d0e, so every row but sk_cluster is of the RTL of commit 3fe9d0e. The sk_cluster row is of a cluster without tile-pass retry, the address and tag parity, deep and 1x1 layers or the sparse build, and a run of sk_cluster takes over two hours. The sparse cluster has not been synthesized, so the timing of the whole design is not established. The DMA's port slack is set by the TIMEOUT register's compare with the stall count into the decoder's read ready, and the output unit's by the accumulator read data into the sums of its output check (u_check).

The RAM wrappers tile each array from the ASAP7 macros with the fewest padding bits (`make macros`, a Yosys elaboration count): 744 macros in the dense scratchpad and 984 in the sparse scratchpad, of which synthesis removes the 24 of the unused dense weight store. `make synth-sk_spad` counts the 744 and `make synth-sparse-sk_spad` 960, with the merged V RAM (32 words of 208 bits per half).

`make pnr` takes sk_regs and sk_seq, both under 40,000 cells, and the sparse decoder (60,215 cells) through the whole stock flow at 40% utilization and a placement density of 0.60, and `syn/pnr_check.py` then requires every net routed, no router violation, and no negative setup or hold slack at the slow and fast corners (`syn/signoff.tcl`). The results on the RTL of commit 3fe9d0e are given below. sk_regs and sk_seq pass. The sparse decoder's run on the same commit was ended by the kernel for lack of memory in detailed routing, at 12.5 GB, while the sk_seq layout and a CI run shared the machine, and a second run from its saved global route did not finish in the time given to it, so the sparse decoder has not been laid out. The reduced sizes for larger units are not set up.

| Unit | Core cells | Unrouted nets | Router violations | Setup slack, slow / fast (ps) | Hold slack, slow / fast (ps) | Result |
|---|---|---|---|---|---|---|
| sk_regs | 43,933 | 0 | 0 | +914.5 / +1,482.2 | +38.3 / +46.5 | pass |
| sk_seq | 77,784 | 0 | 0 | +571.3 / +1,348.0 | +62.1 / +29.6 | pass |

`make xprop` starts from X in Icarus, holds every input idle and requires every control output to be known in each of the 64 cycles after reset. `make xprop-regs` runs on the routed ASAP7 netlist of sk_regs from `make pnr-sk_regs`, and `make xprop-top-dense` and `make xprop-top-sparse` on the RTL of the dense and the sparse top, whose netlists are too large for Icarus. All three passed on the RTL of commit 3fe9d0e, each with 64 checks passed and none failed. `make netlist-sim` runs one top-level test on a Yosys netlist of the dense top in word-level cells, because the ASAP7 netlist of the top is too large to simulate here. It has not been run to the end.

## Known issues

Every known issue, missing feature and missed target is listed, with its
reason, in `dv/known_issues.txt`.

## Running

Verilator 5.052, slang, Yosys with read_slang, eqy and SymbiYosys, Verible
and Python 3.11 with NumPy, onnx 1.24.0, onnxruntime 1.32.0 and pytest are needed. `.ci/run`
installs the Python packages, checks the tools and runs the test command:

    make lint elab test coverage formal mutants-ci

A clean-clone run of `.ci/run` of commit 5cd19d0 with an empty HOME took
22 min 5 s on an 8-core machine, within the half hour that CI aims at. A
clean-clone run of commit 5636e1c (the same RTL and tests) limited to two
cores took 70 min 16 s. A clean-clone run of commit 5b52450 (the same RTL)
took 53 min 1 s on the same 8 cores, which it shared with two layout runs and
a synthesis run. A clean-clone run of commit 69bcfb1 (the same RTL) limited to two
cores took 60 min 34 s, while other simulations used the remaining six. A clean-clone run of commit 80cd90a (the same RTL) took 25 min 54 s on
the 8 cores.
`.ci/run` and `make mutants` use ccache when it is installed. `.ci/run` keeps
its cache in `build/ccache`, which a clean clone starts empty.

`make formal` also needs SymbiYosys with yices, bitwuzla and yosys-abc.

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the dense and the sparse build |
| `elab` | Yosys on both builds: no latch, combinational loop, undriven or multiply driven net |
| `test` | Reference model against onnxruntime, unit tests, top-level tests of the dense build (`test-top-dense`) and of the sparse build (`test-top-sparse`) (`JOBS` runs in parallel, all cores by default). The top-level testbenches are built with line and user coverage (`COV=0` leaves it out) |
| `test-long` | The information-only layer figures (`rate_c256`, `rate_c512`, `rate_c2048`, `conv1_rate`) and the further seeds of the random tests (outside CI, not run as a whole). `sparse_space_long` belongs to no make target and runs only by hand through `dv/run_tests.py` |
| `coverage` | The line, branch and cover-point figures per build of the CI runs of `make test`, against 90% of lines and branches; a run that fails as a listed known issue and leaves no coverage file is named and left out |
| `mutants-ci` | Every row of `dv/mutants/mutants.tsv` against its test, with the tally; the top-level rows of each build share one testbench build and select their fault at run time (`doc/test_plan.rst`, section 2.4) |
| `mutants` | The same rows, each built on its own copy of the RTL with only its line changed (outside CI, as the cross-check of the shared build) |
| `mutants-check` | Fails when a row's line is no longer in its unit's RTL |
| `formal` | SymbiYosys on the sequencer at small sizes (`doc/test_plan.rst`, section 2.6), two runs at a time: pipeline and once proved by k-induction, third proved, reach_third reached, walk bounded at depth 22 and walk_end reached. A failed, undecided or timed-out task (600 s each) fails the target. 159 s of wall time on commit 8e42404, on a shared machine with a load average near 23 |
| `formal-extra` | The bounded order, fields and retry runs, and the stop-time and unbounded walk tasks, which are not decided (outside CI) |
| `synth` | ASAP7 synthesis and slow-corner timing per unit (outside CI) |
| `pnr` | Stock OpenROAD layout of sk_regs, sk_seq and the sparse decoder, and the sign-off check (outside CI) |
| `xprop`, `netlist-sim`, `macros` | Reset from X in Icarus, a top-level test on a word-level netlist, and the macro count of the RAM wrappers (outside CI) |

The top-level testbench simulated about 10,000 clock cycles per second on one
core on the RTL of commit 30080d5 (`rate_c2048`, which `make test` ran at
that commit, about 650,000 cycles in about a minute), so `make test` runs its top-level tests side by
side. A top-level testbench build takes a few minutes, because its C++ is
compiled file by file (`doc/test_plan.rst`, section 4).

## Documents

- `doc/interface.rst`: ports, registers, descriptor, DRAM formats, arithmetic.
- `doc/units.rst`: the units, the pass pipeline and every interface between
  units.
- `doc/design_review.rst`: design review findings and their covering tests.
- `doc/test_plan.rst`: the tests and what each covers.

The Winograd formulation, the Z-Morton order and the block-sparse weight format
follow "Sparse Winograd Convolutional Neural Networks on Small-Scale Systolic
Arrays" (sections 2.2 and 3).
