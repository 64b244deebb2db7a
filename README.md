# Kingsnake-LDPC

Kingsnake-LDPC is the NAND read-recovery and decoding block of an SSD
controller. You give it a job descriptor for each codeword that you want read.
It issues the flash read to the channel sequencers, takes the raw page back,
decodes it with quasi-cyclic LDPC hard decoders, checks the payload's CRC-32,
writes the corrected payload into buffer memory over AXI4 and returns a
completion that says what happened.

```
 descriptors --> intake / context table --> recovery sequencer ----> flash read requests
                      |                       ^    |    |
                      | profile acquire       |    |    | slot requests, releases
                      v                       |    |    v
 APB --> regs --> profile and LLR tables      |    |  staging (272 slots) <-- flash data
                      | column maps           |    |    |
                      v                       |    v    v
                hard decoders (3 x 256 lanes) <-- dispatch
                      | payloads              | results, verdicts
                      v                       |
                post-decode check: CRC, AXI4 write master, completions --> completions
```

## Features

This release runs a hard read end to end:

- Two builds from one top, `ks_ldpc`: enterprise (`ks_ldpc_ent`: Z up to 256,
  three 256-lane hard decoders, 256 host and 8 member contexts, 272 staging
  slots, 128 dies) and client (`ks_ldpc_cli`: Z up to 128, one 128-lane hard
  decoder, 64 + 4 contexts, 80 slots, 32 dies). Both have the same ports.
- Sixteen QC-LDPC profiles loaded at run time through APB, up to 12 x 152
  circulants with any Z that is a multiple of 16, validated on load, each with a
  use count that refuses a reload while jobs use it.
- Descriptor validation with immediate DESC_ERROR completions.
- Staging in eight banks with three reservation classes, read-tag checks on
  every beat and beat-level interleave of many reads.
- Per-die read queues with round-robin issue, a read timeout, and contexts held
  until a late read has ended.
- Gradient-descent bit-flipping hard decoders with two frame sets each, so load
  and unload overlap decoding.
- CRC-32 check of every decoded payload, an AXI4 write master, and completions
  with status, iterations, corrected bits and syndrome weight.
- Register file with an error log and an interrupt. A C header is in
  `sw/ks_ldpc_regs.h`.

The specification is `doc/interface.rst`. The design review and the tests that
cover its findings are in `doc/design_review.rst`.

## Building and testing

You need Verilator 5.052, slang, Yosys with `read_slang`, Verible, GNU make,
g++ and Python 3 with NumPy. The test command is:

```
make lint elab test
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys elaborates both builds and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | Library tests, the hard decoder testbench, the register header check, the top-level tests on both builds and the mutants admitted to CI |
| `make mutants` | The mutant table of deliberate test bugs |

`python3 dv/gen/gen_cases.py` writes the generated profiles and codewords in
`dv/tests/cases/` again.

## Measured results

Each figure comes from the make target named beside it, on the RTL of this
release. Targets are the requirements' figures.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Corrected payload rate, enterprise build, Z = 256, `kb` = 140, channel latency 50 to 90 us | at least 9 GB/s at about three iterations | 9.61 GB/s, 3.34 iterations on average over all frames (2.96 over frames that converged) | `make test` (top-level `throughput`) |
| Hard decoder cycles per frame, Z = 256, `kb` = 140 | at most 634 at three iterations on average | 464.2 in steady state, 486.0 from the first dispatch, at 2.95 iterations | `make test` (hard decoder `throughput`) |
| Hard decoder cycles per frame, client build, Z = 128 | none stated | 170.7 at 1.93 iterations | `make test` (hard decoder `throughput_128`) |
| Hard decoder alone, ASAP7 slow corner (WC), 2.353 ns, after synthesis only | no negative slack | worst slack +1,128.6 ps, no failing endpoint, 325,370 cells and 44 `fakeregfile_128x64` macros | `make syn-hard-dec` |

The synthesis figure has no placement or wire parasitics. It was taken before
the last change to the column-map invalidate of the hard decoder, which does
not touch a timed path, and the run was not repeated.

Not measured yet, because their units are not built: the soft-decode speed,
the recovery bound and the decoder accuracy target.

## Known issues

Each line is a missing feature, a check not run, or a weakness found by a
probe or a review, with its reason.

- The soft decoder, soft-bit assembler, threshold tracker, the escalation steps
  (history offset, retry table, valley search, soft read, soft decode) and
  stripe rebuild are not built. A failed decode or CRC mismatch completes
  UNCORRECTABLE at once, and a job that names a stripe runs as if it named
  none, so its flash error completes FLASH_ERROR instead of being rebuilt. The
  registers of these units answer with PSLVERR.
- Statistics counters are not built, and their registers answer with PSLVERR.
- The intake's member-context port is tied off in the top, and it carries no
  profile, so a member context cannot yet hold a profile use of its own. The
  stripe unit must add that.
- A read that never returns holds its context until reset, as the
  specification requires. A die that fails this way leaks one context per job.
- The staging read-port ready depends on the request through a bank
  arbiter, across the boundary to the hard decoders. A probe synthesis
  measured about 1.48 ns for the path before placement, which leaves about
  0.85 ns of the clock for wires. It has not been timed after placement.
- Each hard decoder is about 325,000 cells after synthesis, so the enterprise
  build is far past the size the open flow lays out whole. Synthesis of the
  whole design, layout, the gate-level check, coverage and formal proofs are
  not done yet, and the Makefile has no targets for them.
- `make lint elab test` took 12 minutes 42 seconds from a clean clone on an
  8-core machine, over the aim of 10 minutes. The mutant runs take about
  5 minutes of it.
- The address checks of the RAM wrappers and the range checks of the cyclic
  shifter have no reset input, so with random initial state they can fire at
  the first clock edges. The testbenches switch assertions off for the first
  two edges of reset.
- The mutant table has 30 rows, drawn and first run before the table was
  committed. 28 are killed by their tests (`make mutants`, run in `make test`).
  Two survivors are waived without a proof: m09 (a lookup valid reset to one
  in the read timer, argued equivalent from the code) and m24 (the APB read
  data register reset to all ones, seen only before the first read, where
  APB4 leaves PRDATA undefined).
- The reference model predicts the error log entry of a read that ends inside
  the read-timeout window from the completion alone, so it expects
  `ErrReadTimeout` there when the block may log the read's own cause. The
  `release_race` test keeps its reads short to stay out of that window. The
  model is to accept either entry inside the window.
