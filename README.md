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

which runs `make lint`, `make test` and `make elab`. `.ci/run` installs what
they need and calls it. Other targets are `make coverage`, `make formal`,
`make mutants`, `make synth`, `make synth-ecn`, `make pnr` and
`make accuracy`. The tools that run each step and their versions are listed in
`tools/README.rst`.

## Measured results

## Known issues
