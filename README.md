# Klatovy-LDPC

Klatovy-LDPC is a non-binary LDPC codec for quasi-cyclic codes over GF(64),
written in SystemVerilog. It decodes with a layered Extended Min-Sum decoder
(16 check-node processors, up to 30 iterations), encodes systematically with
rate matching, keeps 32 HARQ soft-combining slots, and moves descriptors and
data over a 128-bit AXI4 manager. It also counts, per code, how many decodes
converged after each iteration count and how many failed. Its codes may mix
information columns of weight 2 and 3, and each code chooses its check node:
EMS for rows of weight 3 to 12, or trellis-EMS (T-EMS) for rows of weight 3 to
24. Besides bit LLRs, it decodes from the 64 costs of each received symbol
that a 64-QAM demapper gives. Software programs it over AXI4-Lite.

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

This is release 1.0 of Klatovy-LDPC with the first four items of the
requirements' later work: the on-chip histograms of iterations and failures,
codes with column weight 3, the trellis-EMS check node for rows of weight up
to 24, and decoding from the symbol costs of a 64-QAM demapper (descriptor
OP 2, register ID minor version 4). Every code of the earlier releases, and
every bit-LLR job, decodes and encodes as before, to the bit and at the same
cycle counts. Symbol-cost decoding is in the RTL, wired into the top and
tested there against the model, including 100 acceptance frames over four
codes. Its accuracy misses the requirements' 0.25 dB figure against the
float reference by 0.13 dB. The whole top meets 450 MHz at the slow corner in
synthesis, by a small margin. Every unit is laid out with constraints whose
port budgets add up to the period and whose reset is timed, and all but
kl_layer_mem meet every layout target. These and the other open points are
listed under Known issues.

## Features

Each feature is shown by the tests named beside it. Unit tests are in
`dv/unit/<unit>`, top-level tests in `dv/top` (cocotb test names).

| Feature | Shown by |
|---|---|
| Code table of 16 entries (Z of 16, 32, 48 or 64, base matrices up to 12 by 24, N up to 384 symbols, row weights 3 to 12 for EMS and 3 to 24 for T-EMS, rates 1/3 to 5/6), checked on commit with a reason for every refusal; a valid or BUSY code is locked against register writes and COMMIT | kl_regs `commit_every_code`, `commit_refused_and_invalidate`, top `RegisterTest`, `QueueCornerTest`, `CodeTableLockTest` |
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
| Codes whose information columns have weight 2 or 3, mixed in one code, up to 72 base entries (CODE_COUNT, entries 48 to 71 at 0x300), with a refusal reason for each bad column; decoded with three message halves and encoded bit-exactly with the model | kl_regs `weight3_commit_and_links`, `weight3_refusals`, `weight3_entry_windows`, kl_vnu weight-3 tests, kl_decoder `test_kl_decoder_w3.py` (in `make test-slow`), kl_enc `mixed_codes_random_stalls`, proofs `kl_layer_sched`, `kl_layer_sched_w3`, top `Weight3DecodeSweepTest`, `Weight3EncodeTest`, `Weight3InterleaveTest`, `Weight3SyndromeGuardTest`, `Weight3HarqAbortTest`, `Weight3RegisterTest`, `Weight3CodeRewriteTest`, `Weight3InvalidateDuringLoadTest`, `Weight3AcceptanceTest` (100 frames) |
| Decoding from symbol costs (OP 2): 64 cost bytes per received symbol at any alignment, E of 1 to 1,536 symbols, RVs whose k0 is a multiple of 6 (CODE_ALIGN), wrap with saturating repeats, unsent and punctured symbols at zero cost, three intrinsic contexts that each hold bit LLRs or symbol costs, no HARQ slot, 17-bit DMA request lengths | model `test_costs.py`, `test_qam.py` (against a straightforward loop and galois), kl_regs `commit_rv_alignment`, `aligned_status_and_id`, kl_jobq `cost_descriptor_checks`, `cost_job_ignores_slot`, `cost_traffic`, `cost_abort_in_each_state`, kl_dma `long_reads`, kl_ratematch `test_kl_ratematch_cost.py`, kl_intrinsic `cost_pass_through`, kl_decoder `test_kl_decoder_costs.py` (`cost_load_corners`, `cost_code_kinds`, `bits_and_costs_interleaved`), top `QamDecodeTest`, `QamErrorTest`, and in `make test-slow` `QamDecodeSweepTest`, `QamLongJobTest`, `QamInterleaveTest`, `QamEncodeTest`, `QamAcceptanceTest` (100 frames in 7 shards), `QamThroughputTest` |
| Trellis-EMS check node chosen per code (CODE_CNP.KIND), for rows of weight 3 to 24, with three minima per deviation and the extra column's Q and R, one T-EMS engine beside the EMS processor in each of the 16 CNP lanes, both kinds sharing the CNP's ports and interleaving in the two decoder slots; an optional offset per code (CODE_CNP.OFFSET) in place of CNP_OFFSET; refusal CHECK_NODE for an EMS code with a row above 12 | model `test_tems.py` (against a brute-force reference), kl_cnp `test_kl_cnp_tems.py` (every weight 3 to 24, back to back, the review's flat-input case, EMS and T-EMS mixed, reset), kl_decoder `test_kl_decoder_tems.py` (its `tems_beside_ems` case also with the scheduler's hazard checks bound in), kl_regs `code_cnp_register`, `code_cnp_lock`, `check_node_refusals`, kl_jobq `per_code_offset`, kl_enc `tems_case_codes`, kl_cnp `tied_pair_paths` (equal-cost pairs, so the tie rule decides each path), proofs `kl_tems_min`, `kl_tems_sched`, `kl_tems_cnp_rsv`, `kl_tems_cnp_out`, `kl_cnp_mix_out` and `kl_cnp_mix_sets` (EMS and T-EMS rows mixed), `kl_layer_sched_tems`, top `TemsRegisterTest`, `TemsDecodeSweepTest`, `TemsInterleaveTest`, `TemsOffsetTest`, and in `make test-slow` `TemsResetTest`, `TemsEncodeTest`, `TemsHarqAbortTest`, `TemsAcceptanceTest` (100 frames in 11 shards), `TemsThroughputTest` (four streams) |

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
`MUTANTS_PARALLEL` set them), and `BUILD` names the build folder, which make
passes to the tests in `KL_BUILD_DIR`.

Under `make ci` each test runs once. `dv/ci_targets.txt` gives each test, file
or folder to `make test` (the simulator) or to `make coverage` (Verilator), and
a test that is not listed runs in both. Its comments give the rules of the
split. The unit testbenches, the model tests and all but five top-level tests
go to `make test`. The top level runs in the simulator's compiled mode, which
took 0.2 to 0.95 of the interpreted run's CPU time per test with the same
simulated times and cover points, and the three decoder testbench runs of
`make ci` do the same (tools/README.rst). Verilator took three to five times
the simulator's CPU time for a top-level test, so `make coverage` builds one
Verilator model of the top for the five top-level tests that keep the line and
branch report above its minimum (two random start seeds, HistRegisterTest,
Weight3EncodeTest and TemsDecodeSweepTest), along with four unit runs. Sixteen
longer tests moved to `make test-slow`, because other runs of `make ci` hit
their cover points: DecodeSweepTest and the macro-model DecodeSweepTest and
HarqTest, RaceCornerTest, AbortRaceTest, RingHeadRaceTest, QuiesceResetTest,
CompletionFullTest, HarqCodeChangeTest, FlushThenDescErrorTest,
MixedTrafficTest, Weight3DecodeSweepTest, Weight3HarqAbortTest and
TemsResetTest of the top level, and the kl_decoder T-EMS run and the kl_cnp
property run at a lead of 32 cycles. A developer's `make test` and `make
coverage` still run every test but the slow ones, and `CI_SPLIT=1` gives them
the split of `make ci`. Note that a test that moves to `make test` leaves the
coverage report, so a change to the list is checked with `make test
CI_SPLIT=1` and then `make coverage CI_SPLIT=1`. Under the split the cover
point report reads the top-level runs of both, counted from the start of
`make test`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build, with flops and with macro models |
| `make test` | model tests, every unit testbench and the shorter top-level tests on the simulator (under `make ci` only those that `dv/ci_targets.txt` gives it), from a random start state with assertions on |
| `make elab` | elaboration of the whole design with no latch, loop, undriven or multiply driven net |
| `make coverage` | the same tests on Verilator (under `make ci` only those of `dv/ci_targets.txt`), one merged line and branch report of `rtl/` that fails below 90 %, then the top-level cover points of the runs since the target started (under `make ci`, since `make test` started), which fail if a point is not hit or a run left no readable cover file |
| `make formal` | every proof in `formal/` (`formal/README.rst`) |
| `make mutants` | all 47 rows of `dv/mutants/mutants.csv` |
| `make test-slow` | the 200-frame acceptance run, the 100-frame weight-3, T-EMS and symbol-cost acceptance runs in shards that run side by side, the throughput runs, the sixteen tests named above, the T-EMS encode and HARQ tests, the symbol-cost sweep, long-job, interleave and encode tests, the longer top-level tests, the decoder testbench's weight-3 runs, rate figures and full run with the scheduler's proof checks, and the unit testbench runs forced onto Verilator (`*_verilator`) |
| `make synth`, `make synth-<unit>` | synthesis of the whole top or of one unit at the slow corner |
| `make pnr PNR_UNIT=<unit>`, `make pnr-equiv`, `make pnr-report` | layout of one unit, equivalence of its routed netlist, and the table of every laid-out unit (`syn/README.rst`) |
| `make gate-sim`, `make gate-sim-rtl`, `make gate-reset` | the synthesized top in the simulator: one decode each of a release-1.0 code, a weight-3 code, a T-EMS code and the release-1.0 code from symbol costs (`KL_GATE_CODES`, `GATE_JOBS` of them side by side), recorded on the RTL by the top-level test and replayed on the netlist (or on the RTL) by a plain testbench, with the writes checked against the model, and reset from X |
| `make accuracy` | the accuracy and HARQ studies on the model |

The CPU time of `.ci/run`, user and system time of every child, was measured
in one run on a clean clone with an empty HOME, limited to two cores of this
machine (`taskset -c 0,1`, so `nproc` gave 2), while layouts, synthesis and
simulations ran on the other six. The formal and mutants rows are the figures
those targets print, and the test and coverage rows are bounded by their wall
time on the two cores.

| Make target | CPU time, 2 cores | Wall time, 2 cores | What it ran |
|---|---|---|---|
| `make lint`, `make elab` and the package install | not measured alone | a few minutes | four lint runs, one elaboration, pip with an empty cache |
| `make test` | 59.4 min at most | 29 min 43 s | 514 tests on the simulator, the top level in its compiled mode |
| `make coverage` | 26.6 min at most for the tests, with the Verilator build of the top, and the report | 13 min 17 s for the tests | 29 tests on Verilator, the report and the cover points |
| `make formal` | 67.5 min (4,052 process seconds) | not measured alone | 35 proofs |
| `make mutants` | 8.6 min, 3.1 of it on the clean RTL | not measured alone | 47 rows |
| `.ci/run` in all | 163.9 min (9,678 s user, 159 s system) | 85 min 41 s, exit 0 | the rows above |

This is over the aim of about 100 CPU minutes (Known issues).

The tools that run each step and their versions are listed in
`tools/README.rst`.

## Measured results

Each figure was measured by the make target named beside it. Rows whose
result starts with "This RTL:" were measured on the final RTL of this
release. Rows that start with "Symbol costs:" were measured on its RTL before
the last changes (the job queue's slot invalidate and code use, the soft
buffer's address clamp, the pricing lanes' registered sums and the layer
memory's read selects). These were made to keep every output and cycle of
the decoder as it was, and the acceptance runs and the gate-level decodes
(same cycle counts as before) agree, but the throughput runs were not
repeated. The other rows were measured on the trellis-EMS
release's RTL and were not measured again. The targets are the requirements'
figures, carried over to symbol costs by the plan.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Decoder core, n192_r12 at 6 iterations, two frames in flight | 3,600 cycles per frame | 2,352 cycles per frame | `make test-slow` (kl_decoder rate testbench) |
| Decoder core, n384_r56 (Z = 16, row weight 12) at 6 iterations | none given | 5,729 cycles per frame (CNP input floor 4,608) | `make test-slow` (kl_decoder rate testbench) |
| Decoder core, w3_n192_r12 (Z = 32, weight-3 information columns, row weight 5) at 6 iterations | none given | 2,925 cycles per frame (CNP input floor 2,880) | `make test-slow` (kl_decoder rate testbench) |
| Decoder core, w3_c1 (Z = 16, nb = 24, mb = 6, row weight 11, 66 entries) at 6 iterations | none given | 7,792 cycles per frame (CNP input floor 6,336) | `make test-slow` (kl_decoder rate testbench) |
| Decoder core, T-EMS codes at 6 iterations, two frames in flight: t_n384_r56_w3 (Z = 16, rows of 17, 1,088 edges), t_n384_rw22 (rows of 22, 22, 12, 12), t_n192_r12 (n192_r12 committed as T-EMS), and n192_r12 (EMS) alternating with t_n384_r56_w3 | none given | 8,136, 8,246, 3,036 and 7,217 cycles per frame (CNP input floors 6,528, 6,528, 2,304 and 4,416) | `make test-slow` (kl_decoder `test_kl_decoder_rate_tems`) |
| T-EMS row period and output time | one row every 16 dc cycles for dc = 12 to 24 | one every 16 dc cycles for every dc from 5 to 24, every 68 cycles for dc = 3 and 4, first output 16 dc + 91 cycles after the row's first input | `make test` (kl_cnp `test_kl_cnp_tems`, `back_to_back`) |
| CNP input rate for rows of weight 12 | one row every 192 cycles | one every 192 cycles | `make test` (kl_cnp `test_kl_cnp_weight12_every_192`) |
| Top level, n192_r12 at 6 iterations, back-to-back stream, 200-cycle memory read latency, load and unload overlapped | 3,600 cycles per frame | 2,383.8 cycles per frame (about 109 Mb/s at 450 MHz), measured from the completion at a quarter of the stream to the one at three quarters. The release-1.0 figure of 2,266 came from a window with an odd number of gaps, which the two decoder slots' paired completions made low | `make test-slow` (top-level `ThroughputTest`) |
| Top level, n192_r12 at 6 iterations, back-to-back stream, 200-cycle memory read latency, load and unload overlapped, measured again | 3,600 cycles per frame | Symbol costs: 2,383.8 cycles per frame, the same as before | `make test-slow` (top-level `ThroughputTest`) |
| Top level, the same stream decoded from symbol costs (E = 192 symbols, 768 bus beats a frame) | 3,600 cycles per frame | Symbol costs: 2,383.8 cycles per frame, so the load of about 1,300 cycles is hidden behind decoding | `make test-slow` (top-level `QamThroughputTest`) |
| Top level, the same stream of w3_n192_r12 and of w3_c1 | none given | 2,959.8 and 7,896.4 cycles per frame (CNP input floors 2,880 and 6,336) | `make test-slow` (top-level `Weight3ThroughputTest`) |
| Top level, T-EMS streams at 6 iterations, 200-cycle read latency | none given | t_n384_r56_w3 8,263.6, t_n384_rw22 8,390.2 and t_n192_r12 3,080.2 cycles per frame, n192_r12 and t_n384_r56_w3 alternating 7,167.8 per frame (about 14,300 per pair) | `make test-slow` (top-level `TemsThroughputTest`) |
| Encoder, request to last codeword beat | none given | 84 cycles for w3_n192_r12, 147 for w3_c1 (66 entries), against 129 for the 48-entry n384_r56 | `make test` (kl_enc `encode_cycles`) |
| Acceptance, 200 frames across the four test codes and four Eb/N0 points each | output bits, iteration counts and syndrome weights equal to the model's | all 200 equal (94 OK, 106 DECODE_FAIL) on the final RTL, in nine shards that ran side by side in 48 minutes; the mixed traffic run (301 jobs) and the long histogram traffic run (123 jobs) equal on the final RTL. This RTL: every shard equal to the model again | `make test-slow` (top-level `AcceptanceTest`, `MixedTrafficLongTest`, `HistTrafficLongTest`) |
| Acceptance of weight-3 codes, 100 frames over w3_n192_r12 and w3_c1 at several Eb/N0 points | output bits, iteration counts and syndrome weights equal to the model's | all 100 equal (39 OK, 61 DECODE_FAIL), in five shards, on the final RTL. This RTL: every shard equal to the model again | `make test-slow` (top-level `Weight3AcceptanceTest`) |
| Acceptance of symbol-cost decoding, 100 frames over n192_r12, n384_r13, a weight-3 and a T-EMS code on 64-QAM AWGN at several Es/N0 points | output bits, iteration counts and syndrome weights equal to the model's | Symbol costs: all 100 equal (69 OK, 31 DECODE_FAIL), in 7 shards that ran side by side. This RTL: every shard equal to the model again | `make test-slow` (top-level `QamAcceptanceTest`) |
| Acceptance of T-EMS codes, 100 frames over the T-EMS test codes at several Eb/N0 points | output bits, iteration counts and syndrome weights equal to the model's | all 100 equal (43 OK, 57 DECODE_FAIL), in 11 shards that ran side by side in 33 minutes, on the RTL before the last change of the simulation checks. This RTL: every shard equal to the model again | `make test-slow` (top-level `TemsAcceptanceTest`) |
| Fixed-point model against the float FFT-domain sum-product, n192_r12, FER 1e-2, 2,000 frames a point, 30 iterations | within 0.25 dB | 0.148 dB (1.898 against 1.750 dB, offset 3), from a run before the weight-3 change, whose model gives release-1.0 codes the same decisions (model test of the recorded release-1.0 results) | `make accuracy` |
| The same gap on w3_n192_r12, 2,000 frames a point, 30 iterations | none given | 0.614 dB at offset 3 (2.357 against 1.743 dB), 0.292 dB at offset 1, 0.378 dB at offset 2 | `make accuracy ACCURACY_ARGS="--frames 1 --ebn0 2.0 --offsets 3 --w3-frames 2000 --w3-ebn0 1.5:2.75:0.25 --w3-offsets 1,2,3"` (the release code cut to one frame, which the script cannot skip) |
| T-EMS model against the float FFT-domain sum-product, FER 1e-2, 2,000 frames a point, 30 iterations, at the best offset of a 250-frame scan of offsets 1 to 4 | none given | t_n384_r56_w3 0.177 dB (3.604 against 3.427 dB, offset 1); the punctured and shortened t_n384_r56_ps 0.877 dB (3.778 against 2.901 dB, offset 1) | `make accuracy ACCURACY_ARGS="--parts tems --tems-codes t_n384_r56_w3,t_n384_r56_ps --tems-frames 2000 --tems-offsets 1 --tems-ebn0 t_n384_r56_w3=3.5,3.75 --tems-reference-ebn0 t_n384_r56_w3=3.25,3.5,3.75 --tems-ebn0 t_n384_r56_ps=3.75,4.0 --tems-reference-ebn0 t_n384_r56_ps=2.75,3.0,3.25"` |
| T-EMS against EMS on n192_r12, the same conditions | none given | T-EMS at offset 2 crosses at 1.968 dB, EMS at offset 3 at 1.926 dB, 0.042 dB apart | `make accuracy ACCURACY_ARGS="--parts tems --tems-codes t_n192_r12 --tems-frames 2000 --tems-offsets 2 --tems-reference-offsets 3 --tems-ebn0 t_n192_r12=1.75,2.0 --tems-reference-ebn0 t_n192_r12=1.75,2.0,2.25"` |
| Symbol costs against the float FFT-domain sum-product fed exact symbol likelihoods, n192_r12 on 64-QAM AWGN with Gray labels, FER 1e-2, 2,000 frames a point, 30 iterations | within 0.25 dB | Symbol costs: 0.380 dB, missed (6.401 against 6.021 dB Eb/N0, costs at 2 steps per natural-log unit rounded to nearest, offset 2). The best setting found, scale 4 and offset 4, gave 0.376 dB. The float decoder fed the quantized costs loses only 0.064 dB, so the gap is in the fixed-point EMS decoder, not in the demapper | `make accuracy ACCURACY_ARGS="--parts qam --qam-float-costs --jobs 3"` |
| Symbol costs against 6-bit max-log bit LLRs of the same channel, same decoder and conditions | no more Eb/N0 | Symbol costs: 0.357 dB less (6.401 against 6.758 dB, bit LLRs at their best offset of 2) | `make accuracy ACCURACY_ARGS="--parts qam --qam-float-costs --jobs 3"` |
| HARQ, n192_r12, 300 model frames at 1.5 dB per version | combined at least as good as either version | 300 combined, 209 and 215 alone, from a run before the weight-3 change (release-1.0 decisions unchanged, as above) | `make accuracy` |
| Line and branch coverage of `rtl/`, the tests that `make ci` runs on Verilator, merged | 90 % each | This RTL: 93.1 % of lines and 92.5 % of branches, no exclusions, all 59 files of `rtl/` in the report | `make coverage` in `make ci` (the 2-core `.ci/run` below) |
| Top-level cover points of `doc/test_plan.rst` | every point hit | This RTL: 91 of 91 in the 43 top-level runs of `make ci` | `make coverage` in `make ci` (the 2-core `.ci/run` below) |
| Proofs (formal/README.rst) | every job decided | This RTL: 35 of 35 pass (4,052 process seconds on a loaded machine), among them the T-EMS minima table (cost order and three different edges after every write, full size), the engine's sequencer, the shared ports of the reservation, the T-EMS output times, EMS and T-EMS rows mixed on the CNP's output port (by induction at weights 3 and 4 and a lead of 1 cycle) and the T-EMS sequencer behind the reservation with EMS rows between (weights 3 to 6, lead of 32), the pass scheduler with T-EMS rows at 270 cycles, and the CNP scheduler's ECN units each started twice within 87 cycles (`kl_cnp_sched_reach`). Every job's checks are counted after its read | `make formal` in `make ci` (the 2-core `.ci/run` below) |
| Mutants, 47 deliberate one-line test bugs | every row killed or proved equivalent, at most two waived | This RTL: 36 killed, 11 proved equivalent with eqy from reset, none waived (M24 and M49 proved again after their files changed); 12 rows drawn from the T-EMS engine files and the CNP reservation (8 killed by the kl_cnp T-EMS testbench, 4 equivalent); M37 left the table, because its line is gone since the pass scheduler's timing change | `make mutants` (proofs by `python3 dv/mutants/equiv.py MNN`) |
| Whole top, worst setup slack at the slow corner, ideal clock, on this RTL | 0 ps or more | This RTL: +11.1 ps in kl_ratematch's transmit side, no endpoint below zero (2,478,337 cells, 541,142 registers, 1,110 macros, 477,534.7 um², 17 GB peak). The least margins of the changed units are kl_layer +85.4 ps, the CNP +183.6, kl_enc +182.8 and kl_jobq +287.7 ps. A run just before the pricing lanes registered their sums and the layer memory's read selects moved missed by 75.5 ps (syn/README.rst) | `make synth` |
| Whole top, worst setup slack at the slow corner, ideal clock, on the trellis-EMS release's RTL | 0 ps or more | +14.5 ps in kl_ratematch, no endpoint below zero (2,519,653 cells, 538,529 registers, 630 macros, 443,447.5 um²): against the weight-3 release 104.1 % more cells, 93.1 % more registers and 74.6 % more area, almost all of it in the 16 T-EMS engines. The changed units' least margins are the CNP +96.7 ps (a pricing lane of the extra column), kl_layer +156.4, kl_jobq +294.8 and kl_regs +370.5 ps. The first run on this RTL missed by 40.3 ps in the pass scheduler, which was fixed in the RTL | `make synth` |
| T-EMS units alone, worst setup slack at the slow corner, ideal clock | 0 ps or more | kl_tems (one lane's engine) +555.1 ps (86,705 cells, 18,441 registers, 12,586 um², against +168.2 ps, 82,058 cells, 16,137 registers and 11,714 um² before the lanes registered their sums, and 97,357 cells, 17,488 registers and 13,436 um² before the shared pricing lanes); kl_tems_sched +1,081.9 ps (654 cells, 148 registers); of the units changed for T-EMS: kl_cnp_sched +441 ps (3,225 cells), kl_layer_sched +243.6 ps after its timing change, kl_layer_back +353.3, kl_layer_front +387.1, kl_layer_jobs +310.0, kl_regs +403.5, kl_jobq +283.9 ps | `make synth-tems`, `make synth-<unit>` |
| Units alone, worst setup slack at the slow corner, ideal clock | 0 ps or more | Symbol costs, the units changed for symbol costs: kl_layer_mem +211.0 ps (its contexts +445.8 ps, 912 macros), kl_layer_front +311.2, kl_layer_back +393.0, kl_ratematch +237.7 (its new cost path +661.9), kl_dma +201.5, kl_jobq +263.9 and kl_regs +331.2 ps. On the weight-3 release, every unit met. Of the units changed for weight-3 codes: kl_layer_sched +210, kl_layer_back +330, kl_layer_front +419, kl_regs +514, kl_vnu_msg +939.1, kl_vnu_dec +1,029.0 and kl_enc +226.6 ps; the unchanged units as in release 1.0 (kl_dma +36.0 ps the least) | `make synth-<unit>` (run by `make pnr`) |
| Units laid out (syn/README.rst): every unit of the top, kl_cnp, kl_vnu and kl_layer as their sub-units, and the T-EMS engine and its sequencer, with input and output budgets that add up to the period, port delays referred to each unit's own clock sinks at each corner, 5 % derates and the reset timed | every net routed, no DRC violation, no negative setup, hold, recovery or removal slack at WC and BC, minimum and maximum delays on every port | This RTL: all 23 units laid out and read by `make pnr-report` in one build folder. Every net routed and no DRC violation in any unit (kl_ratematch's 3 are gone with the M5 blockage over macro pins). 22 meet every target; least margins +45.2 ps setup at WC (kl_layer_out), +1.8 ps hold at BC (kl_layer_back), +493.6 ps recovery and +15.5 ps removal (kl_ratematch at WC, kl_jobq at BC). kl_layer_mem misses setup at WC by 258.8 ps and hold at BC by 1.1 ps after its second layout, so `make pnr-report` exits 2 (Known issues) | `make pnr PNR_UNIT=<unit>`, `make pnr-report` |
| Routed netlists against their RTL | equivalent | This RTL: all 23 equivalent | `make pnr-equiv PNR_UNIT=<unit>`, `make pnr-report` |
| Synthesized top in the simulator: one decode each of n192_r12, w3_n192_r12, t_n384_r56_w3 and n192_r12 from symbol costs, and reset from X | decodes equal to the model, every control output known after reset | This RTL: all four decodes equal to the model on the netlist of the final RTL (completion records and output bytes, 2,462, 2,619, 7,827 and 5,296 cycles, under 5 GB each), replayed from a recording of the top-level test on the RTL by a plain testbench; reset from X passed on the same netlist (11 control outputs known for 48 cycles after reset) | `make gate-sim`, `make gate-reset` |
| `.ci/run` on a clean clone with an empty HOME | about an hour on 2 cores, under about 100 CPU minutes | This RTL: exit 0 in 85 min 41 s on two cores (`taskset -c 0,1`, `nproc` 2), 163.9 CPU minutes (user and system of every child). Both aims are missed (Known issues) | `.ci/run` |

## Known issues

- Decoding from symbol costs misses the accuracy target: 0.380 dB from the
  float FFT-domain sum-product fed exact symbol likelihoods, against 0.25 dB
  (`make accuracy`, Measured results). The quantization was tried three ways
  (scales of 2, 3, 4 and 8 steps per natural-log unit, rounding down, to
  nearest and up, offsets around each best), and the best setting gave
  0.376 dB. The float decoder fed the same quantized costs loses only
  0.064 dB, so the gap is in the fixed-point EMS decoder with n_m = 16 and
  not in the demapper. The miss is recorded with its best figure. Symbol
  costs still beat the 6-bit bit LLRs of the same channel by 0.357 dB.
- kl_layer_mem misses its layout targets after two layouts on this RTL:
  setup at WC by 258.8 ps on 11,044 read-data outputs and hold at BC by
  1.1 ps at one input (`be_llr_addr[44]`), where the output budget is now 60 %
  of the period (`make pnr PNR_UNIT=layer_mem`, `make pnr-report`, which
  exits 2 on this unit alone). The worst path starts at a RAM wrapper's tile
  select (`g_half[0].g_bank[0].u_ram.g_macro.read_q`), which the router
  spreads over the die through about 35 inverters, and takes 1,071 ps from
  the clock pin against 813 ps allowed. The first layout missed by 268.2 ps
  from the context select, which the RTL now decodes per bank and backs with
  zero flags registered a cycle early. What is left needs the read data of
  the 912 macros registered before the ports, which adds a cycle to every
  read and would move the decoder's schedule, or a tile select replicated
  inside the RAM wrapper, which every unit with macros uses. Synthesis also
  merges the per-bank copies of the selects back into a few flops, because
  the synthesis script does not keep equal registers.
- The whole top meets 450 MHz at the slow corner by only +11.1 ps
  (`make synth`), in the rate matcher's transmit side, whose RTL has not
  changed since release 1.0. The margins move by up to about 100 ps between
  runs of nearly the same RTL: a run just before the last two timing changes
  missed by 75.5 ps in the pricing lanes, in kl_jobq (which alone meets with
  +52.9 ps) and in kl_dma's input `m_axi_awready` (syn/README.rst). A change
  anywhere can bring a miss back. Synthesis of the whole top now peaks at
  about 17 GB.
- The context RAM of 48 words by 256 bits maps onto ten fakeram7_64x28
  tiles, the RAM wrapper's shape of least area, not onto the one
  fakeram7_64x256 that the plan named. That makes 912 macros in kl_layer_mem,
  480 of them context tiles. Its global routing ends with 3,687 tracks of
  overflow, the most of any unit, although detailed routing then leaves no
  violation.
- The load port of the contexts has no proof. Its rules (a first write plain
  and a repeat added with saturation, an unwritten VN read as zero costs, no
  read of a context under load) are checked by assertions in the simulator
  and by the kl_decoder and top-level tests against the model. The kl_jobq
  proofs let OP 2 through and check that a cost job's load request is for
  costs and its record has COMBINED at 0 (`jq_load_costs`,
  `jq_record_costs`), with the cost jobs exempt from the slot checks.
- No mutant rows were drawn from the symbol-cost RTL (kl_ratematch_cost.sv
  and the changed lines of the other units). The 47 rows of the table still
  run, and the eleven equivalent ones were proved again and their digests
  recorded.
- The holding registers of the cost reads (224 bits a bank in each of the
  two read paths) shift every cycle, also while bit-LLR frames decode, which
  costs switching power that an enable would save.
- `make gate-sim` no longer drives the netlist from cocotb. Loaded with
  cocotb's VPI library, the simulator runs a netlist of this size in a slow
  mode that needs about 22 GB, so cocotb records the decode on the RTL and a
  plain testbench replays the recorded inputs on the netlist, cycle by cycle.
  The replay is open loop and holds only while the netlist makes every
  handshake in the same cycle as the RTL, which a correct netlist does. Only
  the writes of the AXI manager port are checked against the model, not the
  register port's read data or `irq`. The default bit-LLR frames at 5 dB
  decode in one or two iterations, and the symbol-cost frame in four
  (tools/README.rst).
- The T-EMS engine holds about 18,400 registers and 86,700 cells a lane
  (`make synth-tems`), about 295,000 registers over the 16 lanes, where the
  plan estimated about 10 kbit a lane. In the extra column, the column states
  of the 63 etas (running Q and R, c1, e1 and c2) hold 4,473 registers, the
  scan register 2,624 and the 32 pricing lanes, each shared by two etas, 3,718.
  Of these, 2,304 are the pricing lanes' registered sums, which keep the
  lanes' prices short (36,864 over the 16 lanes). The minima table holds
  2,820 and the output set 4,609.
- The 16 engines are in every simulation. An EMS-only top-level test ran in
  about 60 % of its CPU time with the engines taken out of a copy of the RTL.
  The engine now holds the registers of its extra column while no row is in
  it, which took about 11 % off such a run, and the rest of the cost is in the
  minima table and the output set, which were not measured alone. Verilator's
  C++ of the top is 131 MB against 150 before the shared pricing lanes.
- `make test-slow` was not run in full on this RTL, whose pricing lanes and
  layer memory changed in their registers but not in their outputs. These of
  its runs passed on the final RTL: every shard of the four acceptance runs
  (`AcceptanceTest` 200 frames in nine shards, `TemsAcceptanceTest`,
  `QamAcceptanceTest` and `Weight3AcceptanceTest` 100 frames each, in 11, 7
  and 5 shards), all equal to the model, and `test_kl_cnp_tems_long` and
  `test_kl_cnp_tems_lead33`. The throughput runs, the decoder rate
  testbench, the longer top-level tests, the T-EMS encode, HARQ and reset
  tests, the symbol-cost sweep, long-job, interleave and encode tests, the
  decoder testbench's weight-3 and macro runs and the unit runs forced onto
  Verilator last passed on the symbol-cost RTL before these changes or on the
  trellis-EMS release's RTL. `test_kl_decoder_w3_verilator` runs in four parts
  side by side, which have not been run as such.
- Output times of EMS and T-EMS rows mixed in the CNP are proved by
  induction at weights 3 and 4 of either kind and a lead of 1 cycle only
  (`kl_cnp_mix_out`). The proof names each EMS row by its row store, which at
  a longer lead can be handed on before its old row's last beat, and at
  weights 3 to 12 it had not finished after 144 CPU seconds. Mixed rows above
  weight 4, the leads of 32 and 33 cycles and the tags are checked in the
  simulator (`test_kl_cnp_props.py` binds the same check into the mixed
  cases of the T-EMS testbench). The engine's sequencer behind the
  reservation is proved at weights 3 to 6 with a lead of 32 cycles. The extra
  column, its lanes and the output selection have no proof and are checked
  against the model in simulation, and the shared pricing lanes were also
  compared with the earlier lanes on 3,000 random rows in a throw-away
  testbench, with no difference.
- `make formal` takes about 53 CPU minutes (3,207 process seconds in all),
  more than its share of CI's aim, because five bounded jobs were deepened
  and a cover job was added. kl_dma_wr_streams at 12 cycles takes about 560
  seconds and has a limit of 25 minutes, kl_cnp_sched_out about 400 seconds
  (15 minutes), kl_layer_sched_tems about 290 (10 minutes), and
  kl_layer_sched_w3 about 190 (10 minutes, because a shorter run would miss a
  known fault at cycle 230). No depth or size was cut. On a machine loaded by
  other work a job of more than a minute can still reach its limit
  (formal/README.rst).
- Every proof job's checks were counted after its read and compared with the
  checks written in its sources, and none was missing. An earlier property
  written as an `if` inside a procedural `for` loop had seemed not to be
  enforced. Every property module was audited for that shape: 36 blocks in 12
  modules, each run on a copy with a condition negated, and 39 of the 40 runs
  failed, so the reader keeps those conditions and no property was rewritten.
  One is undecided: the data search of `kl_dma_wr_props.sv` (`data_known`,
  `data_final`, `data_entry`), whose negated copy still passes
  `kl_dma_wr_order`, probably because that reduced build never has two
  requests owing data at once (formal/README.rst). Jobs whose count was not yet checked in the job itself
  (the DMA reach jobs, the kl_jobq jobs and the rate matcher's fetch job) now
  fail when the reader keeps fewer checks than written.
- The RTL's own assertions are simulation checks. The proofs read the RTL
  with SYNTHESIS defined and skip them, and state their properties in the
  property modules instead.
- T-EMS loses 0.877 dB to the float reference on the punctured and
  shortened t_n384_r56_ps, against 0.177 dB on t_n384_r56_w3 (`make
  accuracy`). The model equals a brute-force reading of the specification,
  so this is the algorithm as specified. The offsets were chosen from a scan
  of 250 frames a point, and the punctured code's crossing rests on 32 frame
  errors. No target is set for T-EMS.
- A T-EMS frame costs well above its edge count, because the layer
  scoreboard holds each layer until the previous layer's last write lands
  (t_n384_r56_w3 8,136 cycles per frame against a floor of 6,528). Rows of
  weight 3 and 4 enter the engine every 68 cycles instead of every 48 and 64,
  because the extra column's scan takes 63 cycles. No target is set for
  T-EMS codes.
- A code committed as EMS with a row of weight 13 to 24 is refused with
  CHECK_NODE (11), where release 1.0 gave ROW_WEIGHT (5), as the interface
  specification now says.
- Two T-EMS test codes are weak codes by construction: t_n384_rw22 has
  4-cycles that its row weights make unavoidable, and t_n192_rw3 has
  low-weight codewords. They serve the tests, not the accuracy study.
- The unit budgets cover a path from a register of one unit to a register of
  another, not a combinational path through a unit between two others. The
  nine units with such feed-throughs give them 888.8 ps inside the unit by a
  maximum delay, and a chain of sender, feed-through and receiver is timed
  nowhere, because the top is not laid out. Nor is a wire between units
  longer than the 50 um that the output load stands for (syn/README.rst).
- The port delays of a unit layout refer to its own first and last clock
  sinks, and the timer gives back the derate on the part of the tree that a
  port's reference sink shares with the register it is checked against,
  where in the chip only the top's tree would be shared. With that credit
  off, output hold at BC is -15.1 ps in kl_layer_mem, -7.3 ps in
  kl_layer_back and -4.1 ps in kl_tems. The 10 ps hold uncertainty covers the
  credit in kl_layer_back and kl_tems, not in kl_layer_mem (-5.1 ps). The 5 %
  on-chip variation is our own round figure, because ASAP7 gives none.
- Proofs are bounded for kl_jobq (8, 12 and 16 cycles, one whole decode job at
  the smallest size, with the descriptor fetch cut off, so the FLUSH timing and
  the held flush range after a read error are checked in the simulator only),
  the kl_dma streams at full size (11 cycles for reads, 12 for writes), the
  kl_unload streams and one soft-buffer job. The order of two requests of each
  of two DMA clients is proved on a reduced build only (17 cycles for reads, 16
  and 19 for writes), with a memory that answers within a cycle and write
  clients that offer data and take responses at once, and wr_w_stable is
  proved to 10 cycles only. The CNP scheduler's output proof holds by
  induction for rows of weight 3 to 12 at the proof build's lead of 2 cycles,
  and the leads of 32 and 33 are checked in the simulator. Its input and
  ECN-unit checks are bounded at 87 cycles with rows of weight 3 and 4, where
  a cover job (`kl_cnp_sched_reach`) shows a second start of each ECN unit.
  The histogram proof holds by induction on a build of two codes and 3-bit
  counters, and the full build is checked in the simulator
  (formal/README.rst).
- A bounded job of N cycles checks cycles 0 to N - 2, because a clocked check
  is reported a cycle after the one it samples. Five jobs were shorter than
  what their notes claimed (the two DMA stream jobs, kl_jobq_slots,
  kl_jobq_life, and kl_cnp_sched, in which no ECN unit started twice), and
  each was deepened until a copy with the claimed check made false failed.
  The other bounded jobs were checked the same way, each with a copy whose
  claimed last check was made false: kl_dma_wr_order_aw meets its fourth
  burst's last W beat at cycle 14 of its 16, and kl_jobq, kl_unload_streams
  and the soft-buffer writes job meet theirs too. kl_layer_sched (100 cycles)
  reaches no message write, which comes at cycle 135, and deepening it would
  take it past half its limit. Its weight-3 and T-EMS jobs (232 and 270
  cycles) reach message writes by cycles 200 and 266.
- Findings of a reading of the T-EMS RTL that were left for a later change:
  the proofs of the sequencer use the same span tables as the RTL, so they
  show that the tabled spans stay apart, not that the registers are used only
  inside them. The engine's input register set (kl_tems_min's `z_edge_q`,
  `z_q` and `beta_q`) now has simulation checks that a row takes it only once
  the previous row has handed it over, with the kl_cnp case
  `input_set_reuse`, and `OUT_STAGES` is the sum of named stage counts that
  kl_tems_out checks in simulation, but neither is proved. A few registers of the extra column and its
  lanes (`scan_eta1_q`, `price_low_q`, the lanes' choice registers) have no
  reset and are safe only because a row's scan loads them before use, which
  was traced by hand. kl_cnp_sched.sv holds about 600 lines of logic, at the
  limit where a module should be split.
- kl_pkg.sv, kl_jobq.sv and kl_regs_commit.sv are not as the formatter
  writes them. They were left, because the package is an input of every
  layout.
- The mutant draw maps lines of kl_cnp_rsv, kl_cnp_sched and kl_cnp to the
  EMS testbench of kl_cnp, so a T-EMS line drawn from those files gets a test
  that drives no T-EMS row (M44 and M46 are proved equivalent). The digest of
  an equivalence proof covers the RTL and the proof's settings, not the
  versions of the proof tools.
- M15's equivalence proof compares the rate matcher's fetched status only
  while its valid is high, which is how the soft buffer reads it.
- Histogram events wait while a clear pass runs (256 cycles after a clear of
  every code, up to 512 while window reads come every other cycle), and
  completion records wait behind a full event queue meanwhile. The
  specification allows this and gives no upper bound on how long HIST_BUSY
  stays set, so the tests check it only from below.
- The coverage report counts only the files that some Verilator run compiles.
  All 59 files of `rtl/` are in it on this RTL, but a file reached only by tests on
  the simulator would drop out without a warning.
- The syndrome guard of the pass scheduler has never been seen to delay a
  pass. With the scoreboard per block row, the first pass of an iteration
  waits for the last layer's final message write, which by our reasoning puts
  its first decision write at least 81 cycles after the iteration's last one,
  against at most 76 cycles of syndrome pass (design document, section "Pass
  scheduler"). So no test can catch its removal. Mutant M37, which dropped
  it and was waived for that reason, left the table when its line changed
  with the scheduler's timing change, and the guard has no mutant row now.
  The cover point `w3_syndrome_guard_hold` counts walks in which the guard's
  wait is nonzero, not passes that it delayed. No decision write has met a
  syndrome read in any run, which kl_layer_sched asserts.
- The proofs of the pass scheduler are bounded (100 cycles with two decoder
  slots and any code of 3 block rows and 4 columns, 232 cycles with one slot
  and one all-weight-3 code of 3 block rows) at Z = 16, and reach no syndrome
  pass, so the check that no decision write meets the slot's syndrome reads
  runs in the simulator only. That each decision read sees the words its
  message read saw is checked word by word in the simulator only
  (formal/README.rst).
- On w3_n192_r12 the fixed-point model at the reset CNP_OFFSET of 3 is
  0.614 dB from the float reference at FER 1e-2, 0.378 dB at offset 2 and
  0.292 dB at offset 1 (2,000 frames a point, `make accuracy`, arguments in
  Measured results). Each crossing rests on 2 to 6 frame errors at the point
  above it, so it is uncertain by some hundredths of a dB. CNP_OFFSET is one
  register for every code, so software that mixes weight-2 and weight-3 codes
  must choose one offset for both. No target is set for weight-3 codes.
- The weight-3 codes decode at Z = 16 well above their CNP input floor
  (w3_c1 7,792 cycles per frame against 6,336 in the decoder testbench),
  because the waits between a VN's three layers are not hidden behind the
  other decoder slot. No target is set for them.
- `.ci/run` on a clean clone with an empty HOME under `taskset -c 0,1` took
  85 min 41 s and 163.9 CPU minutes on this RTL (exit 0), with the other six
  cores busy with layouts and simulations, against an aim of about an hour
  and 100 CPU minutes. `make formal` takes the largest share (4,052 process
  seconds on the loaded machine), then `make test` (514 tests in 29 min 43 s)
  and `make coverage`. The three top-level tests and four unit cases added
  for this release's faults add about 4 CPU minutes (the longest,
  `test_slot_invalidate_at_combine_dispatch`, 77 s). No test, proof or
  mutant row was dropped or moved to `make test-slow` for the aim. The miss
  was recorded with its best figure, 126.0 CPU minutes, after two attempts on
  the trellis-EMS release.
- The layouts have thin hold margins at BC: kl_layer_back +1.8 ps,
  kl_layer_front +3.3 ps, kl_vnu_dec +3.4 ps (laid out with a hold margin of
  5 ps after its first layout missed by 0.2 ps) and kl_jobq +4.5 ps
  (syn/README.rst).
- The RAM wrappers' out-of-range assertion prints the address of the cycle
  after the access, not the address that was out of range, because its
  action reads the port instead of its sampled value.
- Verilator 5.052 computes `128'(word >> n)` wrongly when `word` is a packed
  two-dimensional array. kl_ratematch_rx uses a flat vector to avoid it.
- The top level runs streams of one code 32 to 128 cycles per frame behind
  the decoder testbench, and the alternating EMS and T-EMS stream 49 cycles
  ahead. The two decoder slots keep the offset that a stream's first frames
  leave, and the decoder's rate depends on it. The top level loads the first
  two frames one after the other, so its slots settle further apart, and on
  w3_c1 and t_n384_r56_w3 the second slot of a pair also waits 31 and 269
  cycles a frame for its LLR load (design document, section "Throughput"). A
  build with four contexts gave w3_c1 the same rate. The decoder testbench's
  own figure moves with the offset too: n192_r12 gave 2,400 cycles per frame
  with its second frame started 293 cycles after the first, against 2,352.
- The simulator's compiled mode, in which the top-level tests and three
  decoder runs now go, starts the whole model from random values, as
  Verilator does. Its assertion support was checked on one planted `|=>`
  failure and by mutant M25, whose design assertion it still catches.
