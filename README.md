# Klatovy-LDPC

Klatovy-LDPC is a non-binary LDPC codec for quasi-cyclic codes over GF(64),
written in SystemVerilog. It decodes with a layered Extended Min-Sum decoder
(16 check-node processors, up to 30 iterations), encodes systematically with
rate matching, keeps 32 HARQ soft-combining slots, and moves descriptors and
data over a 128-bit AXI4 manager. It also counts, per code, how many decodes
converged after each iteration count and how many failed. Software programs it
over AXI4-Lite.

```
            AXI4-Lite                                   AXI4 manager (128 bit)
                |                                               |
  kl_hist - kl_regs ---- code table, ring regs, irq         kl_dma
      |         |                                      /   |    |     \
      +---- kl_jobq ------ descriptors, completions --+    |    |      |
                |  dispatch                                |    |      |
        +-------+--------------------+                     |    |      |
        |                            |                     |    |      |
   kl_ratematch (RX: LLR fetch, de-rate-match, combine) ---+    |      |
   kl_ratematch (TX: rate match)  <-- codeword -- kl_enc -------+      |
        | combined LLRs                                                |
      kl_layer  (frame memories, scheduler, writeback, syndrome) --> kl_unload
        | 16 lanes                     ^ 16 lanes
   kl_intrinsic -> kl_vnu -> kl_perm (x h) -> kl_cnp -> kl_perm (/ h) -+
```

## Release

This is release 1.0 of Klatovy-LDPC with the first item of the requirements'
later work, the on-chip histograms of iterations and failures (register ID
minor version 1). It has every feature of release 1.0 and the histograms, and
no known data corruption or hang. The whole top meets 450 MHz at the slow
corner in synthesis, and every unit, the histogram unit included, is laid out
alone and meets every layout target. The open points are listed under Known
issues.

## Features

Each feature is shown by the tests named beside it. Unit tests are in
`dv/unit/<unit>`, top-level tests in `dv/top` (cocotb test names).

| Feature | Shown by |
|---|---|
| Code table of 16 entries (Z of 16, 32, 48 or 64, base matrices up to 12 by 24, N up to 384 symbols, row weights 3 to 12, rates 1/3 to 5/6), checked on commit with a reason for every refusal | kl_regs `commit_every_code`, top `RegisterTest`, `QueueCornerTest` |
| Decoding of 6-bit bit LLRs from a descriptor to a completion record, bit-exact with the model | top `DecodeSweepTest`, `AcceptanceTest` (200 frames) |
| De-rate-matching with puncturing, shortening and repetition | kl_ratematch tests, top `PunctureShortenTest`, `DecodeCornerTest` |
| Saturating HARQ combining into 32 slots of 2,304 LLRs, serialized per slot | kl_ratematch tests, top `HarqTest`, `RaceCornerTest` |
| Layered EMS with n_m = 16, bubble-check ECNs, two frames interleaved layer by layer, early stop on a zero syndrome, 1 to 30 iterations | kl_ecn, kl_cnp and kl_decoder testbenches, top `DecodeCornerTest`, `RowWeightTest` |
| Systematic encoding with rate matching, codewords checked with galois | kl_enc tests, top `EncodeTest` |
| Four strict-priority submission rings, one completion ring, abort by tag, flush by ring, interrupt coalescing | kl_jobq and kl_regs tests, top `QueueCornerTest`, `AbortTest`, `AbortPhaseTest`, `AbortEarlyDecodingTest`, `FlushTest`, `CompletionRingTest` |
| AXI4 manager with unaligned starts and lengths, 4 KB splits and per-job error reporting | kl_dma tests, top `ReadErrorTest`, `DescriptorErrorTest`, `BadDescriptorTest`, `CompletionOrderTest` |
| Reset in mid-traffic and an access in the first cycle after it | top `ResetTest`, kl_sync_reset test |
| ASAP7 macro RAMs behind the RAM wrappers | kl_ram_sp and kl_ram_1r1w tests, kl_decoder and top tests with `KL_ASAP7_MACROS` |
| Races at the ports (abort against a completion record, RING_HEAD during a descriptor read, W1C against a hardware set, a full completion ring, a descriptor read error inside a flushed range) and randomized mixed traffic checked against the model | top `AbortRaceTest`, `RingHeadRaceTest`, `IrqClearRaceTest`, `CompletionFullTest`, `QuiesceResetTest`, `FlushThenDescErrorTest`, `DescErrorThenFlushTest`, `MixedTrafficTest`, `MixedTrafficLongTest` |
| Register accesses served in the order they were accepted, also while the manager holds R or B | kl_regs `random_access_order`, `write_behind_stalled_read`, `read_behind_stalled_write` |
| Reset from any random start state, on both simulators | top `RandomStartTest` (seeds 2 to 5), `HistResetTest` |
| Histograms of decode outcomes per code (bins 1 to 30 for OK by iteration count, bin 31 for DECODE_FAIL), ENABLE, a filter on first transmissions or combined decodes, HIST_CLEAR, read-and-clear, saturating 32-bit counters, zero after reset | kl_hist unit tests and proof `kl_hist_count`, top `HistRegisterTest`, `HistTrafficTest`, `HistControlTest`, `HistClearRaceTest`, `HistReadClearTest`, `HistResetTest`, `HistBackToBackTest`, `HistEventQueueTest`, `HistReadErrorTest` |

The design is described in `doc/design.rst`, the ports, registers and memory
formats in `doc/interface.rst`, the review findings in
`doc/design_review.rst`, and the top-level test plan with its cover points in
`doc/test_plan.rst`. Software includes `sw/klatovy_ldpc_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | RTL, one module per file, and the `.f` file lists (`rtl/klatovy_ldpc.f` is the shipped build) |
| dv/model/ | bit-exact NumPy model (`klmodel`), floating-point FFT-domain sum-product reference, accuracy study |
| dv/unit/, dv/top/ | cocotb testbenches of the units and of the top level |
| dv/gate/ | gate-level runs of the synthesized top |
| dv/mutants/ | the mutation table (deliberate test bugs, applied to copies) and its runner |
| dv/tests/cases/ | test inputs written by the project (codes and their generator) |
| formal/ | proofs and their property modules |
| doc/ | specification and design documents (reStructuredText) |
| syn/ | constraints and layout settings |
| sw/ | register header |
| tools/ | everything specific to the team's synthesis, layout, simulation and equivalence tools (see `tools/README.rst`) |

## Building and testing

The test command is

```
make ci
```

which runs `make lint`, `make test`, `make elab`, `make coverage`,
`make formal` and `make mutants`. `.ci/run` installs what they need and calls
it. Job counts follow `nproc` (`PYTEST_JOBS`, `FORMAL_PARALLEL` and
`MUTANTS_PARALLEL` set them), and `BUILD` names the build folder.

Under `make ci` each test runs once. `dv/ci_targets.txt` gives each test, file
or folder to `make test` (the simulator) or to `make coverage` (Verilator), and
a test that is not listed runs in both. The unit testbenches, the model tests
and the top level with macro models go to `make test`, because a Verilator
model of a unit costs more to build than the unit's whole run on the simulator.
The top level with flops goes to `make coverage`, where one Verilator model
serves every test, along with the few unit runs that the line and branch report
needs beside it. A developer's `make test` and `make coverage` still run every
test, and `CI_SPLIT=1` gives them the split of `make ci`. Note that a test that
moves to `make test` leaves the coverage report, so a change to the list is
checked with `make coverage CI_SPLIT=1`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build, with flops and with macro models |
| `make test` | model tests, every unit testbench and the shorter top-level tests on the simulator (under `make ci` only those that `dv/ci_targets.txt` gives it), from a random start state with assertions on |
| `make elab` | elaboration of the whole design with no latch, loop, undriven or multiply driven net |
| `make coverage` | the same tests on Verilator (under `make ci` only those of `dv/ci_targets.txt`), one merged line and branch report of `rtl/` that fails below 90 %, then the top-level cover points from the runs of both targets, which fail if one is not hit |
| `make formal` | every proof in `formal/` (`formal/README.rst`) |
| `make mutants` | all 34 rows of `dv/mutants/mutants.csv` |
| `make test-slow` | the 200-frame acceptance run, the throughput run and the longer top-level tests |
| `make synth`, `make synth-<unit>` | synthesis of the whole top or of one unit at the slow corner |
| `make pnr PNR_UNIT=<unit>`, `make pnr-equiv`, `make pnr-report` | layout of one unit, equivalence of its routed netlist, and the table of every laid-out unit (`syn/README.rst`) |
| `make gate-sim`, `make gate-reset` | the synthesized top in the simulator: one decode, and reset from X |
| `make accuracy` | the accuracy and HARQ studies on the model |

The CPU time of each target under `make ci` (`CI_SPLIT=1`), user and system
time of the whole process tree, was measured on this machine with 3 parallel
jobs (`PYTEST_JOBS=3`, `FORMAL_PARALLEL=3`) and a fresh build folder, while
other work loaded the machine. `make mutants` was not measured with them.

| Make target | CPU time | What it ran |
|---|---|---|
| `make lint` | 1.0 min | four lint runs |
| `make test` | 14.1 min | 214 tests on the simulator |
| `make elab` | under 0.1 min | one elaboration |
| `make coverage` | 22.3 min | 41 tests on Verilator, including the build of their 5 models (the top level's takes about 5 min) |
| `make formal` | 13.7 min | 23 proofs |
| `.ci/run` package install | 0.2 min | pip, with an empty cache |

The tools that run each step and their versions are listed in
`tools/README.rst`.

## Measured results

Each figure was measured by the make target named beside it, on the RTL of
this release unless the row says otherwise. The targets are the requirements'
figures.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Decoder core, n192_r12 at 6 iterations, two frames in flight | 3,600 cycles per frame | 2,352 cycles per frame | `make test` (kl_decoder rate testbench) |
| Decoder core, n384_r56 (Z = 16, row weight 12) at 6 iterations | none given | 5,728 cycles per frame (CNP input floor 4,608) | `make test` (kl_decoder rate testbench) |
| CNP input rate for rows of weight 12 | one row every 192 cycles | one every 192 cycles | `make test` (kl_cnp `test_kl_cnp_weight12_every_192`) |
| Top level, n192_r12 at 6 iterations, back-to-back stream, 200-cycle memory read latency, load and unload overlapped | 3,600 cycles per frame | 2,266 cycles per frame (about 114 Mb/s at 450 MHz) | `make test-slow` (top-level `ThroughputTest`) |
| Acceptance, 200 frames across the four test codes and four Eb/N0 points each | output bits, iteration counts and syndrome weights equal to the model's | all 200 equal; the 300-descriptor mixed traffic run also equal, 301 of 301 jobs, and the long histogram traffic run 123 of 123 jobs with every bin equal (all 17 slow tests pass on this RTL) | `make test-slow` (top-level `AcceptanceTest`, `MixedTrafficLongTest`) |
| Fixed-point model against the float FFT-domain sum-product, n192_r12, FER 1e-2, 2,000 frames a point, 30 iterations | within 0.25 dB | 0.148 dB (1.898 against 1.750 dB, offset 3), from an earlier run on the same model | `make accuracy` |
| HARQ, n192_r12, 300 model frames at 1.5 dB per version | combined at least as good as either version | 300 combined, 209 and 215 alone, from an earlier run on the same model | `make accuracy` |
| Line and branch coverage of `rtl/`, every test that `make ci` runs, merged | 90 % each | 96.2 % of lines, 95.9 % of branches, no exclusions (under `make ci`, where the unit testbenches run on the simulator only) | `make coverage` in `make ci` |
| Top-level cover points of `doc/test_plan.rst` | every point hit | 59 of 59 (38 of release 1.0, 21 of the histograms) | `make coverage` in `make ci` |
| Proofs (formal/README.rst) | every job decided | 23 of 23 pass: 10 unbounded, 13 bounded at 8 to 808 cycles (two of them cover checks) | `make formal` |
| Mutants, 34 deliberate one-line test bugs | every row killed or proved equivalent, at most two waived | 27 killed, 7 proved equivalent with eqy from reset, none waived; 3.0 CPU minutes in `.ci/run` | `make mutants` (proofs by `python3 dv/mutants/equiv.py MNN`) |
| Whole top, worst setup slack at the slow corner, ideal clock | 0 ps or more | +42.2 ps in kl_dma's write manager (1,114,300 cells, 255,242 registers, 483 macros, 224,957 um²), no endpoint below zero, and +10 ps by the estimate of the layout | `make synth` |
| Units alone, worst setup slack at the slow corner, ideal clock | 0 ps or more | all 21 units met, the least margin kl_layer_back +32.2, kl_dma +36.0, kl_layer_jobs +64.4 and kl_layer_front +79.4 ps, the rest +164.3 ps or more (kl_hist +623.7 ps) | `make synth-<unit>` (run by `make pnr`) |
| Units laid out (syn/README.rst): every unit of the top, kl_cnp, kl_vnu and kl_layer as their sub-units | every net routed, no DRC violation, no negative setup or hold slack at WC and BC, minimum and maximum delays on every port | 21 units, kl_hist included: every net routed, no DRC violation, delays on every port and no negative slack in all, with input delays against a virtual clock that has each unit's clock tree latency; the least margins +291.2 ps setup at WC (kl_layer_jobs) and +4.2 ps hold at BC (kl_dma), kl_layer_mem +382.7 and +27.9 ps, kl_hist +793.7 and +12.5 ps; 17,436 hold buffers in all (125 in kl_hist), against 401,647 in the other 20 with input delays against the ideal clock | `make pnr PNR_UNIT=<unit>`, `make pnr-report` |
| Routed netlists against their RTL | equivalent | all 21 equivalent | `make pnr-equiv PNR_UNIT=<unit>`, `make pnr-report` |
| Synthesized top in the simulator: one n192_r12 decode, and reset from X | decode equal to the model, every control output known after reset | both pass on the netlist of this RTL (the decode in 13.5 minutes, 11 control outputs known for 48 cycles after reset) | `make gate-sim`, `make gate-reset` |
| `.ci/run` on a clean clone with an empty HOME | about an hour on 2 cores, under about 100 CPU minutes | exit 0 in 822 s on this 8-core machine with nothing else running, 53.9 minutes of CPU time (user and system of every child), so about half an hour on 2 cores by estimate (not run on 2 cores) | `.ci/run` |

## Known issues

- The whole top's synthesis margin is small and has moved by over 100 ps
  between runs of nearly the same RTL, so a change anywhere can bring a miss
  back (syn/README.rst). The layout constraints now time input ports against
  a virtual clock with each unit's clock tree latency, and synthesis of a unit
  alone builds a different netlist under them (kl_jobq alone went from +164.3
  to +14.7 ps).
- Output ports are still timed against the ideal clock in the unit layouts,
  because one latency value serves both corners and the fast corner's tree is
  shorter. This keeps the output setup check stricter than in the chip, but
  the output hold check is looser than it would be against registers on the
  same tree. The input latency is the slow corner's, so input hold at the
  fast corner is also checked with more latency than the chip would have
  (syn/README.rst).
- Proofs are bounded for kl_jobq (8, 11 and 15 cycles, one whole decode job at
  the smallest size, with the descriptor fetch cut off, so the FLUSH timing and
  the held flush range after a read error are checked in the simulator only),
  the kl_dma streams at full size (10 cycles), the kl_unload streams and one
  soft-buffer job. The order of two requests of each of two DMA clients is
  proved on a reduced build only (17 cycles for reads, 16 and 19 for writes),
  with a memory that answers within a cycle and write clients that offer data
  and take responses at once, and wr_w_stable is proved to 10 cycles only. The
  CNP scheduler's output proof holds by induction for rows of weight 3 to 12
  at the proof build's lead of 2 cycles, and the leads of 32 and 33 are checked
  in the simulator. Its input and ECN-unit checks are bounded at 55 cycles with
  rows of weight 3. The histogram proof holds by induction on a build of two
  codes and 3-bit counters, and the full build is checked in the simulator
  (formal/README.rst).
- M15's equivalence proof compares the rate matcher's fetched status only
  while its valid is high, which is how the soft buffer reads it.
- Histogram events wait while a clear pass runs (256 cycles after a clear of
  every code, up to 512 while window reads come every other cycle), and
  completion records wait behind a full event queue meanwhile. The
  specification allows this and gives no upper bound on how long HIST_BUSY
  stays set, so the tests check it only from below.
- The 13 `*_verilator` tests of the unit testbenches run in no make target
  (every target leaves out that marker). The same testbenches run on Verilator
  inside `make coverage`.
- The coverage report counts only the files that some Verilator run compiles.
  All 58 files of `rtl/` are in it today, but a file reached only by tests on
  the simulator would drop out without a warning. `dv/top/cover_report.py`
  also counts stale cover files in a developer's build folder.
- Verilator 5.052 computes `128'(word >> n)` wrongly when `word` is a packed
  two-dimensional array. kl_ratematch_rx uses a flat vector to avoid it.
