# Synthesis

The synthesis flow runs the stock OpenROAD flow scripts on ASAP7 up to the
synthesized netlist and times that netlist with OpenSTA at the slow corner
(WC) at 425 MHz (2,353 ps). It covers each unit on its own, the client build
whole and the enterprise build whole. The enterprise build is too large to map
in one run, so its top is mapped with its four largest units as black boxes and
the units' own netlists are linked into it for one timing run. Layout is not
part of it.

You need the OpenROAD flow scripts with `FLOW_HOME` pointing at their `flow`
folder, Yosys with `read_slang`, and Python 3.

## Running it

| Target | What it runs | Time on a loaded 8-core machine |
|---|---|---|
| `make synth` | Every unit in `syn/flow/units.txt` marked `flat`, two at a time, then the linked enterprise run and one summary table | about four hours |
| `make syn-soft-dec` | The soft decoder alone | about 30 minutes |
| `make syn-hard-dec-blocks` | The hard decoder with its hierarchy kept, and its cells split by sub-block | about 50 minutes |
| `make syn-hard-dec` | The hard decoder alone, flat | 30 to 60 minutes |
| `make syn-<unit>` | One unit of `syn/flow/units.txt`, with dashes for underscores (`make syn-enterprise-part`) | 5 to 60 minutes |
| `make syn-ent` | The decoders, staging, recovery and the enterprise top with black boxes, then the linked enterprise run, one unit at a time | about three and a half hours |
| `make syn-ent-link` | The linked enterprise run alone, from the netlists already in the build folder | 6 to 15 minutes |

You can name units directly, for example
`syn/flow/run.sh build/syn tracker staging`. `KS_SYN_JOBS` sets how many
units run at once (2 by default). Each unit gets its own folder under the
build folder, with `synth.log`, `timing.log` and the flow's `logs`, `reports`
and `results`.

## Units

`syn/flow/units.txt` lists each unit with its top module, its sources (globs
or a `.f` list), top-level parameters, black boxes and whether its hierarchy
is kept. The package and the library are always read first. Parameters that
are not listed take the module defaults, which are the enterprise build's.
Every RAM behind `ks_ram_sp` or `ks_ram_1r1w` is mapped to the `fakeram7` and
`fakeregfile` macros (`KS_ASAP7_MACROS`).

The enterprise top (`enterprise_bb`) is synthesized with `ks_hard_dec`,
`ks_soft_dec`, `ks_staging` and `ks_recovery` as black boxes, because the whole
design with three hard decoders takes longer than a working session to map. In
its own timing run a black box is an empty module, so that run does not time
the paths into and out of those units.

The linked unit `enterprise` closes that gap. It maps nothing: it takes the
top netlist of `enterprise_bb`, drops the empty modules and appends the
netlists of the `hard_dec`, `soft_dec`, `staging` and `recovery` units. OpenSTA
then links the whole, flattens it and times it in one run, unit boundaries
included. The units are mapped on their own, so no logic is optimized across a
boundary. A linked unit runs after every other unit and fails if a netlist it
needs is missing. Before linking, `link.py` checks that every upper-case
parameter that the top gives a black box instance equals the parameter listed
for the unit that fills it, so a unit synthesized with other parameters is
refused. For this reason the staging and recovery rows list their parameters
even though they equal the module defaults.

The partial unit `enterprise_part` is the same run with the soft decoder left
as an empty black box. It runs only when named, for when the soft decoder
netlist is not at hand.

To time the enterprise build again after a change to one of these units,
synthesize that unit and link again, for example
`make syn-soft-dec syn-ent-link`. A change to any other enterprise unit needs
`enterprise_bb` again (`syn/flow/run.sh build/synth enterprise_bb enterprise`).

## Constraints

`syn/flow/constraint.sdc` is used for every unit. Every data input and output
gets 30 percent of the period as external delay (5 percent as minimum delay).
`rst_ni` is false-pathed, and the timing script leaves every asynchronous set
and reset pin untimed, because before placement the reset tree is not buffered
and its fanout would dominate every report. This matters in a build top, where
the reset reaches the flops through the reset synchronizer. No other exception
is set. In a linked run the external delays apply to the top's ports only, and
the ports of the linked units are internal nets timed from flop to flop.

## Reading the results

`summary.txt` in the build folder holds one row per unit: cells, macros, worst
slack and failing endpoints. For each failing endpoint it lists the worst path
of each distinct start and end register pair with the RTL lines that assign
them. Full path reports are in each unit's `reports/asap7/<unit>/base/timing_paths.rpt`.
The run fails when a unit does not synthesize, a timing report lacks a
section, or a line of it cannot be parsed.

The hard decoder breakdown (`blocks.txt`) counts the cells of each kept module
and splits the core and the frame sets by the fan-in cone of their registers:
the syndrome banks (`synd_q`), the delta bank (`delta_q`), the counters
(`unsat_q`, `differ_q` and the popcounts) and the syndrome row select in
front of the inverse shifters. A cell shared by two cones is counted once, in
the first of that list.

## Results

These figures come from `syn/flow/run.sh` through the make target in each row.
`make synth` runs every row except the partial one. Every row of the current
RTL meets 2,353 ps. The third column names the commit that a row was taken
on. A row marked "not rerun" is from an earlier run on older RTL and was not
repeated in the latest round.

| Unit | Make target | Taken on | Cells | Macros | Worst slack (ps) | Endpoints |
|---|---|---|---|---|---|---|
| `ks_hard_dec` (256 lanes) | `make syn-hard-dec` | 8a1eb0a | 327,928 | 44 `fakeregfile_128x64` | +1,187.2 | 25,163 |
| `ks_soft_dec` (128 lanes, 256 Z), final RTL of this release | `make syn-soft-dec` | e79d039 | 316,958 | 215 | +834.7 | 55,790 |
| `ks_soft_dec` (128 lanes, 256 Z), 10-bit APP, read and write addresses and FIFO RAM addresses from registers, no APP saturation | `make syn-soft-dec` | e67eef4 | 317,298 | 215 | +787.0 | 55,790 |
| `ks_soft_dec` (128 lanes, 256 Z), 10-bit APP, read and write addresses from registers, no APP saturation | `make syn-soft-dec` | b9eb23f | 316,931 | 215 | +131.7 | 55,774 |
| `ks_soft_dec` (128 lanes, 256 Z), 10-bit APP, write address from a register | `make syn-soft-dec` | e256425 | 327,758 | 215 | +6.6 | 55,767 |
| `ks_soft_dec` (128 lanes, 256 Z), 10-bit APP, before the write-port change | `make syn-soft-dec` | d137a4c | 328,762 | 215 | -131.3 (462 endpoints fail) | 55,742 |
| `ks_soft_dec` (128 lanes, 256 Z), earlier 8-bit APP | `make syn-soft-dec` | not rerun | 310,038 | 195 | +309.0 | 52,478 |
| `ks_staging` (272 slots, with `ks_softbit`), final RTL of this release | `make syn-staging` | e79d039 | 251,422 | 168 `fakeram7_256x256`, 15 `fakeregfile_128x64` | +932.5 | 69,442 |
| `ks_staging` (272 slots, with `ks_softbit`), held write-back | `make syn-staging` | 4a3ba3b | 252,184 | 168 `fakeram7_256x256`, 15 `fakeregfile_128x64` | +954.0 | 69,388 |
| `ks_staging` (272 slots, with `ks_softbit`), before the held write-back | `make syn-staging` | d137a4c | 241,831 | 168 `fakeram7_256x256`, 15 `fakeregfile_128x64` | +992.1 | 67,785 |
| `ks_recovery` | `make syn-recovery` | e79d039 | 105,739 | 65 `fakeregfile_128x64` | +407.2 | 22,515 |
| `ks_recovery`, before the RAM FIFO change | `make syn-recovery` | 8a1eb0a | 105,416 | 65 `fakeregfile_128x64` | +419.3 | 22,373 |
| `ks_regs` | `make syn-regs` | 8a1eb0a | 28,812 | 0 | +1,202.5 | 4,684 |
| `ks_intake` | `make syn-intake` | e79d039 | 23,665 | 6 | +1,113.3 | 4,986 |
| `ks_intake`, before the RAM FIFO change | `make syn-intake` | 8a1eb0a | 23,533 | 6 | +1,130.5 | 4,970 |
| `ks_postdec` | `make syn-postdec` | 8a1eb0a | 23,152 | 0 | +748.9 | 4,014 |
| `ks_stripe` | `make syn-stripe` | e79d039 | 19,662 | 8 | +1,090.5 | 3,825 |
| `ks_stripe`, before the RAM FIFO change | `make syn-stripe` | 8a1eb0a | 20,465 | 8 | +1,043.6 | 3,809 |
| `ks_profile` | `make syn-profile` | 8a1eb0a | 15,607 | 27 | +735.2 | 3,980 |
| `ks_tracker` | `make syn-tracker` | 8a1eb0a | 7,790 | 32 `fakeregfile_128x64` | +416.3 | 2,931 |
| `ks_ldpc_cli` (client build whole) | `make syn-client` | bb5a067 | 690,718 | 279 | +427.4 | 116,209 |
| `ks_ldpc_ent` top, four units as black boxes | `make syn-enterprise-bb` | 8a1eb0a | 113,303 | 73 | +502.1 | 20,888 |
| `ks_ldpc_ent` linked, soft decoder as a black box | `make syn-enterprise-part` | not rerun | 1,444,746 | 453 | +530.6 | 183,911 |
| `ks_ldpc_ent` linked whole, soft decoder with its registered write address | `make syn-ent-link` | e256425, other netlists from d137a4c | 1,772,583 | 668 | +6.6 | 239,307 |
| `ks_ldpc_ent` linked whole, soft decoder before its write-port change | `make syn-ent-link` | d137a4c | 1,773,587 | 668 | -131.3 (462 endpoints fail) | 239,282 |
| `ks_ldpc_ent` linked whole, earlier 8-bit APP | `make syn-ent-link` | not rerun | 1,754,784 | 648 | +309.0 | 236,016 |

The soft decoder, staging, stripe, intake and recovery rows taken on e79d039
hold the final RTL of this release, with the RAM FIFOs' macro addresses taken from pointer copies
(the RTL of every unit there is the same as on d21f18a). They were run one at
a time beside two layouts and a gate-level synthesis.

The tracker, stripe, profile, post-decode, intake, register, recovery and
hard decoder rows were synthesized again on 8a1eb0a, one unit at a time, and
came out identical to their earlier runs in cells, macros and slack. The
register change there (`SOFT_CTRL` reset value) moves no gate. On d137a4c the
tracker failed by 105.5 ps on one endpoint, from `up_valid_i` through the
port select of the set index into `b_set_q` and the read address of its 32
macros, before it picked its key by the registered port grant. The
enterprise top with black boxes, which now holds the tracker's key select and
the stripe change, has 491 cells fewer than on d137a4c and +502.1 ps, on the
same path as before (the profile list address into its `fakeram7_2048x39`
macro). Staging was synthesized again on 4a3ba3b, after the assertion that
decoder reads never meet a pending soft-bit write-back, and came out
identical to its run on ee21157.

The stripe, intake, recovery, staging and enterprise top rows predate the
RAM FIFO change of e67eef4, which reaches the RAM FIFOs of those units. The
tracker, profile, post-decode, register and hard decoder units hold no RAM
FIFO, so their rows stand for the RTL of this release.

The other rows marked with a commit were run in one earlier round on a
heavily loaded machine, at most two units at a time. The 10-bit soft decoder
rows came out identical to their earlier runs. The client build
row was taken on bb5a067, before the stripe change, and it grew by 6,878
cells against its earlier run.

The 10-bit soft decoder first failed at -131.3 ps on 462 endpoints, which are
exactly the seven low write-address pins of the 66 `fakeregfile_128x64` macros
of the APP (60) and decision (6) RAMs. Each of those address bits left the
write-port select (`app_waddr` in `ks_soft_dec`, load or decode writer by
`load_app_we`) as one small gate (AO21x1) that drove all 66 macro pins, about
330 fF and 2.1 ns, because nothing buffers such a net before placement. With
the 8-bit APP the same nets drive 54 macros (16 APP columns instead of 20), and
that decoder met timing. With the select replaced by an OR of the two writers,
it still failed at -62.1 ps on the same 462 pins. The write address now comes
straight from a register (b8a3fad), and the run after that change, taken on
e256425, met timing by +6.6 ps. Its worst path was the read address of the APP
macros, which had the same shape: one AO21x1 after the select between the
unload and phase-one read addresses drove 60 macro pins (300 fF, 1.9 ns).

The read address now comes from a register too (9792cfa). The register is
loaded from the unload address and the edge queue head of the next cycle, and
the sequencer keeps that head in a register of its own so that its next value
is known. The decoder runs cycle for cycle as before, and `make soft-speed`
still gives 1,239.5 cycles per iteration. The APP saturation at 511 was dropped
in the same round (b9eb23f), because the APP of a bit cannot exceed 436 in
magnitude. Assertions check both the registered address and the bound. The run
on b9eb23f met timing by +131.7 ps. Its two worst paths were the pointers of the
160-entry edge FIFO, whose RAM spans 46 macros. Each pointer bit drove 48 pins
through one inverter (231 fF, 1.5 ns) and the pointer's own increment hung off
that net. The RAM FIFO now drives its macro addresses from copies of the
pointers without reset (e67eef4), and the first soft decoder row is the run
after that change. Its worst path is the unload address through the read-enable
select to the row enables of the APP macros (+787.0 ps), and the next are the
check storage write enable (+990.6 ps) and the edge FIFO's flush into its row
register (+1,097.3 ps). The FIFO change reaches every RAM FIFO of the design,
but only the soft decoder was synthesized again.

The linked enterprise run holds the top (113,794 cells), three hard decoders,
the soft decoder, staging and recovery, and times every path between them. Its
first row was linked from the soft decoder netlist of e256425 and the top,
hard decoder, staging and recovery netlists of d137a4c. The hard decoder,
staging and recovery RTL is the same on both commits, but the top predates the
tracker and stripe changes. Its worst path is the soft decoder's own APP read
address (+6.6 ps, the same as the unit on its own). The worst path outside the
soft decoder is the profile list address into its `fakeram7_2048x39` macro in
the top (+552.3 ps). Every endpoint whose worst path crosses a unit boundary
has at least +852.2 ps, because the ten worst start and end pairs all lie
inside one unit. The second row is the same link with the soft decoder of
d137a4c, whose 462 write-address pins are its only failing endpoints. The
linked run has not been repeated with the soft decoder of e67eef4, and its
other units' netlists predate the FIFO change of that commit.

Wall-clock times in this round were 72 minutes for the hard decoder, 29 to
31 minutes for the soft decoder, 34 minutes for staging, 25 minutes for
recovery, 22 minutes for the enterprise top with black boxes, 74 minutes for
the client build, 2 to 5 minutes for each small unit and 8 to 12 minutes for a
linked run (link and timing, about 5 GB of memory).

The hard decoder with its hierarchy kept has 332,389 cells and 44 macros, split
as follows (`make syn-hard-dec-blocks`).

| Sub-block | Cells | Share |
|---|---|---|
| Shifters (12 `ks_cshift`) | 94,649 | 28.5% |
| Syndrome banks | 85,798 | 25.8% |
| Counters (unsatisfied checks, decisions, popcounts, weights) | 33,822 | 10.2% |
| Delta bank | 33,734 | 10.1% |
| Syndrome row select | 21,658 | 6.5% |
| Decoder control (frame set ports, results) | 20,236 | 6.1% |
| FIFOs | 16,695 | 5.0% |
| Loader | 9,165 | 2.8% |
| Core control | 7,911 | 2.4% |
| Unloader | 4,519 | 1.4% |
| RAM wrapper output muxes | 2,990 | 0.9% |
| Column map fetch | 1,210 | 0.4% |
