# Kingsnake-LDPC

Kingsnake-LDPC is the NAND read-recovery and decoding block of an SSD
controller. You give it a job descriptor for each codeword that you want read.
It issues the flash read to the channel sequencers, takes the raw page back,
decodes it with quasi-cyclic LDPC hard decoders, checks the payload's CRC-32,
writes the corrected payload into buffer memory over AXI4 and returns a
completion that says what happened. A read that fails is escalated inside the
block through a history read, a retry table, a valley search, a soft read with
a layered min-sum soft decoder and, for a codeword in an XOR stripe, a rebuild
from the other members.

```
 descriptors --> intake / context table --> recovery sequencer <--> threshold tracker
                   |  ^ member jobs           ^    |    |  \
                   |  |                       |    |    |   +--> stripe rebuild
                   v  |                       |    |    v           |  ^
 APB --> regs --> profile and LLR tables      |    |  staging (272 slots,  <-- flash data
   statistics       | column maps, lists, LLR |    |  soft-bit assembler)
                    v                         |    v    |
           hard decoders (3 x 256 lanes), soft decoder (128 lanes) <-- dispatch
                    | payloads                | results, verdicts
                    v                         |
   post-decode check: CRC, AXI4 write master, completions --> completions
                    | member payloads --> stripe rebuild
```

## Features

- Two builds from one top, `ks_ldpc`: enterprise (`ks_ldpc_ent`: Z up to 256,
  three 256-lane hard decoders, a 128-lane soft decoder, 256 host and 8 member
  contexts, 272 staging slots, 128 dies) and client (`ks_ldpc_cli`: Z up to
  128, one 128-lane hard decoder, a 32-lane soft decoder, 64 + 4 contexts,
  80 slots, 32 dies). Both have the same ports.
- Sixteen QC-LDPC profiles loaded at run time through APB, up to 12 x 152
  circulants with any Z that is a multiple of 16, validated on load, each with a
  use count that refuses a reload while jobs use it.
- Descriptor validation with immediate DESC_ERROR completions.
- Staging in eight banks with three reservation classes, read-tag checks on
  every beat, beat-level interleave of many reads, registered decoder read
  ports, and a soft-bit assembler that counts three or seven strobes into two
  or three bit-planes as the beats arrive.
- Gradient-descent bit-flipping hard decoders with two frame sets each, so load
  and unload overlap decoding.
- A layered normalized min-sum soft decoder with 6-bit messages, an 8-bit APP,
  compressed check storage, sub-circulant passes when Z exceeds the lanes, an
  APP hazard scoreboard and exact stopping.
- Recovery escalation per context: tracker offsets, history read, retry table,
  valley search scored by syndrome weight or ones balance, soft read and soft
  decode, under a read budget of at most 12 reads, with per-die round-robin
  issue and a per-die limit on contexts in recovery.
- A threshold tracker of 4,096 entries in four ways with LRU replacement.
- XOR stripe rebuild of stripes of up to 32 codewords through member contexts
  that run the full escalation.
- CRC-32 check of every decoded payload, an AXI4 write master, and completions
  with status, step, reads, iterations, corrected bits, final offsets and
  syndrome weight.
- Register file with settings, statistics counters, an error log and an
  interrupt. A C header is in `sw/ks_ldpc_regs.h`.

The specification is `doc/interface.rst`. The design review and the tests that
cover its findings are in `doc/design_review.rst`, the tests in
`doc/test_plan.rst` and the accuracy run in `doc/accuracy.rst`.

## Building and testing

You need Verilator 5.052, slang, Yosys with `read_slang`, Verible, GNU make,
g++ and Python 3 with NumPy. The synthesis targets also need the OpenROAD flow
scripts (`FLOW_HOME`, by default `/opt/orfs/flow`). The test command is:

```
make lint elab test
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys elaborates both builds and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | Library, hard decoder, soft decoder, staging, tracker, stripe, profile and register testbenches, the top-level tests on both builds and the mutants admitted to CI |
| `make mutants` | The mutant table of deliberate test bugs |
| `make soft-speed` | The soft decoder's cycles per iteration alone |
| `make accuracy` | Soft decoder frame errors against a NumPy float model (several hours, outside CI) |
| `make synth` | ASAP7 synthesis and timing of every unit, the client build and the enterprise top (about three hours, outside CI) |
| `make syn-soft-dec`, `make syn-hard-dec-blocks`, `make syn-hard-dec` | One decoder alone |

`python3 dv/gen/gen_cases.py`, `gen_soft_cases.py` and `gen_stripe_cases.py`
write the generated profiles and codewords in `dv/tests/cases/` again.

## Measured results

Each figure comes from the make target named beside it, on the RTL of this
release. Targets are the requirements' figures.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Corrected payload rate, enterprise build, Z = 256, `kb` = 140, channel latency 50 to 90 us | at least 9 GB/s at about three iterations | 10.14 GB/s at 2.89 iterations | `make test` (top-level `throughput`) |
| Soft decoder cycles per layered iteration, Z = 256, 580 circulants, 128 lanes | at most 1,300 | 1,247.4 (1,160 word passes and 87.4 stall and overhead cycles) | `make soft-speed`, also in `make test` |
| Largest read count of a job that needs every step but stripe rebuild | at most 12 | 12 on both builds, 19 of 20 jobs ending by soft decode | `make test` (top-level `recovery_bound`) |
| Soft decoder frame errors against the float model, 2,000 frames at each of three raw BERs | at most 1.5 times | 3.19 at 0.0145, 2.09 at 0.0150, 1.47 at 0.0155 (misses at two BERs, see the known issues) | `make accuracy` |
| Soft read input rate, one seven-strobe plane of 152 beats, with every decoder loading | none stated | 1.000 beats a cycle | `make test` (staging `rate`) |

Synthesis on ASAP7 at the slow corner (WC), timed on data pins at 2.353 ns
(425 MHz) with OpenSTA, after synthesis only, with no placement or wire
parasitics (`make synth`):

| Unit (enterprise) | Cells | Macros | Worst slack |
|---|---|---|---|
| Hard decoder | 327,928 | 44 | +1,187.2 ps |
| Soft decoder | 300,617 | 195 | +281.5 ps |
| Staging with the soft-bit assembler | 241,831 | 183 | +992.1 ps |
| Recovery | 104,402 | 65 | +200.9 ps |
| Tracker | 7,563 | 32 | +368.1 ps |
| Stripe | 20,498 | 8 | +1,043.7 ps |
| Profile | 15,607 | 27 | +735.2 ps |
| Post-decode | 23,152 | 0 | +748.9 ps |
| Intake | 23,533 | 6 | +1,130.5 ps |
| Registers | 28,812 | 0 | +1,202.5 ps |
| Enterprise top, both decoders as black boxes | 452,572 | 321 | +322.5 ps |
| Client build whole | 683,840 | 272 | +371.6 ps |

No endpoint fails. The staging and soft decoder rows were taken before the
last changes to those units and were not rerun. The hard decoder's 332,389
cells with its hierarchy kept split into shifters (94,649), syndrome banks
(85,798), counters (33,822), delta bank (33,734), syndrome row select (21,658)
and the rest (`make syn-hard-dec-blocks`, details in `syn/README.md`).

## Known issues

Each line is a missing feature, a check not run, a missed target or a weakness
found by a probe or a review, with its reason.

- Decoder accuracy misses the requirement at two of the three raw BERs: the
  fixed-point decoder has 3.19 times the float model's frame errors at 0.0145
  and 2.09 times at 0.0150 (1.47 at 0.0155 passes). Other LLR values and scales
  and floor rounding of the normalization were tried on the bit-exact integer
  model and did not reach 1.5 (floor rounding gave 1.95 at 0.0145). One more
  fractional bit of channel value, APP and message met it on 500 frames, but
  it needs 7-bit messages where the requirements fix them at 6 bits, so the
  fixed-point rule is unchanged.
- The accuracy run's RTL decoded all 2,000 frames at 0.0145 but only the first
  1,334 frames at 0.0150 and 667 at 0.0155. The integer model, which agreed
  with the RTL on every frame that both decoded, gives the counts of the rest.
- Layout (`make pnr`), the gate-level check of the synthesized netlist,
  coverage and formal proofs are not done, and the Makefile has no targets for
  them. The synthesis figures have no placement. Recovery's decision is one
  combinational stage with +200.9 ps before placement, the smallest margin of
  any unit.
- The whole enterprise design with its three hard decoders was not
  synthesized, because it would not finish in a working session. The
  enterprise top was timed with the decoders as black boxes, so the paths into
  and out of them are timed only in the decoders' own runs. The staging and
  soft decoder synthesis rows predate the last RTL changes of those units.
- The top-level testbench keeps the design's assertions off for the first two
  clock edges of reset, because the internal reset synchronizer can start at
  its reset value from random initial state and then gives the checks no reset
  edge. The library, hard decoder, register and profile testbenches run with
  the checks on from the start.
- The threshold tracker's lookup and update ready outputs are combinational
  from the other port's valid, not from a flop.
- The soft decoder holds one frame at a time, so its load and unload do not
  overlap decoding. Below Q = 128 its load is limited by APP writes (about 2.7
  cycles a staging row at Z = 48).
- A soft read can wait behind steady first-read traffic when its class reserve
  is below three slots (the reset reserve is eight). A pattern that puts every
  soft beat on the bank of a hard beat's write-back could roughly halve the
  soft input rate; only random interleaving was measured.
- A read that never returns holds its context until reset, as the
  specification requires. A die that fails this way leaks one context per job.
- The per-die wait lists of recovery are flops (about 4,100 bits in the
  enterprise build), and the context entry is about 560 bits wide.
- The top-level scoreboard takes a tracker update to land within 32 cycles of
  its job's completion and a register write to reach its unit within 16
  cycles, because neither is visible at the ports.
- A rebuilt payload that fails its own CRC check can only follow a fault inside
  the block, so `ErrRebuildCrc` is reached only in the stripe unit testbench,
  by a model that reports a wrong CRC outcome.
- The mutant table has 34 rows after two left it because their lines are gone
  (m06, moved by the recovery rewrite, and m32, a dead default removed from the
  tracker's way choice). m04 and m10 point at new line numbers because their
  old text now appears twice in its file. m09 and m24 survive and are waived
  without an eqy proof, which uses both allowed waivers. The other 32 are
  killed by their tests (`make mutants`, run in `make test`). The six rows of
  the soft decoder, tracker and stripe unit were drawn and committed before
  their first run.
- `make lint elab test` took 33 minutes 44 seconds from a clean clone on an
  8-core machine (5,857 checks passed, 0 failed), over the aim of 20 minutes.
  The mutants take about 15 minutes of it, because a top-level row rebuilds
  the whole top.
- The top-level testbench suppresses Verilator lint warnings in its own build
  (`-Wno-lint -Wno-style`); `make lint` checks the RTL separately.
