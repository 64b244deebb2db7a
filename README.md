# Kingsnake-LDPC

Kingsnake-LDPC is the NAND read-recovery and decoding block of an SSD
controller. You give it a job descriptor for each codeword that you want read.
It issues the flash read to the channel sequencers, takes the raw page back,
decodes it with quasi-cyclic LDPC hard decoders, checks the payload's CRC-32,
writes the corrected payload into buffer memory over AXI4 and returns a
completion that says what happened. A read that fails is escalated inside the
block through a history read, a retry table, a valley search, a soft read with
a layered min-sum soft decoder and, for a codeword in an XOR stripe, a rebuild
from the other members. For the program path, you give it a program
descriptor, and it reads the data part from buffer memory, encodes the
codeword and hands it to the channel sequencers. Beside the read path, a
media health monitor counts the senses of every block and scores every
decode outcome, and it asks you for a background refresh of a block that is
losing margin. An LLR adaptation unit counts the soft indices of every
soft-decoded payload that passed its CRC and rewrites the LLR sets of the
profiles that you select from those statistics.

This is version 1.3 of both builds, and its `VERSION` register reads 1.3
(0x00010003). It adds the LLR adaptation unit to version 1.2, which added the
media health monitor to version 1.1, which added the LDPC encoder of the
program path to release 1.0.
Every feature below is built and runs at the top level of both builds. What
was not run or not met is in the known-issues list at the end.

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

 program descriptors --> encoder: AXI4 reads, CRC, column gearbox, --> program requests
                         accumulator, parity solver, two-codeword     and planes
                         buffer (profiles and column maps shared)  --> program completions

 flash requests, completions,  --> media health monitor: event FIFOs, --> refresh requests
 member finishes                   score, health table, request queue
 HEALTH_ERASE writes ------------> monitor and threshold tracker (erase walk)

 soft decoder dispatch, staging --> LLR adaptation: index buffer, counts, --> LLR set writes
 reads, payload; verdicts           verdict queue, bins, update engine        to the profile unit
```

| Interface | Direction | Carries |
|---|---|---|
| Job descriptors, completions | in, out, valid-ready | `desc_t`, `cpl_t` |
| APB4 slave | in | 32-bit registers, `sw/ks_ldpc_regs.h` |
| AXI4 master, write channels | out | corrected payloads, 256-bit data |
| Flash read requests, flash data | out valid-ready, in AXI4-Stream | `flash_req_t`, 256-bit beats tagged with `flash_user_t` |
| Program descriptors, program completions | in, out, valid-ready | `prog_desc_t`, `prog_cpl_t` |
| AXI4 master, read channels | out | data parts of program jobs, 256-bit data |
| Program requests, program data | out valid-ready, out AXI4-Stream | `prog_req_t`, codeword planes |
| Refresh requests | out, valid-ready | `refresh_req_t` |
| Interrupt | out | level |

## Features

- Two builds from one top, `ks_ldpc`: enterprise (`ks_ldpc_ent`: Z up to 256,
  three 256-lane hard decoders, a 128-lane soft decoder, 256 host and 8 member
  contexts, 272 staging slots, 128 dies) and client (`ks_ldpc_cli`: Z up to
  128, one 128-lane hard decoder, a 32-lane soft decoder, 64 + 4 contexts,
  80 slots, 32 dies). Both have the same ports.
- Sixteen QC-LDPC profiles loaded at run time through APB, up to 12 x 152
  circulants with any Z that is a multiple of 16 from 32 to the build's
  largest (256 or 128), validated on load, each with a use count that refuses
  a reload while jobs use it.
- An LLR table of 5-bit channel values indexed by profile, page type,
  retention bucket, strobe count and soft index.
- Descriptor validation with immediate DESC_ERROR completions, and
  completions that leave in the order in which jobs finish, each carrying its
  descriptor's tag.
- Staging in eight banks with three reservation classes, read-tag checks on
  every beat, beat-level interleave of many reads, registered decoder read
  ports, and a soft-bit assembler that counts three or seven strobes into two
  or three bit-planes as the beats arrive.
- Gradient-descent bit-flipping hard decoders with two frame sets each, so load
  and unload overlap decoding. A frame whose flips repeat those of the
  iteration before ends at once with the result that its iteration limit
  gives.
- A layered normalized min-sum soft decoder with 6-bit messages, a 10-bit APP
  that takes the channel values times four, compressed check storage,
  sub-circulant passes when Z exceeds the lanes, an APP hazard scoreboard,
  exact stopping and a processing order of its own within each block row,
  set from the code when the circulant list is copied, so the order in
  which software loads a row changes neither results nor speed.
- Recovery escalation per context: tracker offsets, history read, retry table,
  valley search scored by syndrome weight or ones balance, soft read and soft
  decode, under a read budget of at most 12 reads, with per-die round-robin
  issue and a per-die limit on contexts in recovery.
- A threshold tracker of 4,096 entries in four ways with LRU replacement,
  and an erase walk that removes every entry of an erased block.
- XOR stripe rebuild of stripes of up to 32 codewords through member contexts
  that run the full escalation.
- Erased-page detection on the first read (at most `ERASED_THRESH` zeros),
  CRC-32 check of every decoded payload, an AXI4 write master, and completions
  with status, step, reads, iterations, corrected bits, final offsets and
  syndrome weight.
- Register file with settings, statistics counters, an error log and an
  interrupt. A C header is in `sw/ks_ldpc_regs.h`.
- An LDPC encoder for the program path. It takes any valid profile whose
  parity part has the dual-diagonal structure of the specification
  (`PROF_ENCODABLE`), reads the data part over AXI4 in bursts of up to 16
  beats, appends its CRC-32, and sends a program request and the codeword's
  plane to the channel sequencers in descriptor order. A codeword whose read
  returns an error is dropped whole and completes READ_ERROR. It encodes a
  Z = 256, 140-column codeword in 168.0 cycles (target 211, 9 GB/s),
  measured by `make test` (top-level `program_throughput`).
- A media health monitor (`ks_health`). It adds each flash read's strobe
  count to its block's sense count in a table of 4,096 entries in four ways
  (1,024 in the client build), where a new entry starts from its set's floor,
  so a stored count is never below the block's true count. It scores each
  decode outcome from its step, corrected bits, iterations, negative offsets
  and status. A count or score that reaches its threshold sends a
  READ_DISTURB or RETENTION request on the refresh port through a queue of
  16, and a request that finds the queue full waits in its entry until a
  walk of the table sends it. A `HEALTH_ERASE` write removes the block's
  entry and makes the tracker drop the block's stale offsets. The read path
  never waits on the refresh port.
- An LLR adaptation unit (`ks_adapt`). For every converged soft-decoded host
  frame of a profile in `ADAPT_MASK` whose payload was written with a
  matching CRC, it counts the payload bits of each soft index and those
  decoded as 1, in 24-bit saturating bins of 128 keys (media group, page
  type, retention bucket, strobe set). Once a key holds 2^`ADAPT_WINDOW`
  counted bits, it computes each index's channel value from the bins with
  an exact integer rule, scaled by `ADAPT_GAIN` and clipped to -15 to +15,
  writes the set of every masked profile of the key's media group, and
  halves or clears the key's bins. Frames pair with their verdicts by
  context, and a counted frame's payload waits for one of four queue
  entries through a registered credit, so no frame is skipped. It never
  changes a decode in flight. Its registers are `ADAPT_CTRL`,
  `ADAPT_STATUS`, `ADAPT_MASK`, `ADAPT_GROUPS`, `ADAPT_WINDOW`, `ADAPT_MIN`,
  `ADAPT_GAIN` and the bin window `ADAPT_BIN_ADDR` and `ADAPT_BIN_DATA`
  (0x180 to 0x1A4), with the statistics `STAT_ADAPT_FRAMES`,
  `STAT_ADAPT_DROPPED` and `STAT_ADAPT_UPDATES` and `CAP2.ADAPT`.

The specification is `doc/interface.rst`. The design review and the tests that
cover its findings are in `doc/design_review.rst`, the tests in
`doc/test_plan.rst` and the accuracy run in `doc/accuracy.rst`.

## Building and testing

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
Yices and `yosys-abc`, Verible, ccache, GNU make, g++ and Python 3 with NumPy.
The synthesis, layout and gate-level targets also need the OpenROAD flow
scripts (`FLOW_HOME`, by default `/opt/orfs/flow`) and Icarus Verilog 13. The
test command is:

```
make lint elab test coverage formal mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verible format check of every RTL file (flags in `.verible-format`, `make format` applies them), then Verilator `-Wall` and slang on both builds, and Verilator `-Wall` of the health monitor, the LLR adaptation unit and the soft decoder alone |
| `make elab` | Yosys elaborates both builds and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | Library, hard decoder, soft decoder, staging, tracker, health monitor, LLR adaptation, stripe, profile, register, read-timeout, recovery finish queue, recovery sequencer, encoder and encoder datapath testbenches and the top-level tests on both builds, each built once with line and user coverage |
| `make coverage` | Merges and checks the coverage data of the last `make test`: 90% of the lines and of the branches of `rtl/` in each build, every cover point of the test plan, and no missing or stale data |
| `make formal` | SymbiYosys proofs of the FIFO, the round-robin arbiter, the staging slot pool, the intake context table, the soft decoder's APP scoreboard, the encoder's codeword buffer and output order, the health table with its refresh queue, and the adaptation unit's verdict queue, frame tracker and payload credit at small sizes |
| `make mutants` | The mutant table of deliberate test bugs, each row on the smallest testbench that catches it |
| `make soft-speed` | The soft decoder's cycles per iteration alone |
| `make accuracy` | Soft decoder frame errors against a NumPy float model, every frame decoded by the RTL (about an hour on 8 cores, outside CI) |
| `make synth`, `make syn-<unit>` | ASAP7 synthesis and timing of every unit, the client build and the enterprise top, or of one unit of `syn/flow/units.txt` (hours, outside CI) |
| `make syn-ent`, `make syn-ent-link` | The enterprise build timed whole, with the unit netlists linked into the top (outside CI) |
| `make gate` | Synthesizes a reduced build of the whole top, checks in Icarus Verilog that its netlist leaves reset from X with every control output known, and runs the top-level tests `clean` and `health_disturb` on the netlist (about an hour, outside CI) |
| `make pnr`, `make pnr-report` | ASAP7 layout of the full-size units and recovery's event pipeline (`PNR_UNITS`), one at a time, and the table of their results (hours, outside CI) |
| `make pnr-count` | Cell and macro counts of every row of `syn/pnr/units.txt` from the flow's synthesis step alone, before layout (outside CI) |

`python3 dv/gen/gen_cases.py`, `gen_soft_cases.py`, `gen_stripe_cases.py` and
`gen_enc_cases.py` write the generated profiles and codewords in
`dv/tests/cases/` again.

## Measured results

Each figure comes from the make target named beside it. The RTL of this
release is that of d21f18a with three later changes: the checks of the build
wrappers (49b42f0), a fix of the soft decoder's circulant list copy
(cdc8e6c), and the tracker's registered line macro inputs (19cbc71 and
217a5de). Version 1.1 adds the program path: the encoder (`rtl/enc`), the
profile unit's encodable check and second client, the register file's
program counters and the top's program ports, and 58e5cf4 makes the
encoder's intake count each program job until its completion leaves the
port. Version 1.2 adds the media health monitor (`rtl/health`), the
tracker's erase queue and walk, the health registers, the taps in recovery
and post-decode, and the refresh port of the top. Version 1.3 adds the LLR
adaptation unit (`rtl/adapt`), the profile unit's set write port, the soft
decoder's payload credit, the adaptation registers and statistics, and the
taps in the top. Since then a context takes its read sequence number when
its read is issued (77b9307) and the soft decoder sets its own order within
each block row (040c383). A figure taken on an earlier commit names that commit. The wrapper
checks add no logic. The soft decoder, the tracker, the encoder and the
enterprise build were synthesized again after their changes, and the
tracker and the encoder's intake stage laid out again. Targets are the
requirements' figures. The first four rows are the requirements' four
targets.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Corrected payload rate, enterprise build, Z = 256, `kb` = 140, channel latency 50 to 90 us | at least 9 GB/s at about three iterations | at least 9.602 GB/s over five seeds (seed 231, at 3.11 iterations; 10.177 GB/s on seed 131), on fbc3cfe and again on 969b491, each seed's figure in `doc/test_plan.rst` | `make test` (top-level `throughput` and `throughput_2` to `throughput_5`, which fail below 9 GB/s or 3.0 iterations) |
| Soft decoder cycles per layered iteration, Z = 256, 580 circulants, 128 lanes, any load order | at most 1,300 | on 040c383, in `make soft-speed`: 1,223.1 on `ent_z256` (1,160 word passes and 63.1 stall and overhead cycles), 1,228.5 on `ent_z256` loaded in the adverse order, 1,243.7 on a random code loaded in random and in ascending order | `make test` (soft decoder `speed`, `speed_adverse`, `speed_random` and `speed_ascending`, which fail above 1,300), `make soft-speed` |
| Largest read count of a job that needs every step but stripe rebuild | at most 12 | On 0c73486 and again on 217a5de, 12 on both builds and on each of seeds 141, 241 and 341, all 20 jobs OK on seed 141; on seeds 241 and 341 one and two jobs end UNCORRECTABLE after 10 reads (see known issues) | `make test` (top-level `recovery_bound`, `recovery_bound_2`, `recovery_bound_3`) |
| Soft decoder frame errors against the float model, 2,000 frames at each of three raw BERs | at most 1.5 times | 1.27 at 0.0145, 1.12 at 0.0150, 1.10 at 0.0155, every frame decoded by the RTL, on 8bc42c0 | `make accuracy` |
| Encoder cycles per codeword, enterprise build, Z = 256, `kb` = 140, `mb` = 12, payload columns of degree 4, read latency 200 cycles, no backpressure | at most 211 (9 GB/s) | 168.0 on one profile and 168.0 on two profiles in turn, on c04ed6d and again on 3e1be89 | `make test` (top-level `program_throughput` and encoder `throughput`, `throughput2`, which fail above 211) |
| Soft read input rate, one seven-strobe plane of 152 beats, with every decoder loading | none stated | 1.000 beats a cycle | `make test` (staging `rate`, which fails below 1.0) |
| Soft-plane input rate with hard reads interleaved (hard beats beside 0.888 of the offered soft-plane beats) | none stated (the test fails below 0.9) | 0.941, on 0c73486 | `make test` (top-level `soft_rate`) |
| Corrected payload rate as above, with the health monitor enabled and the refresh port held low | at least 9 GB/s (the read path unchanged) | at least 9.693 GB/s over five seeds (seed 432; 9.791 GB/s on seed 132), on fbc3cfe and again on 969b491 | `make test` (top-level `throughput_health` and `throughput_health_2` to `throughput_health_5`) |
| Corrected payload rate as above, with the LLR adaptation unit enabled for every profile | at least 9 GB/s | 10.009 GB/s at 3.17 iterations on seed 133, on 0bd38c2 and again on 969b491 | `make test` (top-level `throughput_adapt`) |
| Line and branch coverage of `rtl/` | at least 90% each | enterprise 99.88% of lines, 99.83% of branches; client 99.91%, 99.83%; every named cover point of the test plan hit, on f81c314 | `make coverage` |
| Formal proofs at small sizes | every proof decided | 20 of 20 decided: 19 proved unbounded and the health table's cover run reached its 13 covers, four at a time, the longest (`health_table_cover`) in 173 s, in the clean-clone CI run on f81c314 | `make formal` |
| Mutant rows (one-line RTL faults) | each killed or proved equivalent, at most two waived | 42 rows: 40 killed (among them m44 to m46 of the adaptation unit), m24 and m38 waived, on f81c314 | `make mutants` |
| Gate-level check, reduced build (Z up to 64, one hard decoder, 32 soft lanes, 16 + 4 contexts, 32 slots, 16 dies, 16 health sets; 665,298 cells, 212 macros) | leaves reset from X with every control output known, and passes one top-level test | on 8fdd630, reset check passed in Icarus (all 17 control outputs known from the third cycle of reset, the refresh and program ports included), `clean` passed (24 of 24 jobs OK) and `health_disturb` passed (one READ_DISTURB request, count 8) | `make gate` |

The `make test` tests behind the rows taken on earlier commits pass in the
`make test` of this release's clean-clone CI run, each against its own limit,
except `recovery_bound_2` and `recovery_bound_3`, and `recovery_bound` on
the client build (see known issues). The
figures in those rows were taken on the commits named.

The accuracy figures were taken with `SOFT_CTRL` at N = 11, its reset value,
for both the RTL and the float model, whose best factor on the curve frames is
11 / 16 (`doc/accuracy.rst`). `make accuracy` was not rerun on this release's
RTL, and the soft decoder has changed since 8bc42c0 (registered APP
addresses, no APP saturation, the RAM FIFO address copies and an unload
step). The soft decoder suite of `make test`, which checks every result and
payload bit-exact against the reference model, passes on both builds.

Synthesis on ASAP7 at the slow corner (WC), timed on data pins at 2.353 ns
(425 MHz) with OpenSTA, after synthesis only, with no placement or wire
parasitics:

| Unit (enterprise) | Cells | Macros | Worst slack | Make target | Taken on |
|---|---|---|---|---|---|
| Hard decoder, with the early end of two-word cycles | 329,486 | 52 | +1,149.2 ps | `make syn-hard-dec` | fbc3cfe |
| Soft decoder | 316,249 | 215 | +816.2 ps | `make syn-ent` (its `soft_dec` row, as in `make syn-soft-dec`) | e0413a1 |
| Soft decoder, with the payload credit | 317,110 | 215 | +733.0 ps | `make syn-soft-dec` | 628e1cd |
| Soft decoder, with its own order within each block row | 353,515 | 215 | +734.5 ps | `make syn-soft-dec` | 040c383 |
| Staging with the soft-bit assembler | 251,422 | 183 | +932.5 ps | `make syn-staging`, `make syn-ent` | 63e2a54, e0413a1 |
| Recovery, with the member finish's health mark | 106,777 | 65 | +327.8 ps | `make syn-recovery` | e057b83 |
| Recovery, with the read number taken at issue | 105,451 | 65 | +366.3 ps | `make syn-recovery` | 77b9307 |
| Tracker | 8,878 | 32 | +1,038.4 ps | `make syn-tracker` | 217a5de |
| Tracker with the erase queue and walk, on the shared banked line memory (`ks_ram_banked`) | 14,335 | 32 | +870.9 ps | `make syn-tracker` | 23ada26 |
| Media health monitor (`ks_health`, 1,024 sets), on the shared banked line memory | 29,145 | 32 | +1,193.8 ps | `make syn-health` | 23ada26 |
| Stripe | 19,662 | 8 | +1,090.5 ps | `make syn-stripe` | e79d039 |
| Profile, with the encoder's acquire and map ports | 19,520 | 27 | +802.2 ps | `make syn-profile` | 557df57 |
| Profile, with the adaptation unit's set write port | 19,437 | 27 | +629.2 ps | `make syn-profile` | 628e1cd |
| LLR adaptation unit (`ks_adapt`) | 54,296 | 9 | +775.5 ps | `make syn-adapt` | 13860f4 |
| Post-decode, with each completion's die, row and page type | 24,438 | 0 | +699.1 ps | `make syn-postdec` | e057b83 |
| Intake | 23,665 | 6 | +1,113.3 ps | `make syn-intake` | e79d039 |
| Registers, with the health registers | 34,430 | 0 | +933.5 ps | `make syn-regs` | 0edb200 |
| Registers, with the adaptation registers | 34,328 | 0 | +933.5 ps | `make syn-regs` | 12d6784 |
| Encoder | 165,737 | 31 | +983.4 ps | `make syn-enc` | 58e5cf4 |
| Enterprise top with the encoder and the health monitor, decoders, staging and recovery as black boxes | 322,611 | 136 | +536.7 ps | `make syn-ent` (its `enterprise_bb` row) | afb66e0 |
| Enterprise build whole, version 1.2 with the monitor, unit netlists linked into the top | 1,980,843 | 731 | +536.7 ps | `make syn-ent` (units and link in one run) | afb66e0 |
| Client build whole, version 1.2 with the monitor | 853,749 | 314 | +498.2 ps | `make syn-client` | afb66e0 |
| Enterprise top with the encoder, the health monitor and the LLR adaptation unit, decoders, staging and recovery as black boxes | 378,752 | 145 | +99.7 ps | `make syn-ent` (its `enterprise_bb` row) | 1999f1d |
| Enterprise build whole, version 1.3 with the LLR adaptation unit, unit netlists linked into the top | 2,042,519 | 764 | +99.7 ps | `make syn-ent` (units and link in one run) | 1999f1d |

The RTL of every unit but the tracker is the same on 8a1eb0a, e79d039 and
63e2a54 except for the RAM branch of `ks_fifo`, which the 8a1eb0a units do
not use. The RTL of 58e5cf4 is this release's. It differs from e0413a1 only
in the encoder, whose intake now counts each program job until its
completion leaves the port. On e0413a1 `make syn-ent` synthesized the hard
decoder, soft decoder, staging, recovery and the enterprise top again
(three at a time, `KS_SYN_JOBS=3`): the hard decoder, staging, recovery and
top rows came out as before, and the soft decoder row changed with the fix
of its circulant list copy. On 58e5cf4 the top with black boxes was
synthesized again and linked with those unit netlists, whose RTL 58e5cf4
does not change. The linked enterprise run times every path between the top
with the encoder, the three hard decoders, the soft decoder, staging and
recovery in one OpenSTA run. On 58e5cf4 its worst path was the profile list
address in the top (+424.8 ps), and none of its ten worst start and end
pairs crossed a unit boundary. Details are in `syn/README.md`.

On afb66e0, the RTL of version 1.2 with the shared banked line memory,
`make syn-ent` synthesized the hard decoder, soft decoder, staging,
recovery and the enterprise top with the monitor again and linked them.
The four units came out as on e0413a1. The linked run's worst path is
again the profile list address into its macro in the top (+536.7 ps), the
next runs inside recovery (+773.6 ps), and none of its ten worst paths
crosses a unit boundary. The hard decoder's early end of two-word cycles
(fbc3cfe) came after this run, so the linked build holds the hard decoder
before it, and that decoder is timed alone in its own row.

For version 1.2 the monitor, the tracker, recovery, post-decode and the
registers were synthesized again on the commits named. The client build
was synthesized whole on afb66e0, after the enterprise runs and with no
layout beside it. Its worst path is the same profile list address
(+498.2 ps), and the next runs inside recovery (+904.1 ps).

On 1999f1d, the RTL of version 1.3, `make syn-ent` synthesized the four
units and the enterprise top with the adaptation unit again and linked
them. The units came out as in their own rows. The worst path of the top
and of the linked build is again the profile list address, from the open
profile register (`open_profile_q`) into an address pin of the list's
macro, but at +99.7 ps, under the +350 ps that a unit must keep before
placement. Two unbuffered nets at its end, an inverter driving 23 loads
and an AO21 driving 15 macro pins, take 1,035 ps of it, and placement
would buffer them. Even so, the address logic ahead of them grew with the
profile's set write port (the profile alone went from +802.2 ps to
+629.2 ps), and the path has to be shortened in the RTL. The next worst
path is +733.0 ps inside the soft decoder, and the adaptation unit's worst
in the top is +903.5 ps.

Layout on ASAP7 at 2.353 ns, timed at WC and BC after extraction
(`make pnr`, `make pnr-report`, details in `syn/pnr/README.md`). Every run
times the ports from a flip-flop at the unit's mean clock insertion delay.
The runs of this release also take the hold budget that composes between
units: every input may change 30 ps after the clock and every output must
hold for 30 ps, inputs are driven by a `BUFx2_ASAP7_75t_R` and outputs carry
2.5 fF. These runs took it:

| Unit | Commit | Cells | Routed nets | Router DRC | Setup WNS WC / BC | Hold WNS WC / BC | Result |
|---|---|---|---|---|---|---|---|
| Recovery event pipeline (`ks_recovery_core`, 20 contexts), read number taken at issue | 2b62f38 | 17,601 | 19,485 of 19,485 | 0 | +29.9 / +627.5 ps | +44.2 / +15.2 ps | pass |
| Encoder fetch stage (`ks_enc_fetch`, with its input FIFO) | 273da8d | 6,528 | 7,338 of 7,338 | 0 | +889.0 / +1,285.9 ps | +31.5 / +0.7 ps | pass |
| Encoder intake stage (`ks_enc_intake`) | 273da8d | 11,293 | 11,361 of 11,361 | 0 | +890.9 / +1,304.8 ps | +19.4 / +21.9 ps | pass |
| Intake, full size, first attempt | 273da8d | 24,339 | 24,687 of 24,687 | 0 | +663.2 / +1,152.7 ps | +45.1 / -4.6 ps | fail |

The earlier runs below took a minimum delay of +117.65 ps (5 percent of the
period) on every input and every output. An output minimum of that sign is
met by any output, while every input assumed 117.65 ps that no output was
made to give, so their hold sign-off does not cover the paths between
units. Setup and the hold of paths inside each unit are as given:

| Unit | Commit | Cells | Routed nets | Router DRC | Setup WNS WC / BC | Hold WNS WC / BC | Result |
|---|---|---|---|---|---|---|---|
| Recovery event pipeline (`ks_recovery_core`, 20 contexts) | 63e2a54 | 18,785 | 20,664 of 20,664 | 0 | +17.9 / +610.8 ps | +61.9 / +2.3 ps | pass |
| Recovery event pipeline (`ks_recovery_core`, 20 contexts), with the health taps | 12d6784 | 18,571 | 20,446 of 20,446 | 0 | +16.2 / +638.4 ps | +48.8 / +9.2 ps | pass |
| Post-decode, full size | 1e5e292 | 24,692 | 26,123 of 26,123 | 0 | +460.1 / +1,092.0 ps | +68.0 / +30.7 ps | pass |
| Post-decode, full size, with the health taps | 12d6784 | 26,016 | 27,467 of 27,467 | 0 | +389.1 / +1,060.3 ps | +60.2 / +26.7 ps | pass |
| Stripe, full size | 10b536e | 20,698 | 21,724 of 21,724 | 0 | +578.3 / +1,197.3 ps | +81.4 / +14.1 ps | pass |
| Tracker, full size, third attempt | 217a5de | 14,747 | 16,680 of 16,680 | 0 | +487.9 / +1,194.4 ps | +69.6 / +1.0 ps | pass |
| Tracker, full size, with the erase queue and walk | 45669e7 | 19,367 | 21,301 of 21,301 | 0 | +489.6 / +1,130.2 ps | +67.2 / +15.0 ps | pass |
| Tracker, full size, on the shared banked line memory | 12d6784 | 18,554 | 20,475 of 20,475 | 0 | +453.2 / +1,074.9 ps | +65.9 / +25.2 ps | pass |
| Media health monitor, 1,024 sets, first attempt (macros 4 um apart) | d378a2a | not reported | not routed | 10,974 after the first pass | not reached | not reached | stopped when the router ran out of memory |
| Media health monitor, 1,024 sets, second attempt (macros 12 um apart) | 3d3888b | 34,030 | 36,197 of 36,197 | 0 | +661.2 / +1,257.5 ps | +57.8 / +26.2 ps | pass |
| Media health monitor, 1,024 sets, on the shared banked line memory | e6b501d | 32,635 | 34,798 of 34,798 | 0 | +578.2 / +1,271.0 ps | +57.2 / +21.2 ps | pass |
| Registers, full size | 548bcf3 | 33,187 | 33,389 of 33,389 | 0 | +620.3 / +1,311.1 ps | +80.7 / +30.0 ps | pass |
| Registers, full size, with the health registers | cdc536a | 36,443 | 36,657 of 36,657 | 0 | +674.1 / +908.0 ps | +83.7 / +37.9 ps | pass |
| Profile, full size | 88b9eb3 | 15,607 before layout | not routed | not reached | +16.17 ps WC after global route | -10.98 ps BC after global route | stopped in detailed routing |
| Profile, full size, with the encoder's ports, third attempt | 548bcf3 | 24,979 | 25,714 of 25,714 | 0 | -286.9 / +587.3 ps | +74.1 / +11.6 ps | fail |
| Profile, full size, with the encoder's ports, fourth attempt (macros 12 um apart) | ccc9ee2 | 24,888 | 25,586 of 25,586 | 0 | +184.8 / +747.7 ps | +65.2 / +21.1 ps | pass |
| Intake, full size | 1402f79 | 24,264 | 24,611 of 24,611 | 0 | +679.5 / +1,126.7 ps | +80.5 / +4.9 ps | pass |
| Encoder fetch stage (`ks_enc_fetch`, with its input FIFO) | 1402f79 | 6,408 | 7,221 of 7,221 | 0 | +891.1 / +1,282.1 ps | +64.6 / +6.1 ps | pass |
| Encoder intake stage (`ks_enc_intake`) | 58e5cf4 | 11,296 | 11,368 of 11,368 | 0 | +797.6 / +1,246.4 ps | +99.5 / +44.1 ps | pass |
| Encoder CRC stage (`ks_enc_crc`) | 548bcf3 | 18,969 before layout | not laid out | not run | +168.5 ps WC before placement | not timed | not laid out |

The tracker's first two attempts with this port rule, on its RTL before
19cbc71, missed setup at WC by 40.1 ps (63e2a54) and 30.2 ps (10b536e) on
paths into its line macros, whose clocks arrive 100 to 250 ps after the
flip-flops. Its third attempt drives every line macro input from a flop.
The tracker and intake also passed in an earlier round of `make pnr`, with
every port delay counted from the clock edge (tracker +32.8 ps WC setup on RTL
before 67d0caa, intake +810.6 ps on d137a4c, both routed and DRC clean), and
the intake passes again with this port rule on its first attempt.
The registers passed on their first attempt. The profile's third attempt
missed setup at WC by 286.9 ps from the list RAM's row select through the
read select of its 15 macros, which sat side by side with no cell row
between them, and its fourth attempt, on the same RTL with the macros 12 um
apart in a core at 30% utilization, passes. The profile, register and
encoder rows of the table hold the RTL of this release: no commit after
548bcf3 changes RTL but the encoder's intake and completion queue
(58e5cf4). The encoder (165,737 cells in `make syn-enc`) is laid out as its
fetch and intake stages, where eight of its ten worst synthesis paths end,
and both pass on their first attempt. The intake stage passed on 1402f79
too, before its open job count (+943.8 ps WC setup, +45.0 ps BC hold).
Its CRC stage, where the other two end, was not laid out, because on its own its job input reaches
its ready outputs through both port budgets with +168.5 ps before placement,
less than the units above lost on their way to a routed block (see
`syn/pnr/README.md`). The
soft decoder has no sub-block that holds its worst paths under 40,000
cells, and the hard decoder and staging, each with more than 900 ps to spare
before placement, are not laid out.

In short, post-decode, stripe, the tracker, the health monitor, intake, the
registers and the profile are laid out whole. Recovery is laid out as its event pipeline at 20
contexts, because the whole unit is 105,739 cells, and the encoder as its
fetch and intake stages, because it is 165,737 cells. The soft decoder, the
hard decoder and staging are not laid out, for the reasons above.

## Known issues

Each line is a missing feature, a check not run, a missed target or a weakness
found by a probe or a review, with its reason.

- Soft-decoder lane power gating is not built. It is later work of the
  requirements that this version does not take up, because the later
  features are built one at a time.
- Joint decoding of codewords that share a wordline is not built either. It
  is also later work of the requirements, left out of this version because
  the later features are built one at a time.
- The LLR adaptation unit is 54,296 cells after synthesis (`make syn-adapt`),
  more than the 40,000 cells that a unit may have to be laid out whole, so
  it was not laid out. Its 16 population counts of 256 bits hold most of
  its cells, and no reduced size was laid out either.
- The enterprise build with the LLR adaptation unit misses the +350 ps
  that the project keeps before placement: `make syn-ent` on 1999f1d gives
  +99.7 ps, on the profile list address into its macro in the top (it was
  +536.7 ps in version 1.2). About 1 ns of the path is two unbuffered nets
  to 23 and 15 loads, but the address logic also grew with the profile's
  set write port, and no RTL change for it is made in this release. The
  client build was not synthesized whole with the adaptation unit. The
  register file with the adaptation registers was synthesized
  (`make syn-regs`, 12d6784) but not laid out again, the profile was not
  laid out again with its set write port, and neither `make gate` nor
  `make accuracy` was run on the RTL of version 1.3.
- The adaptation unit's proofs (`adapt_queue`, `adapt_frame` and
  `adapt_credit`) cover the verdict queue, the frame tracker and the two
  joined with the counts, but not the bins, and only at small sizes with
  the index buffer's data left free. The credit comes back two cycles after
  an entry is freed and every open finds a free entry, because a soft
  frame's result comes at least three cycles after its dispatch. How long a
  passed frame waits for its add depends on the bins, which the proofs
  leave free. The credit can fall in the middle of a counted frame's
  payload when that frame took the last entry, which the specification
  allows because the soft decoder reads the credit only at a payload's
  start.
- A frame's counts reach its queue entry four cycles after its last payload
  beat, and the queue matches a verdict three cycles after its handshake,
  so a verdict may come two cycles after that beat. The post-decode check's
  quickest verdict comes four cycles after it (write queue, write response,
  response queue, verdict register), which leaves two cycles of margin. The
  unit asserts that the counts are in before the match
  (`counts_before_verdict_a`), the proofs `adapt_queue` and `adapt_credit`
  allow a verdict two cycles after the last beat (`adapt_credit` with the
  real count pipeline), and the unit test `verdict_gap` runs at that limit.
  No proof covers the post-decode check's side of the contract.
- A passed frame's add comes three cycles after its verdict and the update
  starts three cycles after the add, so for three cycles the status reads
  `QUEUE` = 0 and `UPDATE` = 0 although an update is about to start.
  Software that polls the two bits for an idle unit must read them twice,
  more than three cycles apart.
- The queue pairs a verdict with a frame by context, so no verdict of a
  context may be on its way to the match when a frame of that context opens
  an entry, and a context waiting for its verdict gets no second one while
  the first is in the delay stages. Recovery's timing keeps them far apart.
  The queue asserts both in simulation (`open_no_verdict_a`,
  `verdict_finds_entry_a`), and `adapt_credit` proves the first from its
  dispatch rule but takes the second as an assumption.
- The update rule takes its class totals from the decoded payload, so
  payloads of only zeros or only ones lean every index towards the other
  value (h_i = 1,000 and T = 4,096 give d_i = -33, which is -2 at a gain of
  1.0). Nothing in the block scrambles the data, so the rule is sound only
  for scrambled payloads, as the specification's update rule section says.
  A minimum of each class before an update writes would remove this, and
  is not built.
- The frame tag of the adaptation unit is the context alone, without the
  read sequence number, because the post-decode verdict carries only the
  context and no context has two soft frames between dispatch and verdict.
  The unit asserts that no two queue entries hold the same context.
- The top-level `throughput_adapt` test measures the read rate with the
  adaptation unit enabled for every profile (10.009 GB/s at 3.17 iterations
  on seed 133, `make test`), but on that seed every soft frame that the
  unit counted failed to converge (3 dropped, none added), so no counted
  payload waited for the credit there. The soft decoder `speed` test holds
  the credit high, as the unit does for a frame that is not counted or
  while a queue entry is free. The credit only holds the start of a
  payload, so it does not change the cycles of an iteration.

- A stripe member's decode event is not seen at the ports, so the top-level
  model takes it from the wires between recovery and the monitor
  (`health_mdec_*`) in RTL runs. A gate-level build has no such wires, so
  `health_stripe` fails there at once. `health_disturb`, which reads one
  block up to a READ_DISTURB request and checks it at the refresh port,
  needs no such wire and passes on the netlist in `make gate` (8fdd630).
- The media health monitor passed layout on its second attempt (3d3888b,
  the RTL of this release), with its 32 macros 12 um apart. The first
  attempt, with the macros 4 um apart, left 10,974 routing violations after
  the first pass of detailed routing, and its router was stopped by the
  kernel at 18 GB. The second attempt's router held about 15 GB, so it
  cannot run beside a build of the top-level testbench on this machine. On
  the shared banked line memory (`rtl/lib/ks_ram_banked.sv`) the monitor
  passed layout on its first attempt (`make pnr PNR_UNITS=health`, e6b501d,
  +578.2 ps of setup at WC and +21.2 ps of hold at BC), with its router at
  19.5 GB. The register file, post-decode, recovery's event pipeline and the
  tracker on the banked memory were laid out again with the health registers
  and taps, and each passes.
- The health table's proof (`health_table`, two sets, k-induction of depth
  4) takes the set memory's read-after-write (`ram_read_a`) as given, because
  the proof cannot name the memory's words, and every health unit run checks
  it in simulation. Its helper invariants are checked by the proof only.
- The top-level health tests do not cover a tracker update of an erased
  block during the walk, a score saturated at 0xFFFF, thresholds written
  under traffic, a WRITE_ERROR decode event or the erase of a block whose
  request is pending. The health unit testbench covers the last four.
- A refresh request kept pending and sent later by the walk carries a score
  of 0, because the table keeps no scores.
- The health monitor, the LLR adaptation unit and the soft decoder are
  linted alone with `UNUSEDPARAM` waived for `rtl/ks_pkg.sv`, because they
  use only some of its parameters. The waiver is placed in a `.vlt` file in
  each unit's file list. The lint of both builds does not read it, so an
  unused package parameter still warns there.
- The soft decoder's idle-zero assertions (`load_idle_zero_a`,
  `write_idle_zero_a`) need at least two clock edges while reset is asserted,
  because the zeroed data flops have no reset. Nothing is written before a
  frame loads, so a shorter reset could only fire the assertions. The RAM
  FIFOs' macro address copies have no reset either and take their pointers'
  values at the first clock edge in reset, which the reset synchronizer
  inside the top always gives.
- Unit hold sign-off does not cover every path between units. Under the
  composed hold budget (30 ps on inputs, -30 ps on outputs, with a driving
  cell and a load) recovery's event pipeline and the encoder's fetch and
  intake stages were laid out again and pass. The intake, on its first
  attempt under it, misses hold at BC by 4.6 ps (-14.2 ps in all) on four
  paths from `info_ctx_i` into the read address of its information RAM
  macro, whose read clock arrives 59 ps after the port reference and which
  asks for 50 ps of hold. A second attempt was not made in this release.
  Registering that address, or a hold margin in the repair, would be the
  next step. Post-decode, stripe, the tracker, the registers, the profile
  and the health monitor were not laid out again under it in this release,
  because each layout takes 40 minutes to three hours on this machine, one
  at a time, and the profile's and the monitor's routers need 20 to 24 GB.
  Their results, in the second layout table, took +117.65 ps as the minimum
  delay of every input and output, which no output was made to give, so
  their hold results do not cover the paths that enter them from other
  units. Even under the composed budget each unit's clock tree is built
  alone, so a skew between the trees of two units is not timed, and no hold
  timing of the assembled block exists.
- The soft decoder's ordering of each block row (`ks_soft_dec_order`) adds
  36,405 cells to the decoder (353,515 against 317,110 in
  `make syn-soft-dec`), most of them in its three row buffers of 152 shifts
  each. It also makes a list copy end later: 704 cycles instead of 586 for
  `ent_z256` with the beats back to back, and 2,154 instead of 1,830 for a
  dense 12 x 152 profile, which a frame waits for only when the decoder's
  copy misses. The figure of 1,300 cycles per iteration was measured on
  `ent_z256` and on one random code of 580 circulants. Another code of that
  size whose consecutive block rows share more columns can stall more.
- The enterprise build was not synthesized whole (`make syn-ent`) with the
  soft decoder's ordering or recovery's read number change, and neither was
  the client build, so the paths between those units and the top are timed
  only on the earlier RTL. `list_ready_o` of the soft decoder's list copy is
  now decoded from the ordering module's bank states instead of coming from
  a flop, and no linked run has timed its path into the profile unit.
- Layout with the earlier port budget passes for post-decode, stripe, the
  tracker, intake, the registers, the profile and the health monitor.
  The tracker's pass is thin and the profile's took four runs. The tracker
  passed on its third and last attempt (217a5de) with +1.0 ps of
  hold at BC, into the read enable of one line macro whose clock arrives
  234 ps after the flop's over a 316 ps wire from an upper tree buffer. The
  global route estimate of that path was -10.3 ps, so a change to the
  tracker or to the flow can turn it into a miss. The profile passed on its
  fourth run, the second with the encoder's ports (ccc9ee2, with its macros
  12 um apart at 30% utilization), with +184.8 ps of setup at WC and
  +21.1 ps of hold at BC. Its first two runs, on earlier RTL, were stopped in
  detailed routing when the time ran out, and its third (548bcf3, macros
  4 um apart) routed and missed setup at WC by 286.9 ps, from the list RAM's
  row select through the read data select of its 15 macros, which sat in
  one row with no cell row between them. The passing run's die is a third
  larger than the third run's (276,942 against 208,195 um2), and its router
  peaked at 23.6 GB, all but the whole memory of this machine. It was
  stopped once in detailed routing, with no error in its log, and resumed
  from its global route database with the same settings (details in
  `syn/pnr/README.md`). The encoder's CRC stage (`ks_enc_crc`) is not laid
  out. Alone, it has a path from its job input to its ready outputs that carries
  both port budgets, with +168.5 ps before placement, while the units laid
  out before it lost 289 to 551 ps of setup slack between synthesis and the
  routed block, and the encoder's fetch and intake stages, laid out since,
  lost 200 and 315 ps and the profile 617 ps. Inside the encoder that path
  starts and ends at FIFOs and has +1,167.1 ps.
- The soft decoder is not laid out in any form. It meets the period by
  +816.2 ps after synthesis, before placement (its row of `make syn-ent` on
  e0413a1; +834.7 ps in `make syn-soft-dec` on 63e2a54, before the fix of
  its circulant list copy). Its worst paths after synthesis cross from its unload and write units into RAMs and the edge FIFO
  of its top module, which had 128,383 cells at its smallest setting
  (`make pnr-count` of `soft_dec_32` on bc1e64e, before this release's soft
  decoder changes). The hard decoder and staging are not laid out because
  each has more than 900 ps to spare before placement. Recovery's layout
  covers only its event pipeline at 20 contexts, because at full size that
  module is 59,942 cells and 24 macros (`make pnr-count` of `recovery_core`
  on 8fd6634).
- The gate-level check runs on a reduced build, because the client build's
  704,980 cells (`make syn-client`) are too many to simulate at gate level in
  a practical time. Only `clean` and `health_disturb` run on the netlist, in Verilator
  with each cell replaced by its Liberty function, because Verilator did not
  finish elaborating half a million ASAP7 cell models. X propagation through
  the cell models is checked only by the Icarus reset check.
- The enterprise build is timed whole only as linked unit netlists, so no
  logic is optimized across unit boundaries. Each row of this release was
  taken with its own target, and `make synth` was not run end to end. Every
  synthesis figure is before placement, where no net to many macro pins is
  buffered. The linked timing grows past 8.9 GB, so it cannot run beside two
  layouts.
- Recovery's decision has +407.2 ps before placement (`make syn-recovery`).
  On 8a1eb0a its worst paths started at the recovery settings and job ports,
  which carry a 30% input budget.
- The tracker's `one_ready_a` assertion follows from the way its two ready
  flops are loaded, so only a change to those lines can fire it.
- A soft read can wait behind steady first-read traffic when its class
  reserve is below three slots (the reset reserve is eight).
- A beat can leave the soft-bit assembler before its held write-back lands.
  Its read end reaches the event port no sooner than five cycles after the
  beat leaves, which is at least four cycles after the write. Staging asserts
  that no decoder read request names a slot and row whose write-back is still
  in the assembler (`rd_write_landed_a`). Beats still waiting in the assembler
  queue are not part of that check.
- The soft-bit assembler waits on a bank of the held write-back, so soft
  reads whose beats all read the banks of the write-backs ahead of them are
  taken at about half a beat a cycle. Five seven-strobe reads of one-beat
  planes sent in lockstep are taken at 0.526 beats per offered cycle, two-
  and three-beat planes at 0.543 and 0.537, and three-strobe reads of
  one-beat planes at 0.562, on 21ea833 (`make test`, staging `bank_rate`,
  which fails below 0.5, the rate that one wait per beat allows).
- The top-level `recovery_bound` test passes on the enterprise build on seed
  141 and fails on the client build, where it is listed in
  `dv/top/known_failing.txt`. There job 0x0007 ends UNCORRECTABLE after 10
  reads, its soft decode stopping at 20 iterations, and the reference model
  predicts the same completion. The adaptation RTL does not cause it: the
  merged RTL with the old testbench (04aad3e) gives the same port trace in
  every cycle as the commit before the merge (23cb7d7). The testbench's new
  adaptation monitor changes the order in which Verilator evaluates the bus
  models, and every bus model draws from one shared random stream, so the
  descriptor of the seed job comes two cycles earlier (cycle 6273 instead
  of 6275). Held job 0x0002 then finishes before job 0x0007 looks up the
  tracker, and job 0x0007's history read takes 0x02 offsets instead of the
  seed's 0x04. The specification leaves that order to timing. The check that
  every job ends OK is therefore a property of the drawn noise and timing,
  not of the design: on 23cb7d7, 7 of 25 runs with other timing draws
  (`+timing_salt`) fail in the same way, and 5 of the same 25 on this
  release. Every job stays within 12 reads in every one of these runs, which
  is the requirement. The test stays listed rather than having its check
  changed. Giving each bus model its own random generator would keep a
  passive monitor from moving the timing of other tests, and is not done.
- `recovery_bound_2` (seed 241) and `recovery_bound_3` (seed 341) fail on both
  builds and are listed in `dv/top/known_failing.txt`. On seed 241 the seed
  job 0x0001 ends UNCORRECTABLE after 10 reads, so most held jobs find no
  tracker entry and make no history read. On seed 341 jobs 0x0009 and 0x0013
  end UNCORRECTABLE after 10 reads. Each soft decode stops at 20 iterations,
  the reference model predicts the same completions, and every job stays
  within 12 reads. At the test's noise of 8 DAC steps some frames are beyond
  the soft decoder.
- A probe on d0faf47 ran 42 top-level tests on 115 seeds other than their
  fixed ones (523 runs on both builds, with the reference model at N = 11),
  each started by hand from the top-level testbench with another `+seed`, and
  found no data corruption, hang or lost completion. Twelve runs failed on
  test assumptions while every completion matched the reference model. The
  directed tests `rec_flash_errors`, `soft_settings`, `soft_interleave`,
  `rec_steps` and `valley_edges` expect particular jobs to reach the soft read
  or a given valley walk, and on other seeds such a job can decode at an
  earlier step. `reset_mid` resets only once more than two reads are in flight
  after five completions, which some seeds never reach (enterprise seeds 3001,
  3014 and 3015), so it stops at its watchdog with every job complete. These
  tests hold on their fixed seeds.
- The hard decoders set the read rate, and they decode in about 97% of the
  cycles of the `throughput` window, so its margin over 9 GB/s depends on
  how many first decodes of a seed fail at the iteration limit (9.602 to
  10.414 GB/s over the ten throughput runs). A failed decode caught in a
  cycle of two words ends early with the result of its limit. A failing
  frame that cycles over more than two iterations still runs to the limit,
  although the tests saw none. Before that change, on seeds 131 and 132,
  about 5% of first decodes failed at the limit and took about a fifth of
  the decoder cycles, and the rate ranged from 8.479 to 9.693 GB/s.
- The soft decoder's accuracy depends on N, and the figures hold at N = 11,
  the reset value of `SOFT_CTRL`. No full run was made at another N. Against
  the float model at N = 12 (105, 431 and 1,052 errors), the RTL's counts at
  N = 11 give ratios of 1.24, 1.07 and 1.07 (`doc/accuracy.rst`).
- The clip of |Q| at 63 changes a soft decoder result only below N = 8, and
  seldom there. Only the soft decoder test `clip` sees it, on six frames at
  N = 6 that the generator searched for.
- The soft decoder holds one frame at a time, so its load and unload do not
  overlap decoding. Below Q = 128 its load is limited by APP writes (about 2.7
  cycles a staging row at Z = 48).
- Coverage counts Verilator's statement and branch points, so a continuous
  assignment carries none. Every cover point of the RTL is required by
  `make coverage`. Recovery's `both_finish_c` and the member-finish hold arm
  of `ks_recovery_out` are reached only by the finish queue testbench,
  because no top-level test hits the cover point's one-cycle window and the
  stripe unit is always ready in the block. Nine uncovered places are
  listed as gaps in the test plan. One is new with the monitor: three case
  items of the health table's slot function that every decode runs but
  Verilator counts as never hit. The health counter address function of the
  statistics runs only at elaboration and is excluded with the other
  constant functions. Five of the others
  (a default arm of the intake, a staging request for no slots, the default
  arm of the register write decode, the encoder solver's default arm and, in
  the enterprise build, the encoder's die check) are unreachable in the
  block, and the last three have no test that reaches them. Four kinds of place are
  excluded in `dv/coverage/exclusions.txt`, each with its reason: constant
  functions that run only at elaboration, the hard decoder's arms that end in
  a return (Verilator never counts them), default arms of cases that name
  every state of their enum, and in the enterprise build only the soft
  decoder's lines for three and four sub-circulant passes, which it never
  makes.
- The formal proofs run at small sizes (four slots and contexts, eight
  contexts on the adaptation queue, 32 lanes, FIFOs of two to five entries,
  one-bit beats and two or three open program jobs) and take their inputs
  as constrained in the test plan. Larger sizes are checked by the same
  assertions in simulation. A slot dispatched twice shows only with three
  program jobs open (`enc_order3`). The invariants that close the induction
  of the health table, encoder order and adaptation queue proofs are written
  in their harnesses only, so no simulation checks them.
- The encoder is laid out only as its fetch and intake stages. It is
  165,737 cells after synthesis (`make syn-enc`), and its CRC stage, which
  holds its two worst synthesis paths, was not laid out for the reason given
  above. Its datapath (`ks_enc_core`), output and completion stages are not
  laid out. The RAM macro versions of its codeword buffer and input FIFO are
  not simulated, as for every other RAM wrapper.
- Program descriptor cause 2 (die out of range) cannot be reached in the
  enterprise build, whose 128 dies fill the 7-bit die field. The top-level
  test `program_desc_error` checks it on the client build only.
- `make gate` checks the program ports from reset (8fdd630), but no program
  job runs on a netlist, because the program tests use profiles of Z = 96 to
  256 and the reduced build stops at Z = 64.
- A program descriptor is still accepted in the cycle after the encoder sees
  `CONTROL.ENABLE` clear, because `pdesc_ready_o` is a flop, as
  `desc_ready_o` is.
- Mutant row m24 is waived without a kill or a proof: it changes PRDATA only
  while PREADY is low, which APB4 leaves undefined, and eqy does not prove it
  equivalent. Mutant row m38 is waived as well: it changes the reset value
  of plane length check state that synthesis never reads, which no test can
  see, and eqy proves the synthesized `ks_enc_out` unchanged. Rows m06, m32,
  m33 and m35 left the table because their lines
  are gone (m33 with the split of the stripe unit into `ks_stripe` and
  `ks_stripe_members`, m35 with the tracker's registered ready outputs).
  Seven rows are caught only by top-level tests: the profile rows m16, m18,
  m19, m23 and m26, the post-decode row m25 and the recovery row m17.
- A read that never returns holds its context until reset, as the
  specification requires. A die that fails this way leaks one context per job.
- Recovery's per-die wait lists are flops: 4,096 bits of head, tail and next
  pointers at 128 dies and 256 host contexts, counted from the declarations
  of `ks_recovery_die`. The context entry (`ctx_entry_t`) is 455 bits wide,
  the sum of its fields.
- The top-level scoreboard takes a tracker update to land within 32 cycles of
  its job's completion and a register write to reach its unit within 16
  cycles, because neither is visible at the ports.
- A rebuilt payload that fails its own CRC check can only follow a fault inside
  the block, so `ErrRebuildCrc` is reached only in the stripe unit testbench,
  by a model that reports a wrong CRC outcome.
- The top-level testbench suppresses Verilator lint warnings in its own build
  (`-Wno-lint -Wno-style`), and `make lint` checks the RTL separately.
- A clean-clone run of `.ci/run` with an empty HOME on f81c314 passed in
  5,274 s, with a layout and a soft decoder suite running beside it on the
  same 8 cores: `make test` (12,719 checks, with `recovery_bound_2` and
  `recovery_bound_3` on both builds and `recovery_bound` on the client build
  known failing), `make coverage`, `make formal` (20 of 20) and
  `make mutants` (40 killed, 2 waived, 1,075 s). The run on 969b491, with
  nothing beside it, took 2,179 s, more than the 30 minutes aimed at. After
  f81c314 the soft decoder testbench gained the copy order check and the
  test `order_copy`, and the soft decoder suite passes with them on both
  builds (45 of 45). The commit that then removed the ordering module's
  assertion `wait_between_rows_a`, which restated its ready decode, was
  checked by the format check and the soft decoder's lint alone. The other
  later commits change only documents.
