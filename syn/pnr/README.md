# Layout

The layout flow takes each unit from RTL to a routed ASAP7 block with the
stock OpenROAD flow scripts. Every unit uses the same `config.mk` and
`constraint.sdc`, and the unit table `units.txt` gives each run its top
module, sources, top-level parameters, core utilization and placement
density. Its `layout` column says whether `make pnr` lays the row out (`yes`)
or `make pnr-count` only counts it (`no`). Units under about 40,000 cells are
laid out at the enterprise build's sizes. Recovery and the encoder are far
larger, so for each the module that holds its worst synthesis paths is the
unit that is laid out, with its RAMs. The soft decoder's worst paths lie in
its top module, which no setting brings under that size, and the hard decoder
and staging are not laid out.

You need the OpenROAD flow scripts with `FLOW_HOME` pointing at their `flow`
folder, and Python 3.

## Running it

| Target | What it runs |
|---|---|
| `make pnr` | The rows of `units.txt` marked `yes` under `layout` (tracker, profile, stripe, postdec, intake, regs, enc_fetch, enc_intake and recovery_core_16), one at a time in table order, then the result table |
| `make pnr PNR_UNITS="tracker profile"` | The named units only |
| `make pnr-report` | The result table of the runs already in the build folder, for the same units |
| `make pnr-count` | The flow's synthesis step alone, and the cell and macro count of every row of `units.txt` |
| `make pnr-count PNR_COUNT_UNITS="hard_dec_32"` | The same for the named units only |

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
2 um, 6 um across for the profile's (so 12 um apart side by side), and no GDS. Timing is analysed at the slow (WC) and fast (BC) corners.
The macros come with one Liberty file each, so they are timed with the same
data at both corners. The adder map is left empty so that ABC can restructure
adders for speed.

Core utilization in `units.txt` counts the macros, so a unit with many macros
gets a core whose standard cell rows are mostly empty. The placement density
is the target for the standard cells.

Clock tree synthesis clusters the clock pins of each macro in pairs within
10 um (`CTS_ARGS` in `config.mk`), so that the read and write clock pins of
a macro hang on one leaf buffer. With the flow's default macro clusters some
macro clock pins of the tracker were driven from an upper tree buffer over a
250 um wire, and they arrived up to 300 ps after the flip-flops. On the
tracker's placed database the pairing cut the worst macro clock slew from 711
to 375 ps and the hold buffers of the post-CTS repair from 2,207 to 1,039
(CTS step alone, placement parasitics). A few macros whose clock pins face
another macro 4 um away still have no row near them for a buffer, so their
clocks stay late. Units laid out before this setting are marked in the
results.

## Constraints

`constraint.sdc` sets a 2,353 ps clock (425 MHz) on `clk_i`. Every input,
`rst_ni` included, has a maximum input delay of 30 percent of the period and
a minimum of 30 ps, and is driven by a `BUFx2_ASAP7_75t_R`. Every output has
a maximum output delay of 30 percent of the period and a minimum of -30 ps,
and carries a load of 2.5 fF. There is no timing exception. The values are
set once, in `syn/ports.mk` (`KS_PORT_MAX_FRACTION`, `KS_PORT_HOLD_PS`,
`KS_PORT_DRIVING_CELL` and `KS_PORT_LOAD_FF`), which both this `config.mk`
and the synthesis flow's include. This `constraint.sdc`,
`clock_insertion.tcl` and the synthesis flow's `constraint.sdc` read them
from the environment, and an SDC stops with an error when they are not set.

The hold budget composes across a path between two units. A minimum output
delay of -30 ps makes every output hold its value for 30 ps after the clock,
and every input assumes no change before 30 ps, so what one unit is made to
give is what the next unit is allowed to assume. The budget is below the
least clock-to-output of the library's flip-flops at BC (32.2 ps, a
`DFFHQNx1` at its lightest load and fastest clock slew), so a flip-flop
that drives an output directly meets it without a hold buffer. The budget
does not cover a skew between the clock trees of two units, because each
unit's tree is built alone. `report.py` fails a unit whose final
constraints lack a driving cell or a load, or whose inputs assume more hold
time than its outputs give.

In the chip the clock tree is balanced across the units at the top level, so
the registers that drive a unit's inputs and take its outputs see about the
same clock insertion delay as the unit's own registers. Timed from the clock
port, a unit with a long clock tree would see its inputs arrive far too early
for hold and its outputs required far too early for setup, and no repair
could meet both. The port delays therefore count from the unit's own clock
insertion delay once the tree is built.

While the clock is ideal, before clock tree synthesis, the delays count from
the clock edge. After clock tree synthesis, `clock_insertion.tcl` (the flow's
`POST_CTS_TCL` hook) measures the mean clock arrival at the unit's
flip-flop clock pins at WC, picks the flip-flop whose clock pin is nearest
that mean,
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

These are the mean clock arrivals at the clock pins after clock tree
synthesis, with placement parasitics. The WC figures and ranges come from the
hook's line in the CTS log. The BC means were read from the same database
with OpenSTA (the minimum arrival of each pin, which is its BC arrival).
Before 1e5e292 the hook also counted the read clock pins of the macros, which
OpenSTA takes for registers, so the first tracker attempt's range up to
663.1 ps is set by its macros and its 516 flip-flops alone span 366.6 to
414.8 ps. The
`recovery_core_16` row counts its 10 macros too, and post-decode has none.
The second profile attempt's figures are from its run with the earlier
rule, whose clock tree is built before the hook and so does not depend on
it. The third and fourth attempts count flip-flops only.

| Unit | Clock pins | Mean at WC (ps) | Range at WC (ps) | Mean at BC (ps) |
|---|---|---|---|---|
| `tracker`, first attempt | 548 | 399.3 | 344.7 to 663.1 | 264.5 |
| `tracker`, second attempt | 516 | 388.3 | 358.4 to 406.6 | not read |
| `tracker`, third attempt | 843 | 413.8 | 370.2 to 454.6 | not read |
| `regs` | 3,523 | 264.9 | 238.8 to 296.0 | not read |
| `stripe` | 2,550 | 378.7 | 353.5 to 407.7 | not read |
| `profile`, second attempt | 2,126 | 1,059.4 | 934.0 to 1,417.6 | 730.6 |
| `profile`, third attempt | 2,565 | 822.9 | 783.7 to 877.7 | not read |
| `profile`, fourth attempt | 2,565 | 1,024.5 | 952.5 to 1,235.9 | not read |
| `intake` | 4,365 | 346.2 | 322.8 to 375.8 | not read |
| `enc_fetch` | 714 | 249.0 | 236.4 to 264.2 | not read |
| `enc_intake`, first attempt | 2,296 | 202.0 | 195.1 to 207.8 | not read |
| `enc_intake`, on the final RTL | 2,301 | 203.2 | 196.8 to 208.9 | not read |
| `postdec` | 3,224 | 242.2 | 226.8 to 257.5 | 145.7 |
| `recovery_core_16` | 1,810 | 280.3 | 264.1 to 296.7 | not read |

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
macros counted as cells, on the commit named in each row. Layout adds buffers
and tie cells to this count. The RAM FIFO address copies (e67eef4) reach
stripe and intake after their counts, and on e79d039 `make syn-stripe` gives
19,662 cells and `make syn-intake` 23,665. The reduced recovery, staging and
soft decoder rows also predate this release's changes to those units, and
only the profile, register and encoder rows were counted again. The full-size
figures in the last column come from `make syn-<unit>` (commits in
`syn/README.md`), except that of `recovery_core_16`, which is the count of
the `recovery_core` row, and those of the three encoder stages, which are
the `make syn-enc` run of the encoder of 58e5cf4. The `recovery_core`, `enc`
and `enc_crc` rows are counted only and are not laid out.

| Unit | Top | Parameters | Cells before layout | Counted on | Reason |
|---|---|---|---|---|---|
| `tracker` | `ks_tracker` | enterprise | 8,878 | 217a5de | |
| `health` | `ks_health` | `SETS=1024` | 29,039 with 32 macros (`make syn-health`) | 1b991bc | |
| `profile` | `ks_profile` | `NUM_MAP_PORTS=4` | 19,520 with 27 macros | 548bcf3 | |
| `stripe` | `ks_stripe` | enterprise | 20,465 | 2afb9ed | |
| `postdec` | `ks_postdec` | enterprise | 23,152 | d137a4c | |
| `intake` | `ks_intake` | enterprise | 23,533 | d137a4c | |
| `regs` | `ks_regs` | enterprise | 31,846 | 548bcf3 | |
| `enc` | `ks_enc` | enterprise | not counted | | count only |
| `enc_crc` | `ks_enc_crc` | enterprise | 18,969 | 548bcf3 | 165,737 cells for the whole encoder; count only, +168.5 ps before placement |
| `enc_fetch` | `ks_enc_fetch` | enterprise | 4,837 with 10 `fakeregfile_128x64` | 8213e31 | 165,737 cells for the whole encoder |
| `enc_intake` | `ks_enc_intake` | enterprise | 11,166 | 8213e31 | 165,737 cells for the whole encoder |
| `hard_dec_32` | `ks_hard_dec` | `LANES=32` | 54,502 | bc1e64e | 327,928 cells at 256 lanes |
| `recovery_16` | `ks_recovery` | `NUM_CTX=20`, `HOST_CTX=16`, `NUM_DIES=8`, `NUM_HARD_DEC=1` | 86,625 | bc1e64e | 105,739 cells at full size |
| `staging_16` | `ks_staging` | `NUM_SLOTS=16`, `NUM_CTX=20`, `NUM_READERS=2` | 94,211 | bc1e64e | 251,422 cells at full size |
| `soft_dec_32` | `ks_soft_dec` | `LANES=32`, `MAX_Z=64` | 128,383 | bc1e64e | 316,249 cells at full size |
| `recovery_core_16` | `ks_recovery_core` | `NUM_CTX=20`, `HOST_CTX=16`, `NUM_DIES=8`, `NUM_HARD_DEC=1` | 17,330 | ffd797d | 59,942 cells at full size (`recovery_core`, 8fd6634) |
| `recovery_core` | `ks_recovery_core` | enterprise | 59,942 | 8fd6634 | count only |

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
| `enc_crc` | `ks_enc_crc` (payload CRC and beat fork, with `ks_crc32` and two flop FIFOs) | enterprise | 18,969, no macro | In `make syn-enc` on e0413a1 the worst path (+1,116.8 ps) runs from the CRC state (`u_crc.u_crc32.state_q`) into its tail state register, and the third (+1,126.9 ps) from the intake's CRC job queue into the CRC's beat term register (`u_crc.u_crc32.beat_term_q`) |
| `enc_fetch` | `ks_enc_fetch` (AXI read address generation, with the 192-beat input FIFO) | enterprise | 4,837 with 10 `fakeregfile_128x64` | In `make syn-enc` on e0413a1 four of the ten worst paths end in this module: from the read address ready (`arready_i`) into its room count (`u_fetch.room_q`, +1,118.5 ps), from the read data valid (`rvalid_i`) into the FIFO's ready (+1,238.3 ps), and from the intake's CRC job queue through the CRC stage's beat pop into the FIFO's count and read pointer (+1,167.1 and +1,245.1 ps) |
| `enc_intake` | `ks_enc_intake` (descriptor checks, profile acquire and the job queues) | enterprise | 11,166, no macro | In `make syn-enc` on e0413a1 four of the ten worst paths end in this module: three in its output queue from the program request ready (`preq_ready_i`, +1,156.3 to +1,224.1 ps) and one in its acquire queue from the descriptor (`pdesc_i`, +1,243.9 ps) |
| `recovery_core_16` | `ks_recovery_core` (context table, die admission and event decision) | `NUM_CTX=20`, `HOST_CTX=16`, `NUM_DIES=8`, `NUM_HARD_DEC=1` | 17,330 with 10 `fakeregfile_32x46` | In `make syn-recovery` on 8a1eb0a the five worst paths (+419.3 to +534.1 ps) start at the recovery settings (`rec_cfg_i`) and end in this module's registers after the event decision (`ks_recovery_step`), for example `s2_entry_q` and `sreq_o` |

`ks_recovery_core` has 59,942 cells and 24 macros at the enterprise sizes
(the count row `recovery_core`, on 8fd6634), so it is laid out at the sizes
of the `recovery_16` row. Its three pipeline
stages and the decision between them do not depend on these parameters, and
its context table stays a RAM of macros at 20 contexts. On 63e2a54, with
this release's RTL, `make syn-recovery` gives a worst slack of +407.2 ps, and
its nine worst paths again start at the recovery settings (`rec_cfg_i`) and
end in this module (`u_core.s2_entry_q`, `rel_push_o`, `fin_o`, `sreq_o` and
others, +407.2 to +569.6 ps). The tenth runs from the job port into the
job's input slice in `ks_recovery` (+603.6 ps), outside this module.

The encoder's CRC stage holds two of the ten worst paths of `make syn-enc`
on e0413a1 (164,165 cells and 31 macros, +1,116.8 ps), and three of them on
557df57, before the intake's choice of cause 5 (13239e6, one select term).
The other eight end in the fetch and intake stages, and those two stages
are laid out (`enc_fetch` and `enc_intake`). On 58e5cf4, after the
intake's open job count and the completion queue of eight places, six of
the ten worst paths end in the fetch stage, two in the CRC stage and two in
the intake stage (+983.4 to +1,227.1 ps). The encoder's RTL is the same on
548bcf3, e0413a1 and 8213e31. On their own, timed like the CRC stage
below on 8213e31, the fetch stage has +1,090.8 ps before placement
(from `arready_i` into `room_q`) and the intake stage +1,258.5 ps (from the
acquire answer `acq_rsp_i` into its `kb_q` register).

On its own, the stage has a path that the whole encoder does not: the job at
the head of the intake's queue (`job_i`) reaches the beat and job ready
outputs (`in_ready_o`, `job_ready_o`) through the beat count compare, so the
path starts and ends at a port and carries both port budgets. The flow's own
synthesis step on 548bcf3, timed with `syn/flow/timing.tcl` and this
`constraint.sdc`, gives +168.5 ps on `job_i[9]` to `in_ready_o` (16 stages,
772.7 ps of logic) and +195.1 ps to `job_ready_o`, and the floorplan step's
repair leaves it at +168.5 ps. The units laid out before it lost between
289 and 551 ps of WC setup slack from synthesis to the routed block, so this
stage was not laid out. (The encoder's fetch and intake stages, laid out
since, lost 200 and 315 ps, and the profile's fourth attempt 617 ps.) In
the encoder the same logic starts at the intake's CRC job queue and ends at
the fetch unit's beat FIFO, with +1,167.1 ps in `make syn-enc` on e0413a1,
because there neither end carries a port budget.

No sub-block of the soft decoder is laid out. In the soft decoder row of
`make syn-ent` on e0413a1, with this release's soft decoder, the three worst
paths run between the decoder's modules: from the unload unit's column
register (`u_unload.col_q`) through the read-enable select of `ks_soft_dec`
into the row enables of the APP macros (+816.2 ps), from the write unit's
check write enable into the check RAM of the read unit (+990.6 ps), and from
`flush_q` into the row register of the edge FIFO (+1,090.9 ps). The module that holds
them is `ks_soft_dec` itself, with its APP, decision and hard-decision RAMs
and the edge FIFO, and its smallest row (`soft_dec_32`, 32 lanes and Z up to
64) had 128,383 cells when it was counted on bc1e64e, before this release's
soft decoder changes. The unload or read unit on its own would hold only one
end of each path.

### Units not laid out

The hard decoder and staging are not laid out. Each meets the period by more
than 900 ps before placement (+1,187.2 ps in `make syn-hard-dec` and +932.5 ps
in `make syn-staging`, both on 63e2a54), and each is several times the
40,000 cells that one run can take on this machine (327,928 and 251,422
cells).

## Results

These runs use the port rule above and the RTL of this release for their
unit, except the first two tracker attempts, which hold the tracker before
19cbc71, and the first `enc_intake` attempt, which holds the intake before
58e5cf4. The figures of the finished runs come from `make pnr-report` after
parasitic extraction of the routed block. Cells count every logic, buffer
and tie cell, without fill and tap cells. Slack is in ps.

| Unit | Commit | Cells | Macros | Area (um2) | Die (um2) | Routed nets | Router DRC | WC setup WNS / TNS | WC hold WNS / TNS | BC setup WNS / TNS | BC hold WNS / TNS | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `recovery_core_16` | 63e2a54 | 18,785 | 10 | 3,343.3 | 8,642.5 | 20,664 of 20,664 | 0 | +17.9 / 0.0 | +61.9 / 0.0 | +610.8 / 0.0 | +2.3 / 0.0 | pass |
| `recovery_core_16`, with the health taps | 12d6784 | 18,571 | 10 | 3,335.5 | 8,609.2 | 20,446 of 20,446 | 0 | +16.2 / 0.0 | +48.8 / 0.0 | +638.4 / 0.0 | +9.2 / 0.0 | pass |
| `postdec` | 1e5e292 | 24,692 | 0 | 3,428.4 | 7,888.6 | 26,123 of 26,123 | 0 | +460.1 / 0.0 | +68.0 / 0.0 | +1,092.0 / 0.0 | +30.7 / 0.0 | pass |
| `postdec`, with the health taps | 12d6784 | 26,016 | 0 | 3,641.3 | 8,363.3 | 27,467 of 27,467 | 0 | +389.1 / 0.0 | +60.2 / 0.0 | +1,060.3 / 0.0 | +26.7 / 0.0 | pass |
| `stripe` | 10b536e | 20,698 | 8 | 10,220.4 | 26,447.9 | 21,724 of 21,724 | 0 | +578.3 / 0.0 | +81.4 / 0.0 | +1,197.3 / 0.0 | +14.1 / 0.0 | pass |
| `tracker`, first attempt | 63e2a54 | 15,975 | 32 | 10,452.2 | 34,252.8 | 17,922 of 17,922 | 0 | -40.1 / -273.4 | +92.7 / 0.0 | +816.3 / 0.0 | +5.2 / 0.0 | fail |
| `tracker`, second attempt | 10b536e | 12,820 | 32 | 10,218.3 | 34,252.8 | 14,767 of 14,767 | 0 | -30.2 / -30.5 | +92.1 / 0.0 | +884.0 / 0.0 | -0.8 / -0.8 | fail |
| `tracker`, third attempt | 217a5de | 14,747 | 32 | 10,565.5 | 34,937.2 | 16,680 of 16,680 | 0 | +487.9 / 0.0 | +69.6 / 0.0 | +1,194.4 / 0.0 | +1.0 / 0.0 | pass |
| `tracker`, with the erase queue and walk | 45669e7 | 19,367 | 32 | not recorded | not recorded | 21,301 of 21,301 | 0 | +489.6 / 0.0 | +67.2 / 0.0 | +1,130.2 / 0.0 | +15.0 / 0.0 | pass |
| `tracker`, on the shared banked line memory | 12d6784 | 18,554 | 32 | 11,205.9 | 37,724.9 | 20,475 of 20,475 | 0 | +453.2 / 0.0 | +65.9 / 0.0 | +1,074.9 / 0.0 | +25.2 / 0.0 | pass |
| `health`, first attempt (macros 4 um apart) | d378a2a | not reported | 32 | not reported | core 42,808 | not routed | 10,974 after the first pass | not reached | not reached | not reached | not reached | stopped |
| `health`, second attempt (macros 12 um apart) | 3d3888b | 34,030 | 32 | 13,346.8 | 44,526.1 | 36,197 of 36,197 | 0 | +661.2 / 0.0 | +57.8 / 0.0 | +1,257.5 / 0.0 | +26.2 / 0.0 | pass |
| `health`, on the shared banked line memory | e6b501d | 32,635 | 32 | 13,267.1 | 44,568.7 | 34,798 of 34,798 | 0 | +578.2 / 0.0 | +57.2 / 0.0 | +1,271.0 / 0.0 | +21.2 / 0.0 | pass |
| `regs` | 548bcf3 | 33,187 | 0 | 4,136.4 | 9,629.1 | 33,389 of 33,389 | 0 | +620.3 / 0.0 | +80.7 / 0.0 | +1,311.1 / 0.0 | +30.0 / 0.0 | pass |
| `regs`, with the health registers | cdc536a | 36,443 | 0 | 4,448.5 | 10,217.8 | 36,657 of 36,657 | 0 | +674.1 / 0.0 | +83.7 / 0.0 | +908.0 / 0.0 | +37.9 / 0.0 | pass |
| `profile`, third attempt | 548bcf3 | 24,979 | 27 | 82,439.1 | 208,195.1 | 25,714 of 25,714 | 0 | -286.9 / -696.0 | +74.1 / 0.0 | +587.3 / 0.0 | +11.6 / 0.0 | fail |
| `profile`, fourth attempt | ccc9ee2 | 24,888 | 27 | 82,642.9 | 276,942.2 | 25,586 of 25,586 | 0 | +184.8 / 0.0 | +65.2 / 0.0 | +747.7 / 0.0 | +21.1 / 0.0 | pass |
| `intake` | 1402f79 | 24,264 | 6 | 5,103.3 | 13,266.0 | 24,611 of 24,611 | 0 | +679.5 / 0.0 | +80.5 / 0.0 | +1,126.7 / 0.0 | +4.9 / 0.0 | pass |
| `enc_fetch` | 1402f79 | 6,408 | 10 | 3,545.3 | 9,323.2 | 7,221 of 7,221 | 0 | +891.1 / 0.0 | +64.6 / 0.0 | +1,282.1 / 0.0 | +6.1 / 0.0 | pass |
| `enc_intake`, first attempt | 1402f79 | 11,258 | 0 | 1,726.0 | 4,682.1 | 11,330 of 11,330 | 0 | +943.8 / 0.0 | +96.7 / 0.0 | +1,330.2 / 0.0 | +45.0 / 0.0 | pass |
| `enc_intake`, on the final RTL | 58e5cf4 | 11,296 | 0 | 1,734.1 | 4,704.9 | 11,368 of 11,368 | 0 | +797.6 / 0.0 | +99.5 / 0.0 | +1,246.4 / 0.0 | +44.1 / 0.0 | pass |

### Runs under the composed hold budget

These runs take the hold budget, driving cell and load of the Constraints
section. The other units were not laid out again under it, so their rows
above hold the earlier budget of +117.65 ps on every input and output.

| Unit | Commit | Cells | Macros | Area (um2) | Die (um2) | Routed nets | Router DRC | WC setup WNS / TNS | WC hold WNS / TNS | BC setup WNS / TNS | BC hold WNS / TNS | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `enc_fetch` | 273da8d | 6,528 | 10 | 3,555.9 | 9,323.2 | 7,338 of 7,338 | 0 | +889.0 / 0.0 | +31.5 / 0.0 | +1,285.9 / 0.0 | +0.7 / 0.0 | pass |
| `enc_intake` | 273da8d | 11,293 | 0 | 1,733.3 | 4,704.9 | 11,361 of 11,361 | 0 | +890.9 / 0.0 | +19.4 / 0.0 | +1,304.8 / 0.0 | +21.9 / 0.0 | pass |
| `recovery_core_16`, read number taken at issue | 2b62f38 | 17,601 | 10 | 3,228.0 | 8,337.0 | 19,485 of 19,485 | 0 | +29.9 / 0.0 | +44.2 / 0.0 | +627.5 / 0.0 | +15.2 / 0.0 | pass |
| `intake` | 273da8d | 24,339 | 6 | 5,109.8 | 13,266.0 | 24,687 of 24,687 | 0 | +663.2 / 0.0 | +45.1 / 0.0 | +1,152.7 / 0.0 | -4.6 / -14.2 | fail |

The four ran one at a time on 4 cores beside simulation builds. `enc_fetch`
took 23 minutes and its router peaked at 4.3 GB, `enc_intake` 47 minutes
at 4.6 GB and `recovery_core_16` 61 minutes at 6.8 GB. Their clock
insertion delays at WC were 252.3, 200.5 and 271.5 ps. The worst setup path
of `recovery_core_16` is again from `rec_cfg_i` into `s2_entry_q`, and its
worst hold path at BC from `s2_entry_q` into the context RAM. Its worst
input hold paths, from `sevt_i` into `event_q`, have +44 ps at WC. In
`enc_intake` an output driven from a flip-flop through an inverter and the
flow's output buffer holds for about 62 ps at BC, 32 ps more than the
budget asks. `intake` took 102 minutes on its first attempt under the
budget and misses hold at BC by 4.6 ps on four paths from `info_ctx_i`
into the read address of its information RAM macro (`u_info`). The
macro's read clock arrives 59 ps after the port reference and the macro
asks for 50 ps of hold, while the input is assumed to change 30 ps after
the reference. No second attempt was made.

The worst setup path of `recovery_core_16` runs from the recovery settings
(`rec_cfg_i`) through the event decision into `s2_entry_q`, and its worst
hold path at BC from `s2_entry_q` into the context RAM. The run took 103
minutes, 25 of them before detailed routing, and its router peaked at about 7 GB.
The worst setup path of `postdec` runs from the payload input (`pay_i`) into
the CRC's beat term register, and its worst hold path lies between two
completion flags. It took 103 minutes, 28 of them before detailed routing, and its
router peaked at 8.2 GB after four iterations of detailed routing (5,939,
764, 488 and 10 violations, then none).
The event pipeline with the health taps (12d6784) has the same worst paths:
setup at WC from `rec_cfg_i` into `s2_entry_q` (+16.2 ps), hold at BC from
`s2_entry_q` into the context RAM (+9.2 ps). It took 40 minutes on 4 cores,
and its router peaked at about 6.9 GB.
The tracker on the shared banked line memory (`rtl/lib/ks_ram_banked.sv`,
12d6784) passes on its first attempt. Its worst setup path at WC runs from
the settings input (`cfg_i`) into the erase queue entry (`erase_entry_q`),
and its worst hold path at BC from the memory's write line to its held line
(`u_lines.held_line_o`), 25.2 ps against 15.0 ps before. It took 59 minutes
on 4 cores, and its router peaked at about 13.7 GB.
The post-decode run with the health taps (12d6784) has the same worst setup path, from
`pay_i` into `u_write.u_crc.beat_term_q`, and its worst hold path at BC runs
from `info_for_cpl_q` to `rsp_for_cpl_q`. It took 39 minutes on 4 cores, and
its router peaked at about 8.6 GB.

The health monitor's first attempt (d378a2a, its macros 4 um apart) left
10,974 violations after the first pass of detailed routing, and the kernel
stopped its router at 18 GB, 56 minutes into detailed routing. Its second
attempt spaces the macros 12 um apart, as the tracker's and the profile's
are, on the RTL of this release (3d3888b, whose health RTL is that of
e67b6e7). It took 98 minutes in all on two threads, left no routing violation, and
its router held about 15 GB.

The monitor on the shared banked line memory (`ks_ram_banked`, e6b501d)
passed on its first attempt with the same macro spacing. Its worst setup path
at WC runs from the table's forwarding select (`u_table.u_from_commit_q`) into
the compare line register (`c_line_q`), and its worst hold path at BC from a
bank's registered write set into one line macro. It took 59 minutes on 4
cores, 44 of them in detailed routing, and its router peaked at 19.5 GB, so
it cannot run beside any other large build on this machine.

The worst setup path of `stripe` runs from the beat count register into the
CRC's beat term register, and its worst hold path at BC from the write
address copy of its queue into the queue's macro. It took 123 minutes, 93 of
them in detailed routing, and its router peaked at 11.6 GB.

The tracker failed its first two attempts, each time on paths into the line
memory's macros. In the first attempt (63e2a54, before the macro clock
pairing) five paths from one line macro to another through the forwarding
logic into the write data of the line memory missed setup at WC. On the worst
path the launching macro's clock arrives at 546.3 ps and the capturing
macro's at 402.9 ps, and the data passes sixteen hold buffers that the repair
had added against the early inputs of that macro. That run took 191 minutes,
135 of them in detailed routing, and its router peaked at 11.1 GB.

The second attempt (10b536e) used the macro clock pairing, and the repair
after clock tree synthesis added 1,039 hold buffers instead of 2,207. Two
paths from the set register of the request in the lookup pipeline
(`b_set_q`) through the forwarding compare into the write data of line
macros miss setup at WC by 30.2 and 0.3 ps. The capturing macro clock
arrives at 361.0 ps against 261.9 ps at the launching register, and the
data carries eight hold buffers (266 ps) added against that skew. One
path from `b_set_q` into the write enable of another line macro misses hold
at BC by 0.8 ps, where the macro clock arrives at 347.3 ps against 152.8 ps.
The run took 114 minutes, 85 of them in detailed routing, and its router
peaked at 11.0 GB.

The third attempt (217a5de) lays out the tracker whose line macro inputs all
come straight from flops (see the tracker rows in `syn/README.md`), and it
passes. Its macro clocks still arrive late, so the repair after clock tree
synthesis added 1,215 hold buffers, all on the flop to macro paths, with no
setup violation in the way. The worst setup path at WC now runs from
`b_set_q` through the bank select of the line read and the tag compare into
the line write register (`write_line_q`, +487.9 ps), and no path ends at a
macro. The worst hold path is at BC, from a read enable flop
(`read_idle_q[2]`) through sixteen hold buffers into the read enable of the
first macro of bank 2, whose clock arrives at 434.7 ps against 200.3 ps at
the flop (+1.0 ps). That macro's clock pin hangs on an upper tree buffer
over a 316 ps wire. The global route estimate of the same path was -10.3 ps
after the last repair, so the margin depends on the extraction. The run took
57 minutes, 16 of them before detailed routing and 38 in it (seven
iterations, from 7,056 violations to none), and its router peaked at
12,615,912 KB. It ran before the port fractions moved to `syn/ports.mk`
(32c2135), with the same values in this `config.mk`.

The registers (548bcf3, with the encoder's ports and counters) pass on
their first attempt. Their worst setup path at WC runs from the latched APB
address (`acc_q.addr`) through the decode of a log read, whose pop frees a
place in the error log, and the choice of the error kept in each entry into
that entry (`u_log.log_mem_q`, +620.3 ps). Their worst hold path at BC lies
within the APB state register (`state_q`, +30.0 ps). The BC setup figure is
the recovery check of `rst_ni` at the error log's flops. The run
took 53 minutes, 9 of them before detailed routing and 42 in it (seven
iterations, from 15,956 violations to none), and its router peaked at
10,603,144 KB.

The registers were laid out again on cdc536a, the RTL of version 1.2 with
the health registers and statistics, and pass on their first attempt. The
worst setup path at WC runs, as before, from the error log's source valid
flag (`u_log.src_valid_q`) into an entry of the log (`u_log.log_mem_q`,
+674.1 ps), and the worst hold path at BC lies within the APB state register
(`state_q`, +37.9 ps). Its router was stopped by the kernel in the first
iteration of detailed routing, at 11.8 GB, while other builds ran beside it.
The run was resumed from its global route database (`5_1_grt.odb`) with the
same settings, so the detailed routing, the final step and the result script
ran again in full. The resumed detailed routing took 49 minutes and peaked at
11.9 GB.

The third profile attempt (548bcf3, with the encoder's ports and the
encodable check) ran to the end after the work on this version had stopped,
and fails setup at WC on five endpoints. All five paths start at the list
RAM's row select (`u_list.g_macro.read_row_q[0]`) and run through the read
data select of its 15 macros into the list fetch's output and skid
registers (`u_list_fetch.list_o[3]` -286.9 ps, `skid_q[3]` -255.9 ps, then
bits 5 and 8, down to -27.2 ps). The 15 macros sit side by side in one row
361 um wide with no standard cell row between them, so the select's cells
lie beyond the row's end: on the worst path the row select passes twelve
buffers in 1,137 ps before it reaches the first select gate, and one wire
of 44 fF into a later select gate adds 525 ps. The data path takes 2,591 ps
of the 2,353 ps period. At the global route estimate this path missed by
433.15 ps, and the detailed route's extraction cut the miss to 286.9 ps. The
clock reaches the flip-flops at 822.9 ps on average at WC (783.7 to 877.7 ps
over 2,565 clock pins). The worst hold path at BC runs from the LLR table
state (`u_llr.state_q[3]`) into a macro of the LLR table (+11.6 ps). The run
took 84 minutes, 18 of them before detailed routing and 56 in it (seven
iterations, from 6,439 violations to none), and its router peaked at
14,374.7 MB.

The fourth profile attempt (ccc9ee2) lays out the same RTL with its macros
12 um apart (`MACRO_PLACE_HALO` of 6 um by 2 um in `config.mk`) in a core at
30% utilization (`units.txt`), so that cell rows run between the list RAM's
macros, and it passes. No path through the list RAM's read select is among
the five worst at either corner. Its worst setup path at WC runs from the
map port's ready input (`map_ready_i[1]`) into the map fetch's output
register (`u_fetch.map_o[141]`, +184.8 ps), and its worst hold path at BC
from the LLR table's clear flag (`u_llr.clear_q`) into a macro of the LLR
table (+21.1 ps). The die is a third larger than the third attempt's, and
the clock tree is longer: the flip-flops' clocks arrive at 1,024.5 ps on
average at WC, against 822.9 ps. The run started at the flow's first step
and its process ended in the second iteration of detailed routing, with no
error in its log and no cause found. It was resumed
from its global route database (`5_1_grt.odb`) with the same settings and
four router threads instead of three, so the detailed routing, the final
step and the result script ran again in full. It took 14 minutes before
detailed routing and 55 in it (five iterations, from 5,712 violations to
none; the stopped run's first iteration had also ended at 5,712), and its
router peaked at 23,632.4 MB, near the whole memory of this machine.

Intake (1402f79, its RTL of this release) passes on its first attempt with
this port rule. Its worst setup path at WC runs from the context release
input (`crel_i`) into the flop array of its context recycle queue
(`u_recycle`, +679.5 ps), and its worst hold path at BC from the pending
descriptor register (`u_pending.out_data_o`) into a macro of its context
information RAM (`u_info`, +4.9 ps). It took 27 minutes, 8 of them before
detailed routing and 15 in it (five iterations, from 5,293 violations to
none), and its router peaked at 8,989.4 MB.

The encoder's fetch and intake stages (1402f79) pass on their first
attempt. The fetch stage's RTL is the same in this release, and the intake
stage's changed after this run (see below). The fetch stage's worst setup path at
WC runs from the read address ready (`arready_i`) into its address register
(`addr_q`, +891.1 ps), and its worst hold path at BC from the FIFO's write
address copy (`u_fifo.g_ram.ram_waddr_q`) into one of the FIFO's macros
(+6.1 ps). It took 14 minutes, 3 of them before detailed routing and 10 in
it (seven iterations, from 1,819 violations to none), and its router peaked
at 8,819.9 MB. The intake stage's worst setup path at WC runs from the
order ready input (`order_ready_i`) into its order queue (`u_order`,
+943.8 ps), and its worst hold path at BC lies within the answer queue's
write pointer (+45.0 ps). It took 13 minutes, 4 of them before detailed
routing and 7 in it (four iterations, from 2,402 violations to none), and
its router peaked at 4,622.1 MB.

The intake stage was laid out again on 58e5cf4, whose intake counts each
program job until its completion leaves the port. It passes with +797.6 ps
of setup at WC, from the descriptor valid input (`pdesc_valid_i`) into the
pending descriptor queue (`u_pending`), and +44.1 ps of hold at BC within
the CRC job queue's count (`u_crc.count_o`). It took 18 minutes beside a CI
run, 5 of them before detailed routing and 11 in it (five iterations, from
2,688 violations to none), and its router peaked at 4,722.8 MB.

Post-decode has no macros, so the pairing and the flip-flop reference leave
its run as it would have been before 1e5e292. The `recovery_core_16` run
predates the pairing.

Runs that did not reach the result script have no `ks_results.rpt`, so
`make pnr-report` lists them as errors. Their figures below come from the
flow's global route report (`reports/asap7/<unit>/base/5_global_route.rpt`),
which times the block with global route parasitics after the last repair, so
they are estimates and not a pass.

| Unit | Port rule | Commit | Step reached | Setup WNS after global route | Hold WNS after global route |
|---|---|---|---|---|---|
| `profile`, first attempt | fixed latency | `cd800ac` | stopped in global route | not reported | -239.9 (BC, `llr_rsp_o[23]`, during repair) |
| `tracker` | fixed latency | `cd800ac` | stopped in detailed routing | -166.10 (WC) | -58.23 |
| `profile`, second attempt | reference register | `88b9eb3` | stopped in the first iteration of detailed routing | +16.17 (WC) | -10.98 (BC) |
| `postdec`, first attempt | reference register | `88b9eb3` | stopped in the second iteration of detailed routing | +460.22 (WC) | +32.96 (BC) |

The second profile attempt has its worst hold path at BC from a register into
the write data of the column map macro (`u_colmap`), whose clock pin sits at
the end of a 470 ps clock wire (1.1 ns slew). Each of these runs was stopped
because the time ran out, not on a failed check. The second post-decode run
passed (table above).

An earlier round laid out the tracker and intake with every port delay
counted from the clock edge, and both passed: the tracker (RTL before
67d0caa) with +32.8 ps of WC setup and +37.0 ps of BC hold, and intake
(d137a4c) with +810.6 ps and +3.6 ps, both routed and DRC clean. In that
round the profile missed hold on its inputs by up to 276.78 ps after global
route, because its clock reaches the registers about 0.8 ns after the clock
port, which led to the port rule above.
