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
| `make syn-ent` | The decoders, staging, recovery and the enterprise top with black boxes, then the linked enterprise run, one unit at a time | about three and a half hours; 25 minutes with `make syn-ent KS_SYN_JOBS=3` and no layout beside it |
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
gets 30 percent of the period as external delay. The minimum delay is 30 ps
on inputs and -30 ps on outputs, inputs are driven by a `BUFx2_ASAP7_75t_R`
and outputs carry 2.5 fF. The values are set in `syn/ports.mk`, which the
layout flow reads too, and `syn/pnr/README.md` gives the reason for them.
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

These figures come from `syn/flow/run.sh` through the make target in each row,
on the commit in the "Taken on" column. Endpoints counts the timed endpoints.
Every row meets 2,353 ps and no endpoint fails. `make synth` runs every row
except the partial one, but for this release each row was taken with its own
target, and `make synth` has not been run end to end.

| Unit | Make target | Taken on | Cells | Macros | Worst slack (ps) | Endpoints |
|---|---|---|---|---|---|---|
| `ks_hard_dec` (256 lanes) | `make syn-hard-dec`, `make syn-ent` | 63e2a54, e0413a1, afb66e0 | 327,928 | 44 `fakeregfile_128x64` | +1,187.2 | 25,163 |
| `ks_hard_dec` (256 lanes), with the early end of two-word cycles | `make syn-hard-dec` | fbc3cfe | 329,486 | 52 | +1,149.2 | not read |
| `ks_soft_dec` (128 lanes, Z up to 256, with the payload credit) | `make syn-soft-dec` | 628e1cd | 317,110 | 215 | +733.0 | 55,791 |
| `ks_staging` (272 slots, with `ks_softbit`) | `make syn-staging`, `make syn-ent` | 63e2a54, e0413a1 | 251,422 | 168 `fakeram7_256x256`, 15 `fakeregfile_128x64` | +932.5 | 69,442 |
| `ks_recovery` | `make syn-recovery` | e057b83 | 106,777 | 65 `fakeregfile_128x64` | +327.8 | 22,820 |
| `ks_regs` | `make syn-regs` | 0edb200 | 34,430 | 0 | +933.5 | 5,261 |
| `ks_regs`, with the adaptation registers | `make syn-regs` | 12d6784 | 34,328 | 0 | +933.5 | 5,577 |
| `ks_intake` | `make syn-intake` | e79d039 | 23,665 | 6 | +1,113.3 | 4,986 |
| `ks_postdec` | `make syn-postdec` | e057b83 | 24,438 | 0 | +699.1 | 4,311 |
| `ks_stripe` | `make syn-stripe` | e79d039 | 19,662 | 8 | +1,090.5 | 3,825 |
| `ks_profile` (four map ports, with the set write port) | `make syn-profile` | 628e1cd | 19,437 | 27 | +629.2 | 4,758 |
| `ks_enc` | `make syn-enc` | 58e5cf4 | 165,737 | 31 | +983.4 | 24,405 |
| `ks_tracker` (with the erase queue and walk) | `make syn-tracker` | 23ada26 | 14,335 | 32 `fakeregfile_128x64` | +870.9 | 3,985 |
| `ks_health` (1,024 sets) | `make syn-health` | 23ada26 | 29,145 | 32 | +1,193.8 | 6,982 |
| `ks_adapt` (256 host contexts, Z up to 256) | `make syn-adapt` | ba622ff | 54,647 | 3 `fakeram7_256x256`, 6 `fakeram7_128x64` | +768.0 | 7,128 |
| `ks_adapt`, with the verdict delay stages | `make syn-adapt` | 13860f4 | 54,296 | 3 `fakeram7_256x256`, 6 `fakeram7_128x64` | +775.5 | 7,150 |
| `ks_ldpc_cli` (client build whole, version 1.1, without the monitor) | `make syn-client` | 58e5cf4 | 816,215 | 306 | +402.7 | 137,214 |
| `ks_ldpc_cli` (client build whole, version 1.2 with the monitor) | `make syn-client` | afb66e0 | 853,749 | 314 | +498.2 | 143,764 |
| `ks_ldpc_ent` top with the monitor, four units as black boxes | `make syn-enterprise-bb` | 0edb200 | 322,589 | 136 | +511.9 | 54,430 |
| `ks_ldpc_ent` top with the monitor, four units as black boxes | `make syn-ent` | afb66e0 | 322,611 | 136 | +536.7 | 54,430 |
| `ks_ldpc_ent` linked whole (version 1.1, without the monitor) | `make syn-ent-link` (units of `make syn-ent` on e0413a1) | 58e5cf4 | 1,942,442 | 699 | +424.8 | 266,442 |
| `ks_ldpc_ent` linked whole (version 1.2 with the monitor) | `make syn-ent` | afb66e0 | 1,980,843 | 731 | +536.7 | 274,908 |
| `ks_ldpc_ent` top with the monitor and the adaptation unit, four units as black boxes | `make syn-ent` | 1999f1d | 378,752 | 145 | +99.7 | 61,733 |
| `ks_ldpc_ent` linked whole (version 1.3 with the adaptation unit) | `make syn-ent` | 1999f1d | 2,042,519 | 764 | +99.7 | 285,677 |
| `ks_ldpc_ent` linked, soft decoder as a black box | `make syn-enterprise-part` | older RTL, before d137a4c | 1,444,746 | 453 | +530.6 | 183,911 |

The rows taken on 58e5cf4, e0413a1 and 63e2a54 hold the RTL of their
units in this release. On e0413a1 `make syn-ent`, run three units at a time
(`KS_SYN_JOBS=3`), synthesized the hard decoder, soft decoder, staging,
recovery and the top with black boxes again and linked them. The hard
decoder, staging, recovery and top rows came out as on 63e2a54 and 936dabc
(283,080 cells and +530.4 ps for the top, 1,940,274 cells and +530.4 ps
linked). On 58e5cf4, after the encoder's change below, the top with black
boxes was synthesized again and linked with the e0413a1 unit netlists. Its
worst path is the same profile list address, now with 23 stages against 22
and +425.2 ps against +530.4 ps, although the profile's RTL is unchanged.
The client build whole, synthesized again on 58e5cf4, has the same worst
path (+402.7 ps, +492.0 ps on 936dabc before the encoder's change). The soft decoder row
changed (316,958 cells and +834.7 ps on 63e2a54), because its circulant
list copy gained one term in its valid bit after 63e2a54 (cdc8e6c). The
linked row of 63e2a54, without the encoder, had 1,773,042 cells, 668 macros
and +550.4 ps. The tracker row holds the
tracker's registered line macro inputs (19cbc71 and 217a5de). The intake,
post-decode and stripe rows were taken on 8a1eb0a or e79d039. The only later
RTL change that reaches these units is in the RAM branch of `ks_fifo`, which
the 8a1eb0a units do not use. The register row was taken on 557df57, with
the encoder's ports. The register file has since gained the adaptation unit's
registers, and it has not been synthesized again. The profile row was taken on
628e1cd, with the set write port of the adaptation unit. Its worst path runs
from the command's profile register (`cmd_profile`) through 17 stages into an
address pin of the list's `fakeram7_2048x39` macro. On 557df57, before that
port, the profile had 19,520 cells and +802.2 ps. The
encoder row was taken on 58e5cf4, whose intake counts each program job
until its completion leaves the port and whose completion queue has eight
places. Before that change it had 164,165 cells and +1,116.8 ps (e0413a1),
and before the intake's choice of cause 5 (13239e6) 165,280 cells and
+1,150.4 ps (557df57). Its worst path on 58e5cf4 runs from the read address
ready (`arready_i`) into the fetch stage's room count (16 stages); on
e0413a1 the same path had 11 stages and +1,118.5 ps with the same fetch
RTL, so the mapping, not the change, made it longer. The partial
linked run predates d137a4c and has not been run again.

On 1999f1d `make syn-ent` (`KS_SYN_JOBS=3`, 23 minutes, no layout beside
it) synthesized the hard decoder, soft decoder, staging, recovery and the top
with the adaptation unit again. The units came out as in their own rows
(the soft decoder as on 628e1cd). The top's and the linked build's worst
path is the profile list address, from `open_profile_q` through 24 stages
into `addr_in` of the list's `fakeram7_2048x39` macro, with +99.7 ps. Its
last two cells are an inverter with 23 loads (79 fF, 527 ps) and an AO21
with 15 macro pins (75 fF, 507 ps), which synthesis leaves unbuffered. The
same path had +536.7 ps on afb66e0, and the profile alone lost 173 ps to the
set write port, so the RTL of that address must be shortened before the
enterprise build keeps its +350 ps. The next paths are inside the soft
decoder (+733.0 ps) and recovery (+773.6 ps), and none of the ten worst
crosses a unit boundary.

The soft decoder row was taken on 628e1cd, with the payload credit that the
adaptation unit gives it (c555c6e). Its worst path is the one that the linked
run shows inside it, from the unload column register (`col_q` in `u_unload`)
through 19 stages to the read enable of an APP macro, now at +733.0 ps. Its
`soft_dec` netlist from `make syn-ent` on e0413a1, which the linked row holds,
had 316,249 cells, 215 macros, +816.2 ps and 55,790 endpoints. The enterprise
top, client and linked rows predate the adaptation unit and have not been run
on its RTL.

The adaptation unit row was taken on ba622ff. Its three `fakeram7_256x256`
macros hold the index buffer and its six `fakeram7_128x64` macros the bins.
Its worst paths start at the window setting (`cfg_i.window`) and run
through the compare of the bins into the update engine's registers
(`u_update.pending_q`, +768.0 ps). On 13860f4, with the two verdict delay
stages of the queue (22 more endpoints), the worst path again runs from the
settings into the update engine (+775.5 ps). The branch point of that change,
e6b501d, gave 54,624 cells and +812.7 ps in the same target, so the small
differences come from synthesis, not from the queue. With about 54,300 cells
the unit is over 40,000, so it is not laid out at full size.

The linked run holds the top with the encoder, three hard decoders, the soft
decoder, staging and recovery, and it times every path between them. On
58e5cf4 its worst path is the profile list address into its
`fakeram7_2048x39` macro in the top (+424.8 ps, from the open profile
register, as in the top with black boxes). The next ones lie inside the soft
decoder, from the unload column register into the APP read enables
(+816.2 ps), at the post-decode unit's write address port (`awready_i` into
`aw_addr_q`, +817.4 ps), and inside recovery, from its output queue into the
event pipeline (+831.8 ps) and from its context RAM into the pipeline
registers (+846.8 ps). None of the
ten worst start and end pairs crosses a unit boundary. The recovery paths
have more slack than in `make syn-recovery`, because there its inputs carry a
30 percent port budget.

On afb66e0, the RTL of version 1.2 with the shared banked line memory,
`make syn-ent KS_SYN_JOBS=3` synthesized the four units and the top with
the monitor again and linked them in 25 minutes, with no layout beside it.
The hard decoder, soft decoder, staging and recovery came out as on
e0413a1. The linked run's worst path is the profile list address into its
macro (+536.7 ps), and the next runs in recovery from its context RAM's
init flag into the forwarding registers (+773.6 ps). `make syn-client` on
the same commit took 40 minutes after it, and its worst path is the same
profile list address (+498.2 ps). The hard decoder's early end of two-word
cycles (fbc3cfe) and the LLR adaptation unit came after these runs, so
neither whole build holds them. The hard decoder with that change is timed
alone, and so is the adaptation unit.

On a loaded 8-core machine, a run took 72 minutes for the hard decoder, 29 to
31 minutes for the soft decoder, 34 minutes for staging, 25 minutes for
recovery, 22 minutes for the enterprise top with black boxes, 74 minutes for
the client build and 2 to 5 minutes for each small unit. A linked run (link
and timing) took 8 to 12 minutes, and its timing on 63e2a54 grew past 8.9 GB of memory.
On e0413a1, with no layout running and three units at a time,
`make syn-ent`'s units took 11 minutes for the hard decoder, 7 for the soft
decoder, 5 for staging, 3 for recovery and 7 for the top with black boxes,
and the linked run 3 minutes (25 minutes in all).

### Timing closure history

The soft decoder and the tracker failed timing on earlier RTL of this release
and were fixed in the RTL. These rows explain why several macro addresses come
straight from registers.

| Unit | Make target | Taken on | State of the RTL | Worst slack (ps) | Failing endpoints |
|---|---|---|---|---|---|
| `ks_soft_dec` | `make syn-soft-dec` | d137a4c | 10-bit APP, write address through the write-port select | -131.3 | 462 |
| `ks_ldpc_ent` linked whole | `make syn-ent-link` | d137a4c | The same soft decoder | -131.3 | 462 |
| `ks_soft_dec` | `make syn-soft-dec` | e256425 | Write address from a register (b8a3fad) | +6.6 | 0 |
| `ks_soft_dec` | `make syn-soft-dec` | b9eb23f | Read address from a register (9792cfa), no APP saturation | +131.7 | 0 |
| `ks_soft_dec` | `make syn-soft-dec` | e67eef4 | RAM FIFO macro addresses from pointer copies | +787.0 | 0 |
| `ks_tracker` | `make syn-tracker` | d137a4c | Key picked through the port select of the set index | -105.5 | 1 |
| `ks_tracker` | `make syn-tracker` | 8a1eb0a | Key picked by the registered port grant (67d0caa) | +416.3 | 0 |
| `ks_tracker` | `make syn-tracker` | 217a5de | Every line macro input from a flop (19cbc71, 217a5de) | +1,038.4 | 0 |
| `ks_tracker` | `make syn-tracker` | 0edb200 | With the erase queue and walk | +843.9 | 0 |
| `ks_tracker` | `make syn-tracker` | 23ada26 | Line memory in `ks_ram_banked` | +870.9 | 0 |

The 462 failing endpoints of the soft decoder on d137a4c are the seven low
write-address pins of the 66 `fakeregfile_128x64` macros of the APP (60) and
decision (6) RAMs. Each address bit left the write-port select (`app_waddr` in
`ks_soft_dec`, which picks the load or the decode writer by `load_app_we`)
through one AO21x1 that drove all 66 macro pins, about 330 fF and 2.1 ns,
because nothing buffers such a net before placement. With the earlier 8-bit
APP the same nets drove 54 macros (16 APP columns instead of 20) and the unit
met timing. An OR of the two writers in place of the select (ab170cf) still
failed on the same 462 pins. The linked run on d137a4c failed on those pins
and on no other endpoint.

Commit b8a3fad drives the write address straight from a register, and the run
on e256425 met timing by +6.6 ps. Its worst path was the APP read address,
which had the same shape. One AO21x1 after the select between the unload and
phase-one read addresses drove 60 macro pins (300 fF, 1.9 ns).

Commit 9792cfa drives the read address from a register too. The register is
loaded from the unload address and the edge queue head of the next cycle, and
the sequencer keeps that head in a register of its own so that its next value
is known. The decoder keeps its cycle count (`make soft-speed` gives 1,239.5
cycles per iteration). Commit b9eb23f drops the APP saturation at 511, because
the APP of a bit cannot exceed 436 in magnitude. Assertions check both the
registered address and that bound. On b9eb23f the two worst paths were the
pointers of the 160-entry edge FIFO, whose RAM spans 46 macros. Each pointer
bit drove 48 pins through one inverter (231 fF, 1.5 ns), and the pointer's own
increment hung off that net.

Commit e67eef4 makes every RAM FIFO drive its macro addresses from copies of
its pointers without reset. On e67eef4 the soft decoder's worst path was the
unload address through the read-enable select to the row enables of the APP
macros (+787.0 ps), followed by the check storage write enable (+990.6 ps) and
the edge FIFO's flush into its row register (+1,097.3 ps). The release row also
holds a later change to the unload (59c68a0).

The tracker on d137a4c failed by 105.5 ps on one endpoint, from `up_valid_i`
through the port select of the set index into `b_set_q` and the read address of
its 32 macros. Commit 67d0caa picks the key by the registered port grant, so
the input valids only enable the stage flops, and the tracker has met timing
since.

In layout the tracker then missed on paths into its line macros, whose
clocks arrive after the flip-flops' (see the layout README). Commit 19cbc71
splits the line memory into eight banks of one macro row each and registers
every macro address, write data and enable, with the forwarding compare a
stage ahead of those flops. Commit 217a5de keeps the enables inverted in
flops that reset to one, because an ASAP7 flop with a reset has only a QN
output and the enable pins otherwise hung on an inverter. In the netlist of
217a5de each of the 4,608 data and enable pins of the 32 macros is driven by
a flop (2,368) or a tie cell (2,240, the write masks and the unused data bits
of the last macro column). This was read with an OpenSTA query by hand, which
is not part of the flow. The worst path now runs from the row split setting
(`cfg_i`) through the set index into the read enable flops (+1,038.4 ps).

The tracker's line memory and the health table's set memory are now one
library module, `ks_ram_banked`, built on `ks_ram_1r1w`. It takes the number
of sets, the line width and the sets per bank (128, one row of
`fakeregfile_128x64` macros) as parameters, and keeps the structure described
above: every macro pin driven from a flop, the enables held inverted, a read
line two cycles after its request, and the line written in the last cycle
held for forwarding. Both units keep their port timing cycle for cycle. The
tracker keeps its own flag of the writes that its forwarding compare sees,
because that flag leaves out the sweep writes. The same targets run on
cdc536a, before the move, give the earlier rows again (15,406 cells and
+843.9 ps for the tracker, 29,039 cells and +1,192.5 ps for the monitor).
Both units keep their flop counts (1,568 in the tracker, 4,377 in the
monitor), and only the combinational cell mix differs: 1,071 cells fewer in
the tracker and 106 more in the monitor. A trial run with the bank read data
in an unpacked array, as the units had it, gave 14,781 and 28,958 cells, so
the count follows the shape of the netlist that the flow is given rather
than any change of logic. The worst path of each unit is the same as before (`cfg_i` into the erase queue entries in the tracker,
`clear_i` into the walk set in the monitor).

### Hard decoder breakdown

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
