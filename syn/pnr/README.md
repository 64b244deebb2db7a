# Layout

The layout flow takes each unit from RTL to a routed ASAP7 block with the
stock OpenROAD flow scripts. Every unit uses the same `config.mk` and
`constraint.sdc`, and the unit table `units.txt` gives each run its top
module, sources, top-level parameters, core utilization and placement
density. Units under about 40,000 cells are laid out at the enterprise
build's sizes. Recovery and the soft decoder are far larger, so the module
that holds each one's worst synthesis paths is laid out on its own with its
RAMs. The hard decoder and staging are not laid out.

You need the OpenROAD flow scripts with `FLOW_HOME` pointing at their `flow`
folder, and Python 3.

## Running it

| Target | What it runs |
|---|---|
| `make pnr` | Every unit of `units.txt` in table order, one at a time, then the result table |
| `make pnr PNR_UNITS="tracker profile"` | The named units only |
| `make pnr-report` | The result table of the runs already in the build folder |
| `make pnr-count PNR_UNITS="hard_dec_32"` | The flow's synthesis step alone, and the cell and macro count of each unit |

Each unit runs in `build/pnr/<unit>` with its own `flow.log`, `results.log`
and the flow's `logs`, `reports` and `results` folders. The flow uses three
cores (`NUM_CORES`). A unit starts only when the machine has 9 GB free
(`KS_PNR_MEMORY_GB`), and the run waits until then.

You can run one unit by hand:

```
make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/pnr/config.mk \
  KS_UNIT=tracker WORK_HOME=$PWD/build/pnr/tracker
```

## Flow settings

The design is read with slang and synthesized with `-noabc`, with the RAM
wrappers mapped to the `fakeram7` and `fakeregfile` macros
(`KS_ASAP7_MACROS`), the same way as in synthesis. The macros have a halo of
2 um and no GDS. Timing is analysed at the slow (WC) and fast (BC) corners.
The macros come with one Liberty file each, so they are timed with the same
data at both corners. The adder map is left empty so that ABC can restructure
adders for speed.

Core utilization in `units.txt` counts the macros, so a unit with many macros
gets a core whose standard cell rows are mostly empty. The placement density
is the target for the standard cells.

## Constraints

`constraint.sdc` sets a 2,353 ps clock (425 MHz) on `clk_i`. Every input,
`rst_ni` included, has a maximum input delay of 30 percent of the period and
a minimum of 5 percent. Every output has the same maximum and minimum output
delays. There is no timing exception.

In the chip the clock tree is balanced across the units at the top level, so
the registers that drive a unit's inputs and take its outputs see about the
same clock insertion delay as the unit's own registers. Timed from the clock
port, a unit with a long clock tree would see its inputs arrive far too early
for hold and its outputs required far too early for setup, and no repair
could meet both. The port delays therefore count from the unit's own clock
insertion delay once the tree is built.

While the clock is ideal, before clock tree synthesis, the delays count from
the clock edge. After clock tree synthesis, `clock_insertion.tcl` (the flow's
`POST_CTS_TCL` hook) measures the mean clock arrival at the unit's register
clock pins at WC, picks the register whose clock pin is nearest that mean,
and sets every port delay again with `-reference_pin` at that pin. The port
clock then follows the tree at each corner and with the parasitics of each
later stage. The hook then repairs setup and hold and legalizes the
placement. The flow's own repair in that step is skipped
(`SKIP_CTS_REPAIR_TIMING`), because it would see the ports timed from an
ideal clock. The CTS log (`logs/asap7/<unit>/base/4_1_cts.log`) gives the
measured mean on the line that begins with `== clock insertion delay`, and
the reference register on the line after it. The flow's `4_cts_final.rpt` is
written before the hook runs, so its port paths still count from the clock
edge. `report.py` fails a unit whose final constraints (`6_final.sdc`) hold a
port delay that does not count from the reference pin.

An earlier form of this rule set one fixed source latency, measured at WC
with placement parasitics, on a virtual port clock. That latency held at BC
too, where the tree is about a third shorter, so outputs needed hold buffers
against a clock that arrives later than any real one. The first profile run
with it was stopped in global route with -239.9 ps of hold on
`llr_rsp_o[23]`, and the tracker run with it was stopped in detailed
routing.

### Measured insertion delay

These are the mean clock arrivals at the register clock pins after clock
tree synthesis, with placement parasitics. The WC figures and ranges come
from the hook's line in the CTS log. The BC means were read from the same
database with OpenSTA (the minimum arrival of each pin, which is its BC
arrival). The tracker and profile figures are from the runs with the earlier
rule, whose clock tree is built before the hook and so does not depend on
it. The post-decode figures are from its run with the reference register
(`u_cpl.u_queue.g_flops.ring_q[1][80]`).

| Unit | Register clock pins | Mean at WC (ps) | Range at WC (ps) | Mean at BC (ps) |
|---|---|---|---|---|
| `tracker` | 548 | 399.3 | 344.7 to 663.1 | 264.5 |
| `profile` | 2,126 | 1,059.4 | 934.0 to 1,417.6 | 730.6 |
| `postdec` | 3,224 | 242.2 | 226.8 to 257.5 | 145.7 |

## Pass criteria

A unit passes when every signal net is routed, the router's final DRC report
is empty, and neither setup nor hold slack is negative at WC or BC after
parasitic extraction. The result script (`results.tcl`, run on the final
database) writes `reports/asap7/<unit>/base/ks_results.rpt`, and the worst
paths of each corner go to `ks_paths.rpt` beside it. `report.py` reads these
reports and the router's `5_route_drc.rpt`, and fails on a missing report, a
missing section or a line that it cannot parse.

## Units

The cell counts in this table come from the flow's synthesis step
(`make pnr-count`, which stops there, or the first step of `make pnr`), with
macros counted as cells. Layout adds buffers and tie cells to this count.

| Unit | Top | Parameters | Cells before layout | Reason |
|---|---|---|---|---|
| `tracker` | `ks_tracker` | enterprise | 7,790 | |
| `profile` | `ks_profile` | enterprise | 15,607 | |
| `stripe` | `ks_stripe` | enterprise | 20,465 | |
| `postdec` | `ks_postdec` | enterprise | 23,152 | |
| `intake` | `ks_intake` | enterprise | 23,533 | |
| `regs` | `ks_regs` | enterprise | 28,812 | |
| `hard_dec_32` | `ks_hard_dec` | `LANES=32` | 54,502 | 328,000 cells at 256 lanes |
| `recovery_16` | `ks_recovery` | `NUM_CTX=20`, `HOST_CTX=16`, `NUM_DIES=8`, `NUM_HARD_DEC=1` | 86,625 | 105,000 cells at full size |
| `staging_16` | `ks_staging` | `NUM_SLOTS=16`, `NUM_CTX=20`, `NUM_READERS=2` | 94,211 | 242,000 cells at full size |
| `soft_dec_32` | `ks_soft_dec` | `LANES=32`, `MAX_Z=64` | 128,383 | 329,000 cells at full size |
| `recovery_core_16` | `ks_recovery_core` | `NUM_CTX=20`, `HOST_CTX=16`, `NUM_DIES=8`, `NUM_HARD_DEC=1` | 17,330 | 60,549 cells at full size |

The shifters, banks and pipelines keep their stage counts at these sizes,
because the pipeline registers are set by their own parameters and not by the
lane or context counts.

None of the four reduced rows comes under 40,000 cells, and no setting of
their top-level parameters brings them there, because most of their logic
does not scale with the lane, slot or context counts. These rows have not
been laid out. The sub-block figures below are cell counts of single modules,
without their submodules, from `SYNTH_HIERARCHICAL=1 make pnr-count`, which
keeps the hierarchy, writes each module's count to `modules.txt` in the
unit's folder and comes out a few percent above the flat count.

- The hard decoder already runs at its smallest width, because it takes no
  fewer lanes than the smallest Z of a frame (32). Its largest Z does not hold the count up, since Z only
  sets a 9-bit field and the parameter check. What stays is sized by the
  256-bit staging beat and by control: the loader's row buffer (six beats,
  6,869 cells), the unloader's output buffer (four payload beats, 5,142
  cells) and about 14,300 cells of decoder, loader and core control (split
  by `syn/flow/blocks.py`).
- In the recovery unit the queues and tables that are macros at 264 contexts
  fall under the 4,096-bit macro limit at 20 contexts and become flop arrays.
  The finish queue alone is 14,930 cells. The control blocks hold about
  38,000 cells of their own.
- In staging the soft-bit converter, its queue of beat-wide items and the
  bank logic around the RAMs hold 52,370 cells, none of which depends on the
  slot count.
- In the soft decoder the load, read and write units hold 81,617 cells of
  their own at 32 lanes.

### Sub-blocks

A sub-block is laid out as a unit of its own, with its own ports timed by
`constraint.sdc` like those of any unit. It is the module that holds the
worst paths of its unit in `make syn-<unit>`, with the RAMs it contains.

| Unit | Module | Parameters | Cells before layout | Why this module |
|---|---|---|---|---|
| `recovery_core_16` | `ks_recovery_core` (context table, die admission and event decision) | `NUM_CTX=20`, `HOST_CTX=16`, `NUM_DIES=8`, `NUM_HARD_DEC=1` | 17,330 with 10 `fakeregfile_32x46` | In `make syn-recovery` the five worst paths (+419.3 to +534.1 ps) start at the recovery settings (`rec_cfg_i`) and end in this module's registers after the event decision (`ks_recovery_step`), for example `s2_entry_q` and `sreq_o` |

`ks_recovery_core` has 60,549 cells and 24 macros at the enterprise sizes, so
it is laid out at the sizes of the `recovery_16` row. Its three pipeline
stages and the decision between them do not depend on these parameters, and
its context table stays a RAM of macros at 20 contexts. The next worst
recovery paths run from the job port through the codeword size into the
job's input register in `ks_recovery` (+632.9 ps), outside this module.

### Units not laid out

The hard decoder and staging are not laid out. Each meets the period by more
than 900 ps before placement (+1,187.2 ps in `make syn-hard-dec` and
+954.0 ps in `make syn-staging`), and each is several times the 40,000 cells
that one run can take on this machine (327,928 and 252,184 cells).

## Results

The tracker and intake pass. They were laid out with the table's settings,
and their figures come from `make pnr-report` (intake from commit `d137a4c`) after parasitic
extraction of the routed block. Slack is in ps.

| Unit | Cells | Macros | Area (um2) | Die (um2) | Routed nets | Router DRC | WC setup WNS / TNS | WC hold WNS / TNS | BC setup WNS / TNS | BC hold WNS / TNS | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `tracker` | 12,416 | 32 | 10,208.1 | 34,268.3 | 14,355 of 14,355 | 0 | +32.8 / 0.0 | +104.2 / 0.0 | +670.5 / 0.0 | +37.0 / 0.0 | pass |
| `intake` | 26,207 | 6 | 5,262.9 | 13,289.7 | 26,536 of 26,536 | 0 | +810.6 / 0.0 | +60.8 / 0.0 | +1,127.4 / 0.0 | +3.6 / 0.0 | pass |

Cells count every logic, buffer and tie cell, without fill and tap cells.
The worst setup path of the tracker runs from `b_set_q` through the
forwarding compare in front of the line read-modify-write into the write
data of the line memory, which fans out to eight rows of macros across a
die that the macros make mostly empty.

The tracker took 28 minutes from RTL to global route and 109 minutes in
detailed routing (5,304 violations after the first iteration, none after
the last), on three threads of a machine whose load stayed near 25 for most
of the run. The router peaked at 10.1 GB.

The profile and postdec units were laid out from commit `d137a4c`, whose
RTL for these units is still current. Neither reached the result script. Their figures below come from the flow's global route report
(`reports/asap7/<unit>/base/5_global_route.rpt`), which times the block with
global route parasitics after the last repair, so they are estimates and
not a pass. `make pnr-report` lists these units as errors, because their
`ks_results.rpt` is missing.

| Unit | Cells before layout | Macros | Step reached | Worst setup slack | Worst hold slack | Router DRC |
|---|---|---|---|---|---|---|
| `profile` | 15,607 | 27 | detailed route, 10 percent of the first iteration | -6.97 (WC, TNS -10.02) | -276.78 (WC) | not reached |
| `postdec` | 23,152 | 0 | detailed route, pin access | +570.60 (WC) | +25.16 (WC) | not reached |

The profile unit misses timing on its input ports. Its 23 `fakeram7_2048x39`
macros give a die of 455 um on a side, and the clock reaches the register
cluster about 0.79 ns after the clock port. An input with the 5 percent
minimum delay (118 ps) then needs about 0.7 ns of added delay to meet hold,
and the hold buffers push inputs with the 30 percent maximum delay past
setup. The worst hold path runs from `reg_req_i[35]` into the window state
`win_q`, and the worst setup path from `map_req_valid_i[2]` through the hold
buffers into the fetch unit's `arrive_beat`. One register-to-macro hold
path into the column map RAM also fails by 15.34 ps at BC. This is not a fault of the
RTL, so no RTL change was made. A denser floorplan should shorten the clock
path. I/O delays that count the clock insertion delay would remove the
conflict, but that is a change of `constraint.sdc` and has not been made.

The profile run took 80 minutes from RTL to global route. Its router then
reached 10 percent of the first detailed routing iteration in 42 minutes at
about 9 GB, so it was stopped. The postdec run reached global route in 34
minutes with no setup or hold violation left after repair. It was stopped
as its detailed routing started, because it could not finish in the session
and its cores went to the intake router. The intake router reached no
violations after about two hours of detailed routing (5,863 after the first
iteration), and the whole intake run took 3 hours 7 minutes. The
machine load stayed
between 14 and 18 throughout.

The stripe and regs units were not run. No lane was free for the hours
they need before the session ended, and the stripe change reached main only
after main was merged for this run. The reduced rows were counted
with `make pnr-count` only.
