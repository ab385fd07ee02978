# Klatovy-LDPC

Klatovy-LDPC is a non-binary LDPC codec for quasi-cyclic codes over GF(64),
written in SystemVerilog. It decodes with a layered Extended Min-Sum decoder
(16 check-node processors, up to 30 iterations), encodes systematically with
rate matching, keeps 32 HARQ soft-combining slots, and moves descriptors and
data over a 128-bit AXI4 manager. Software programs it over AXI4-Lite.

```
            AXI4-Lite                                   AXI4 manager (128 bit)
                |                                               |
            kl_regs ---- code table, ring regs, irq         kl_dma
                |                                      /   |    |     \
            kl_jobq ------ descriptors, completions --+    |    |      |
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

## Features

- Codes from a 16-entry code table: Z of 16, 32, 48 or 64, base matrices up
  to 12 by 24, N up to 384 symbols, row weights 3 to 12, rates 1/3 to 5/6,
  block dual-diagonal parity part, checked on commit.
- Decoding from 6-bit bit LLRs: de-rate-matching with puncturing, shortening
  and repetition, saturating HARQ combining into 32 slots of 2,304 LLRs,
  layered EMS with n_m = 16, bubble-check elementary check nodes and two frames
  interleaved layer by layer, early stop on a zero syndrome.
- Systematic encoding with rate matching.
- Four strict-priority submission rings, one completion ring, abort by tag,
  flush by ring, interrupt coalescing.

The design is described in `doc/design.rst`, the ports, registers and memory
formats in `doc/interface.rst`, and the review findings in
`doc/design_review.rst`. Software includes `sw/klatovy_ldpc_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | RTL, one module per file, and the `.f` file lists (`rtl/klatovy_ldpc.f` is the shipped build) |
| dv/model/ | bit-exact NumPy model (`klmodel`), floating-point FFT-domain sum-product reference, accuracy study |
| dv/unit/, dv/top/ | cocotb testbenches of the units and of the top level |
| dv/tests/cases/ | test inputs written by the project (codes and their generator) |
| doc/ | specification and design documents (reStructuredText) |
| syn/ | constraints and layout settings |
| sw/ | register header |
| tools/ | everything specific to the team's synthesis, layout, simulation and equivalence tools (see `tools/README.rst`) |

## Building and testing

The test command is

```
make ci
```

which runs `make lint`, `make test`, `make elab` and `make mutants`.
`.ci/run` installs what they need and calls it. `make test` runs the model
tests, every unit testbench and the shorter top-level tests on the simulator,
in parallel. The long tests (the 200-frame acceptance run, the throughput run
and the rest of the top level) run with `make test-slow`. Other targets are
`make coverage` (every testbench again on Verilator), `make formal`,
`make synth`, `make synth-<unit>`, `make pnr`, `make accuracy` and
`make versions`. The tools that run each step and their versions are listed in
`tools/README.rst`.

## Measured results

Each figure was measured by the make target named beside it. The targets are
the requirements' figures.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Decoder core, n192_r12 at 6 iterations, two frames in flight | 3,600 cycles per frame | 2,352 cycles per frame | `make test` (kl_decoder testbench) |
| Fixed-point model against the float FFT-domain sum-product, n192_r12, FER 1e-2, 2,000 frames a point, 30 iterations | within 0.25 dB | 0.148 dB (1.898 against 1.750 dB, offset 3) | `make accuracy` |
| Top level, n192_r12 at 6 iterations, back-to-back stream, 200-cycle memory read latency, load and unload overlapped | 3,600 cycles per frame | 2,266 cycles per frame (about 114 Mb/s at 450 MHz) | `make test-slow` (top-level `ThroughputTest`) |
| Acceptance, 200 frames across the four test codes and four Eb/N0 points each | output bits, iteration counts and syndrome weights equal to the model's | all 200 equal | `make test-slow` (top-level `AcceptanceTest`) |
| HARQ, n192_r12, 300 model frames at 1.5 dB per version | combined at least as good as either version | 300 combined, 209 and 215 alone | `make accuracy` |
| ECN alone, worst setup slack at the slow corner, 450 MHz | 0 ps or more | +784 ps | `make synth-ecn` |
| kl_cnp, worst setup slack at the slow corner | 0 ps or more | +685 ps (93,001 registers, 160 macros) | `make synth-cnp` |
| kl_dma, kl_ratematch, kl_unload, worst setup slack at the slow corner | 0 ps or more | +99, +168 and +313 ps | `make synth-dma`, `make synth-ratematch`, `make synth-unload` |
| Proofs of ordering, ownership and completeness (kl_dma, kl_unload, kl_ratematch, kl_cnp scheduler, kl_jobq) | every job decided | 12 of 12 pass, 6 unbounded and 6 bounded at 8 to 55 cycles (formal/README.rst) | `make formal` |
| Whole top, worst setup slack at the slow corner, ideal clock | 0 ps or more | -78.6 ps (1,101,821 cells, 254,015 registers, 481 macros, 223,085 um2) | `make synth` |
| kl_ecn, kl_unload, kl_perm, kl_intrinsic, kl_regs, kl_enc laid out one by one | routed, no DRC violation, no negative setup or hold slack at either corner | all routed with 0 DRC violations and no negative slack; worst hold +2.0 ps (kl_regs, fast corner) | `make pnr PNR_UNIT=<unit>` (figures per unit in syn/README.rst) |
| Routed netlists of those units against their RTL | equivalent | equivalent for five; kl_regs gets no answer | `make pnr-equiv PNR_UNIT=<unit>` |

## Known issues

- A row of weight 12 holds the CNP output port for 13 slots of 16 cycles,
  because the fixed output schedule leaves one gap between its outputs. The
  CNP therefore takes one weight-12 row every 208 cycles instead of 192, and
  decoding with the Z = 16, rate-5/6 code is about 8 % slower than the
  design's budget (dv/unit/kl_cnp `test_kl_cnp_weight12_every_192`, kept in
  as a known failure). The throughput target's code is not affected.
- Of the 30 mutants (dv/mutants/mutants.csv), 22 are killed. Five (M08,
  M15, M24, M28, M29) change only a reset value that is overwritten before it
  is read, and were shown equivalent with a Yosys and ABC miter of the clean
  and the mutated module, not with eqy or mcy. Three still survive: M02 in
  kl_dma and M23 in kl_ratematch need the tests written beside them in the
  table, and M12 in kl_layer looks equivalent but its proof timed out. So
  `make mutants` runs the rows of kl_cnp, kl_ecn, kl_enc, kl_jobq, kl_regs and
  kl_unload, and not yet those of kl_dma, kl_ratematch and kl_layer.
- The Verilator runs of the kl_dma, kl_ratematch and kl_unload testbenches
  start from reset values instead of a random state, because Verilator's
  random clock level gives an edge at time 0 that reaches the register
  assertions before the testbench drives reset. Their simulator runs start
  from a random state.
- The proofs of kl_dma's streams (10 cycles) and of kl_jobq (8 cycles, with the
  descriptor fetch replaced by assumptions) are shallow, the CNP scheduler's
  output-timing properties are checked in simulation only, and `make formal`
  is not part of CI.
- Line and branch coverage (`make coverage`) has been measured per unit by
  the unit's own runs, not as one merged report of the whole suite, so the
  90 % figure is not yet shown for the block.
- The whole top misses 450 MHz in synthesis by 78.6 ps (`make synth`). The
  failing paths start in kl_jobq, where one cycle counts the pending jobs per
  ring, picks a ring and adds its base into the fetch address (42 levels, ten
  endpoints), and in kl_ratematch_rx, where the window steering chains six
  terms (-22.3 ps). Both need a register stage in the RTL. This was the first
  synthesis of the final RTL, and the clock was not relaxed.
- The top is over 40,000 cells and is laid out unit by unit. kl_cnp,
  kl_layer, kl_vnu, kl_ratematch, kl_dma and kl_jobq have not been laid out
  yet. The equivalence check of kl_regs' routed netlist ends without an
  answer. The synthesized netlist has not run a top-level test or been
  started from X.
- Hold repair after the clock tree (syn/hold.tcl) grows the routed units to
  1.3 to 2.1 times their synthesized cell count.
- The decoder has not been simulated with the ASAP7 macro models
  (`KL_ASAP7_MACROS`), only with the behavioural RAMs.
- Verilator 5.052 computes `128'(word >> n)` wrongly when `word` is a packed
  two-dimensional array. kl_ratematch_rx uses a flat vector to avoid it.
