# Cassis-L1CT

Cassis-L1CT is a regional Level-1 calorimeter trigger processor. One chip takes 832 trigger
towers per bunch crossing on 24 input lanes and their out-of-time bits on three more, rejects
out-of-time deposits where you enable it, finds jets, e/γ and τ candidates and energy sums,
and sends the twelve highest objects of each class on three output lanes at a fixed latency of
32 cycles of its 400 MHz clock. Accepted crossings are read out on a 256-bit AXI4-Stream
master. Configuration is through APB4. The design is specified in the Cassis-L1CT interface
specification, in the doc folder.

This is release 1.1, which adds tower timing bits and out-of-time rejection to release 1.0.
Every feature in the table below is specified, modelled and tested at the top level.

```
 27 lanes ──> link_rx ──> tower_cal ──┬──> window ──┬──> jet_finder ──> jet_sort ─────────┐
 (64 bit)     lock, CRC,   gain,      │    9-row    │     24 slots,     bitonic 24 -> 12   │
              deskew       rejection  │    buffer   ├──> cluster ──┬──> merge_sort (e/γ) ──┤
                │  │                  │             │    seeds,    └──> merge_sort (τ) ────┤
                │  │                  ├──> pileup ──┘    H/E, shape     isolation by ρ     │
                │  │                  │    ρ per ring ─────────────────────^               │
                │  │                  ├──> energy_sums (ET, HT, MEx, MEy) ─────────────────┤
                │  │                  └──> out-of-time counts ─────────────────────────────┤
                │  └── spy (64 crossings, APB read-back)                                   v
                └──────── link status ─────────────────────────────────────────────> out_framer ──> 3 lanes
                                                                                           │ record
 fast commands ──> ctrl (APB4, banks, timebase, rate counters) ── L1A ──> readout: ring 512,
 APB4 <──────────>                                       descriptors, derandomizer 16 ──> AXI4-Stream, busy
```

## Features

| Unit | Function |
|---|---|
| `l1c_link_rx` | 27 lane receivers (24 tower lanes and 3 timing lanes; lock FSM, header check, CRC-32), 32-word elastic buffers in register-file macros, alignment to crossing zero with the 16-cycle window, masking, link status, lane counters, lane words for the spy buffer, out-of-time bits beside the raw towers |
| `l1c_tower_cal` | 96 calibrators a cycle, four-segment gain per column for ECAL and HCAL, out-of-time rejection per kind with a column mask and a raw ceiling, per-crossing counts of flagged and rejected deposits, two banks |
| `l1c_pileup` | ρ per η ring from a reciprocal table, two cycles after the last row |
| `l1c_window` | 3×3, 5×5, 9×9 sums and strict and loose maxima for 84 sites a cycle |
| `l1c_jet_finder` | seeds in the global order, 24 fixed slots, ρ subtraction, η scale |
| `l1c_jet_sort` | bitonic network, top twelve of 24 |
| `l1c_cluster` | e/γ and τ seeds on all 84 sites a cycle, H/E veto, shower shape, ET, raw isolation, 28 fixed slots per class |
| `l1c_merge_sort` | two instances: presort of each cycle's 28 candidates, one-cycle rank merge into the held twelve, isolation with the crossing's own ρ |
| `l1c_energy_sums` | ET, HT over all 24 jet candidates, MEx and MEy from a generated cos and sin table, masks, thresholds, saturation |
| `l1c_out_framer` | three output lanes at the fixed slot, CRC-32, link quality word, crossing record with the out-of-time counts |
| `l1c_readout` | 512-crossing ring in SRAM macros, windows of 1 to 5, 32 descriptors, 16-event derandomizer, AXI4-Stream master, busy |
| `l1c_spy` | 64 crossings of all 27 input lanes in SRAM macros, armed at once or at a crossing, read back over APB |
| `l1c_ctrl` | APB4 slave and configuration bus, bank switch, fast-command decoder and local timebase. Fast-command counters (`CNT_L1A`), the `EVENT_COUNT` event number sent to the readout with each accept, and rate counters over a programmable number of orbits |

Memories sit behind two wrappers in `rtl/mem`: `l1c_ram_sp` (one port, ASAP7 fakeram macros)
and `l1c_ram_dp` (one write and one read port, flops up to 4,096 bits and fakeregfile macros
above, or at any size with `ForceMacros`, as for the lane elastic buffers). The derandomizer's 16-entry header table is read by two ports in the same cycle, so it
stays a flop array outside the wrappers. Per-crossing results that wait for a later stage (the ρ
of the jet finder and of the merge sorters, the towers of the energy sums and the five inputs of
the framer) sit in `l1c_serial_store`, which indexes an `l1c_ram_dp` by the low bits of the
crossing serial and carries a bound serial-match assertion, which fires on any read that misses.
The energy sums store alone may miss a read before its first write after reset, which happens
only when its tower bus runs on through reset, as in its unit testbench. The framer's sums store
also passes a write through to a read of the same cycle.

The C register header is `sw/l1c_regs.h`.

## Running

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, gcc and GNU make. The
synthesis, layout and gate-level targets also need the OpenROAD flow scripts (`FLOW_HOME`) with
the ASAP7 platform and Icarus Verilog.

| Command | What it does |
|---|---|
| `make test` | model self-test, unit testbenches and the top-level test list, built once with line, branch and cover point counters |
| `make coverage` | the coverage report from the counts that the last `make test` left (it runs the tests first when those are missing or stale) |
| `make lint` | Verilator `-Wall` and slang on the shipped build and its checkers |
| `make elab` | Yosys reads the design and checks for latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs of `dv/formal/*.sby` at reduced sizes |
| `make mutants` | applies the mutant table to copies of the RTL and runs each unit test |
| `make run SCENE=pileup N=20000 SEED=11` | pileup through the lane models, checked against the C model over DPI |
| `make run SCENE=oot N=20000 SEED=11 [OOT_MEAN=100] [REJECT=1]` | in-time and out-of-time pileup with rejection (`cfg/oot.cfg`), checked against the C model, with the out-of-time study of jet and e/γ ET against the in-time truth |
| `make run SCENE=jet ETA=12 PHI=5 ET=240` | one jet placed by hand |
| `make run SCENE=links SKEW=16 DROP_LANE=7 CRC_ERR=3` | lane deskew, loss and CRC errors |
| `make run SCENE=readout L1A_MEAN=40 BURST=8 WINDOW=5 SINK_READY=50` | readout under backpressure |
| `make run SCENE=reconfig` | bank switch at an orbit boundary under traffic |
| `make run SCENE=readout ARGS="+CONFIG=dv/tests/cases/busy_levels.cfg +BUSY_CHECK=1 +WINDOW=2 +SINK_READY=20"` | `busy_o` against programmed busy levels |
| `make run SCENE=dense` | 28 e/γ and τ candidates in one row group, more than twelve per crossing |
| `make run SCENE=sums ARGS="+CONFIG=dv/tests/cases/sums.cfg +QUADRANT=2 +ORBIT=200"` | known ET, HT, MEx and MEy, masks, thresholds and saturation |
| `make model && ./build/l1c_model --scene plateau --config cfg/default.cfg --dump` | the C model alone |
| `make synth` | every stale unit synthesized by the stock OpenROAD flow on ASAP7, the unit netlists linked under the top and timed as a whole in OpenSTA |
| `make synth DESIGN=<unit>` | one unit |
| `make pnr` | every layout of the layout table (each unit, or its parts, at the size `syn/pnr_units.txt` gives), several at a time within `PNR_MEMORY_GB` (85% of the machine's memory unless set) and `PNR_CORES`, then `make pnr-table`; fails when a flow step stops or any layout misses, outside CI |
| `make pnr DESIGN=<unit> [GEOMETRY=reduced]` | layout of one unit |
| `make pnr-table` | the layout table below from the flow's reports, failing on a missing report or any violation |
| `make gls GLS_MODE=verilator\|icarus GLS_RTL_UNITS="<units>"` | the top's netlist in Verilator with the top testbench (`jet_single`), or in Icarus from X through reset, with the named units taken from the elaborated RTL |
| `make unit [GEOMETRY=reduced]` | the unit testbenches alone |
| `make pnr DESIGN=<part> GEOMETRY=reduced PARAMS="<name> <value>"` | layout of one part with its top parameters |

`COVERAGE=` gives a build without counters. `GEOMETRY=reduced` builds the reduced layout
geometry of the package (`L1C_GEOMETRY_REDUCED`): 8 η columns (4 core columns), 6 tower lanes beside the 3 timing lanes,
4 jet and 4 cluster slots, a 16-crossing spy buffer, an 8-entry descriptor queue and a 4-event
derandomizer, with the rows, beats, pipelines and number formats unchanged. The timing lanes are
lanes 6 to 8, and the link quality word's fields follow the tower lanes: aligned in bit 12,
realign needed in 13, the bank in 14, and timing lane `6 + t` missing in `15 + 2t` and CRC
error in `16 + 2t`. `make lint`,
`make elab`, `make unit`, `make synth DESIGN=<unit>` and `make pnr DESIGN=<unit>` take it, and the
top's `make synth` and `make pnr` stop when it is given. `make unit
GEOMETRY=reduced` runs every unit testbench except those of the control unit, its rate counters and the RAM wrappers, each against its own
reference. The C model and the top-level testbench cover the full geometry only.

The test plan, in the doc folder, maps the features, corner cases, error cases and review
findings to their tests and cover points.

CI runs `.ci/run`, which calls `make formal`, `make lint`, `make elab`, `make test`,
`make mutants` and `make coverage`.

## Measured results

Every figure below was measured on this repository with the command in its row. The `make test`,
`make mutants`, `make formal` and `make coverage` figures come from one `.ci/run` of commit
2fc8989 on a clean clone with an empty HOME. The `make run` figures come from a build of commit
655b0a7, whose RTL, testbench and model are those of this README's commit, made with
`COVERAGE=`. The unit tests of the readout, the framer, the control unit and the RAM wrapper
draw every random number from streams of their own, seeded from the `seed` plusarg, so their
stimulus depends on that seed alone, and not on `+verilator+seed` or on the order in which the
simulator runs the processes of an edge.

| Target | Requirement | Result | Measured by |
|---|---|---|---|
| Fixed latency | at most 48 cycles, the same on every crossing | 32 cycles on every crossing of every top-level test, skew 0 to 16 | `make run SCENE=pileup N=20000 SEED=11`, `make run SCENE=links SKEW=16 DROP_LANE=7 CRC_ERR=3`, `make test` |
| Crossings without a gap | 20,000 at full occupancy | 20,321 crossings, one frame each, consecutive numbers, no frame header, object, sums or timing mismatch | `make run SCENE=pileup N=20000 SEED=11` |
| Jet ET residual | 99.5% within max(1 LSB, 1%) above 20 GeV | 29,568 of 29,568 jets (100%), no exclusion or order violation among 35,450 jets | `make run SCENE=pileup N=20000 SEED=11` |
| Jet ET residual with out-of-time pileup | the same, on the out-of-time scene with rejection | 65,960 of 65,960 jets (100%) among 71,466 jets, 20,321 crossings without a mismatch | `make run SCENE=oot N=20000 SEED=11` |
| e/γ ET residual | same, with exact positions | 7,633 of 7,633 candidates (100%), 11,919 e/γ and 227,037 τ objects with no field mismatch | `make run SCENE=pileup N=20000 SEED=11` |
| e/γ ET residual with out-of-time pileup | the same, on the out-of-time scene with rejection | 7,100 of 7,100 candidates (100%), 25,370 e/γ and 243,852 τ objects with no field mismatch | `make run SCENE=oot N=20000 SEED=11` |
| Readout | nothing lost, busy never raised at one accept per 40 crossings | 20,321 crossings, 504 accepts in the 19,866 crossings with accepts on (one per 39.4 crossings), 504 events, none dropped, busy never rose after accepts started | `make run SCENE=readout L1A_MEAN=40 BURST=8 WINDOW=5 SINK_READY=50` |
| Readout, three bursts within 39 crossings | busy never raised | 14 events pending with seed 1, busy low, the same with and without coverage counters | `make test` (`l1c_readout`), also `make unit COVERAGE=` |
| Tests | every test passes | 155 of 155 (model self-test, 15 unit testbenches, 139 top-level tests) | `make test` |
| Mutants | every one killed or proved equivalent, at most two waived | 62 rows: 60 killed, rows 19 and 65 proved equivalent, none waived, none surviving | `make mutants` |
| Line and branch coverage | 90% each | 97.6% of 792 line points and 98.4% of 973 branch arms in the RTL | `make coverage` |
| Cover points | every one hit or waived with a reason | 217 of 217 hit, none waived | `make coverage` |
| Formal | ordering, nothing lost, progress, at small sizes | nine proofs pass, all unbounded: readout event order, drops only under busy and sink service, output frame order, the frame at its fixed slot and header spacing, lane alignment against skew with tower and timing lanes, bank switch at crossing zero, merge sorter rank placement | `make formal` |
| CI time | half an hour on 8 cores, under 180 CPU-minutes | 23 minutes 1 second on this 8-core machine beside two or three layouts, the linked top's timing and a gate-level build, 95 CPU-minutes (5,361 s user, 317 s system), peak 1.8 GB. The longest top-level tests took 223 s (`readout_overwrite_wrap`), 214 s (`rates_saturate`) and 209 s (`counters_saturate`) | `.ci/run` on a clean clone with an empty HOME |

### Out-of-time study

`make run SCENE=oot N=20000 SEED=11` adds deposits of the previous and next crossings, with their
out-of-time bits set, to the in-time pileup of each crossing, and rejects them as `cfg/oot.cfg`
sets (every column, both ceilings at raw 16). The C model prints the jets and e/γ candidates above
20 GeV against the in-time truth, the same crossings without their out-of-time deposits, once
with rejection off and once with it on, over the 20,496 crossings that the testbench generates. This
is a measurement of the rejection, not a target, and the model guide in the doc folder defines
its columns and gives the same study run by the model alone.

| Class | Rejection | Truth | Matched | Extra | Mean excess |
|---|---|---|---|---|---|
| Jets | off | 29,676 | 28,809 | 53,295 | 34.6 GeV |
| Jets | on | 29,676 | 29,001 | 34,057 | 24.9 GeV |
| e/γ | off | 7,688 | 4,894 | 257 | 4.0 GeV |
| e/γ | on | 7,688 | 7,034 | 537 | 2.6 GeV |

The scene sets the bit only on a deposit whose out-of-time part exceeds its in-time part, and the
ceiling keeps every deposit above raw 16, so rejection removes only part of the out-of-time
energy that the jets collect.

Every proof except `bank_switch`, which runs at full size, runs at a reduced size, which its `dv/formal/*.sby` file states.

## Synthesis

Each unit is synthesized by the stock OpenROAD flow on ASAP7 from `syn/config.mk` and
`syn/constraints.sdc` at 2,500 ps and timed at the slow corner (WC). `make synth` keeps a hash of
each unit's inputs (its sources, `syn/config.mk` and the SDC, but not the floorplans in
`syn/floorplan.mk`), synthesizes the units whose hash changed, elaborates the top once with the
units kept as modules, links the unit netlists under it and times the whole in OpenSTA, so every
path between units is timed against its real driver and load. A flat run of the whole top was
not made.

The flow times a unit's paths with the same SDC as its layout. `make synth DESIGN=<unit>` and
`make synth` fail when a netlist has negative setup slack at WC, and `make synth` still links and
times the top before it fails.

Every figure below comes from one checkout of commit 0313c07, whose unit sources and SDC are
those of this README's commit. Its `syn/config.mk` differs from this commit's in comments and in
a hook of a placement step that the layout targets never run, so the figures stand, but `make synth`
takes every unit as stale and synthesizes it again. Each unit was synthesized by
`make synth DESIGN=<unit>`, up to five side by side, and `make synth` then took every unit
netlist as up to date, linked them and timed the top. Run times are wall clock on this 8-core
machine, beside layouts, test builds and the other syntheses, so they are only a guide.

| Unit | Worst setup slack | Cells | Registers | Macros | Run time | Peak memory |
|---|---|---|---|---|---|---|
| `l1c_link_rx` | +1208 ps | 99,163 | 16,205 | 54 | 4:48 | 0.7 GB |
| `l1c_tower_cal` | +899 ps | 194,578 | 29,025 | 0 | 13:52 | 1.3 GB |
| `l1c_pileup` | +653 ps | 118,614 | 4,475 | 0 | 11:19 | 0.8 GB |
| `l1c_window` | +439 ps | 410,757 | 81,811 | 0 | 36:41 | 2.7 GB |
| `l1c_jet_finder` | +540 ps | 86,894 | 6,333 | 0 | 8:31 | 0.7 GB |
| `l1c_jet_sort` | +1197 ps | 41,009 | 4,348 | 0 | 2:10 | 0.5 GB |
| `l1c_cluster` | +1042 ps | 116,005 | 7,188 | 0 | 40:47 | 1.0 GB |
| `l1c_merge_sort` (each of two) | +906 ps | 97,496 | 7,297 | 0 | 10:43 | 0.9 GB |
| `l1c_energy_sums` | +989 ps | 37,099 | 4,415 | 0 | 3:09 | 0.5 GB |
| `l1c_out_framer` | +1424 ps | 38,265 | 8,059 | 0 | 1:33 | 0.5 GB |
| `l1c_readout` | +959 ps | 63,585 | 12,996 | 24 | 2:06 | 0.6 GB |
| `l1c_spy` | +985 ps | 20,813 | 1,906 | 21 | 1:08 | 0.4 GB |
| `l1c_ctrl` | +1028 ps | 7,667 | 1,646 | 0 | 0:57 | 0.3 GB |

The window's worst path runs from a row stage register into the stage 2 register of the 9 × 9
maxima. The calibration's worst path runs from the bank bit of the tag into a stage 1 difference
register of a column group, and the rejection test's registers come within 5 ps of it. Its read data, which leaves through an OR of the read data registers of
its 16 column groups (4 at the reduced geometry), has at least that slack to the port.

The window forms each row partial once and shares it between the three centre rows that read it,
takes the centre-row halves and the three-wide maxima and sums from the row stages, groups the
9 × 9 row maxima into runs of rows that the quadrant seam never splits, and takes the 3 × 3 HCAL
sum as the T sum less the ECAL sum. These changes, and the regrouping into register-bounded parts
for its layout, took it from 783,348 cells (92,056 registers, +673 ps, `make synth DESIGN=l1c_window` before
these changes) to the 410,757 cells of the table.

Hold at the fast corner (BC) with an ideal clock is positive in every unit except the link
receiver (−1.9 ps, on `cfg.orbit_length` into a lane's crossing check, a register-to-register path
with no logic). Synthesis does not repair hold, and the layout flow repairs it to 20 ps.

The linked top has 1,429,441 cells (193,001 registers, 205,283 µm²) and 99 macros (113,471 µm²).
The worst setup slack at WC is +439 ps, the window's own worst path, and no path has negative
slack, so no stage had to be added and the fixed latency stays 32 cycles. The worst paths that
cross a unit boundary are the window's site tag into the jet finder's ρ stage (+954 ps) and
`m_axis_tready_i` into the readout's no-data registers (+959 ps), and every other path between
units, the out-of-time counts into the framer and the calibration's read data OR into the
control unit among them, has more. Hold at BC with an ideal clock is −1.9 ps, the link
receiver's path. The glue's elaboration took 19 s at 0.3 GB and the timing of the linked top
1,084 s at 6.9 GB, measured by `make synth`.

## Layout

The top, 1,429,441 cells after `make synth`, is laid out unit by unit: `make pnr` lays out every
unit and part that `syn/pnr_units.txt` lists, each as `make pnr DESIGN=<unit>` would, from the one
`syn/config.mk` and `syn/constraints.sdc`, and fails when the list leaves out a unit of the top.
Each layout runs to global routing first, up to one per two cores. Detailed routing, which holds
most of a layout's memory, then runs within the memory budget, planned from the peak that the list
gives for each layout. A layout above half the budget waits until nothing else runs and then takes
every core, and the others take half of them. Layouts are made
at the WC and BC corners with hold repaired to 20 ps, because detailed routing lost about 11 ps
of hold at the spy's macro data pins after the last repair. The readout ring repairs hold to
40 ps (see Readout in parts). Every unit except the control unit is laid out at the reduced
geometry, where it passes its own unit testbench, and the window and the calibration, which stay
past 40,000 cells there, are laid out in parts (see Window in parts and Calibration in parts
below). The readout, whose ring macros could not be placed and routed in one layout, is laid out
in parts too (see Readout in parts below). `make pnr-table`, which `make pnr` runs last, reads
the finished layouts named in `syn/pnr_units.txt` and fails on a missing report or section, an
unparsed line, any violation (a slack printed as −0.0 among them), a layout whose constraints
differ from `syn/constraints.sdc`, or a corner report older than the layout's synthesized netlist.

| unit | size laid out and why | cells | area µm² | WC setup ps | WC hold ps | BC setup ps | BC hold ps | DRC | routing | commit | make target |
|---|---|---|---|---|---|---|---|---|---|---|---|
| l1c_ctrl | Full size, 7,667 cells after synthesis | 7,804 | 1,246 | +939 | +64 | +1252 | +40 | 0 | routed | 0313c07 | `make pnr DESIGN=l1c_ctrl` |
| l1c_spy | Reduced geometry (9 lanes, 16 crossings), 5,340 cells and 3 SRAM macros after synthesis against 20,813 cells and 21 macros at full size | 7,147 | 826 + 3 macros 8,379 | +894 | +70 | +1481 | +14 | 0 | routed | 1dd4a2a | `make pnr DESIGN=l1c_spy GEOMETRY=reduced` |
| l1c_jet_sort | Reduced geometry (4 jet slots, network padded to 16 inputs), 9,461 cells after synthesis against 41,009 at full size | 9,468 | 1,364 | +1018 | +41 | +1617 | +31 | 0 | routed | 1dd4a2a | `make pnr DESIGN=l1c_jet_sort GEOMETRY=reduced` |
| l1c_jet_finder | Reduced geometry (4 core columns, 4 jet slots), 14,677 cells after synthesis against 86,894 at full size | 15,448 | 2,050 | +448 | +41 | +1296 | +28 | 0 | routed | 0313c07 | `make pnr DESIGN=l1c_jet_finder GEOMETRY=reduced` |
| l1c_energy_sums | Reduced geometry (4 core columns, 4 jet slots), 16,966 cells after synthesis against 37,099 at full size | 17,021 | 2,468 | +917 | +42 | +1504 | +29 | 0 | routed | 0313c07 | `make pnr DESIGN=l1c_energy_sums GEOMETRY=reduced` |
| l1c_cluster | Reduced geometry (4 core columns, 4 cluster slots), 17,421 cells after synthesis against 116,005 at full size | 19,668 | 2,407 | +379 | +33 | +1191 | +33 | 0 | routed | 0313c07 | `make pnr DESIGN=l1c_cluster GEOMETRY=reduced` |
| l1c_merge_sort | Reduced geometry (4 cluster slots), 20,517 cells after synthesis against 97,496 at full size | 20,085 | 2,847 | +805 | +41 | +1571 | +33 | 0 | routed | 0313c07 | `make pnr DESIGN=l1c_merge_sort GEOMETRY=reduced` |
| l1c_link_rx | Reduced geometry (9 lanes), 34,131 cells and 18 register-file macros after synthesis against 99,163 cells and 54 macros at full size | 36,464 | 5,309 + 18 macros 1,839 | +900 | +64 | +1513 | +29 | 0 | routed | 0313c07 | `make pnr DESIGN=l1c_link_rx GEOMETRY=reduced` |
| l1c_readout_ring, part of l1c_readout | Ring part, the same at both geometries (512 records): 12 SRAM macros and the registers on their write and read sides, 6,314 cells after synthesis | 17,420 | 2,310 + 12 macros 33,516 | +1016 | +46 | +1587 | +7 | 0 | routed | cca0875 | `make pnr DESIGN=l1c_readout_ring GEOMETRY=reduced` |
| l1c_readout_events, part of l1c_readout | Reduced geometry (8 descriptors, 4 events), events part: accepts, copy engine, derandomizer and stream, 29,195 cells and 6 SRAM macros after synthesis | 31,801 | 4,730 + 6 macros 9,337 | +693 | +33 | +1088 | +14 | 0 | routed | 0313c07 | `make pnr DESIGN=l1c_readout_events GEOMETRY=reduced` |
| l1c_out_framer | Reduced geometry (4 core columns, 4 jet and 4 cluster slots), 37,241 cells after synthesis against 38,265 at full size | 39,562 | 5,981 | +273 | +52 | +1198 | +20 | 0 | routed | 0313c07 | `make pnr DESIGN=l1c_out_framer GEOMETRY=reduced` |
| l1c_tower_cal_columns (FirstColumn 0), part of l1c_tower_cal | Reduced geometry (4 core columns), columns 0 and 1 with their tables, one of four column groups, 12,508 cells after synthesis | 12,345 | 1,926 | +705 | +41 | +1328 | +34 | 0 | routed | 0313c07 | `make pnr DESIGN=l1c_tower_cal_columns PARAMS="FirstColumn 0" GEOMETRY=reduced` |
| l1c_tower_cal_columns (FirstColumn 2), part of l1c_tower_cal | Reduced geometry (4 core columns), columns 2 and 3 with their tables, one of four column groups, 12,503 cells after synthesis | 12,337 | 1,921 | +821 | +49 | +1456 | +30 | 0 | routed | 0313c07 | `make pnr DESIGN=l1c_tower_cal_columns PARAMS="FirstColumn 2" GEOMETRY=reduced` |
| l1c_tower_cal_columns (FirstColumn 4), part of l1c_tower_cal | Reduced geometry (4 core columns), columns 4 and 5 with their tables, one of four column groups, 12,819 cells after synthesis | 12,690 | 1,974 | +794 | +42 | +1431 | +30 | 0 | routed | 0313c07 | `make pnr DESIGN=l1c_tower_cal_columns PARAMS="FirstColumn 4" GEOMETRY=reduced` |
| l1c_tower_cal_columns (FirstColumn 6), part of l1c_tower_cal | Reduced geometry (4 core columns), columns 6 and 7 with their tables, one of four column groups, 12,961 cells after synthesis | 12,815 | 1,990 | +874 | +45 | +1475 | +27 | 0 | routed | 0313c07 | `make pnr DESIGN=l1c_tower_cal_columns PARAMS="FirstColumn 6" GEOMETRY=reduced` |
| l1c_pileup | Reduced geometry (4 core columns), 30,560 cells after synthesis against 118,614 at full size | 30,405 | 3,821 | +538 | +80 | +1325 | +50 | 0 | routed | 0313c07 | `make pnr DESIGN=l1c_pileup GEOMETRY=reduced` |
| l1c_window_row, part of l1c_window | Reduced geometry (4 core columns), row stage, one of three instances, 6,207 cells after synthesis | 7,085 | 1,067 | +471 | +45 | +1580 | +32 | 0 | routed | 0313c07 | `make pnr DESIGN=l1c_window_row GEOMETRY=reduced` |
| l1c_window_sum9, part of l1c_window | Reduced geometry (4 core columns), 9 × 9 and 5 × 5 sums with their line buffer rows, 13,345 cells after synthesis | 14,258 | 2,278 | +432 | +41 | +1282 | +24 | 0 | routed | 0313c07 | `make pnr DESIGN=l1c_window_sum9 GEOMETRY=reduced` |
| l1c_window_max9, part of l1c_window | Reduced geometry (4 core columns), 9 × 9 maxima and row classes with their line buffer rows, 13,983 cells after synthesis | 14,865 | 2,128 | +51 | +41 | +1104 | +25 | 0 | routed | 0313c07 | `make pnr DESIGN=l1c_window_max9 GEOMETRY=reduced` |
| l1c_window_sum3, part of l1c_window | Reduced geometry (4 core columns), 3 × 3 sums with their line buffer rows, 12,010 cells after synthesis | 13,778 | 2,289 | +1126 | +37 | +1840 | +22 | 0 | routed | 0313c07 | `make pnr DESIGN=l1c_window_sum3 GEOMETRY=reduced` |
| l1c_window_max3, part of l1c_window | Reduced geometry (4 core columns), centre towers and 3 × 3 maxima with their line buffer rows, 13,273 cells after synthesis | 14,939 | 2,212 | +348 | +36 | +1180 | +21 | 0 | routed | 0313c07 | `make pnr DESIGN=l1c_window_max3 GEOMETRY=reduced` |

Each row names the commit whose checkout was laid out. The rows of commit 0313c07 and the ring's
row, of commit cca0875, which adds the ring's hold margin to 0313c07, have the RTL, the SDC and
the floorplan settings of this README's commit. The rows of commit 1dd4a2a, the spy and the jet
sorter, have its SDC and floorplan settings, and their RTL differs only in an
interface file that both read, whose link status gained a signal that neither unit uses. The
layouts are kept in the build folder of the machine that made them, so `make pnr-table` reads
only those made on the machine it runs on. The table above is its output on the machine that
holds all 21.

The flow took 20 minutes and 3.4 GB for the control unit, 37 minutes and 5.6 GB for the spy,
25 minutes and 3.8 GB for the jet sorter, 37 minutes and 5.3 GB for the jet finder, 32 minutes
and 5.8 GB for the energy sums, 59 minutes and 7.1 GB for the cluster finder, 60 minutes and
7.2 GB for the merge sorter, 42, 31, 29 and 30 minutes at 5.1 to 5.3 GB for the calibration's
four column groups and 20 minutes and 5.5 GB for the window's 9 × 9 sums, two to four at a time
beside the syntheses of every unit, the linked top's timing, test runs and a CI run on this
8-core machine. The framer took 56 minutes at 20.4 GB alone, the largest memory of any layout
here. The pileup unit took 25 minutes at 9.4 GB, side by side with the window's row stage
(16 minutes, 4.6 GB) and 9 × 9 maxima (29 minutes, 5.8 GB). The window's 3 × 3 sums took
22 minutes at 12.1 GB and its 3 × 3 maxima 18 minutes at 11.9 GB, each beside a CI run or the
global routing of another layout. The link receiver took 14 minutes to global routing at 1.2 GB
and 19 minutes from there at 13.7 GB, the readout's events part 19 and 31 minutes at 1.5 and
16.5 GB, and the ring 10 minutes to global routing at 1.4 GB and, with its hold repaired to
40 ps, 25 minutes from clock tree synthesis at 20.9 GB with eight threads, each alone from global
routing on. These layouts ran with two to eight router threads (`NUM_CORES`). Detailed routing
took most of the time, and in every layout the router's memory rose over the first 20 to 30% of
its first iteration and then held.

l1c_readout is laid out in parts: l1c_readout_ring, l1c_readout_events. Both parts have a layout
under the current SDC.

l1c_tower_cal is laid out in parts: l1c_tower_cal_columns (FirstColumn 0), l1c_tower_cal_columns (FirstColumn 2), l1c_tower_cal_columns (FirstColumn 4), l1c_tower_cal_columns (FirstColumn 6). Every part has a layout under the current SDC.

l1c_window is laid out in parts: l1c_window_row, l1c_window_sum9, l1c_window_max9, l1c_window_sum3, l1c_window_max3. Every part has a layout under the current SDC.

The framer's die is sized by its 3,193 port bits, as the window parts' dies are: 15% utilization
at an aspect ratio of 0.35 gives every port bit 0.27 µm of die edge, and its pins may sit on
adjacent tracks. Every cell is padded by two sites in global placement and one in detailed
placement, at a placement density of 0.40. Its three earlier layouts, at 40% and 30% utilization
without padding, left thousands of M2 end-of-line violations. With the padding, detailed routing
went from 5,307 violations after its first iteration to 583, 158 and none after its fourth.

Every data port except the reset is timed against the clock at its own registers, because the
register on its far side, in a neighbouring unit or next to the block, sits on the same clock
tree. The SDC takes that register to be clocked anywhere between the earliest and the latest clock
among the port's registers. An input's minimum delay counts from the earliest clock among the
registers it feeds and its maximum delay from the latest, and an output's minimum delay (−10 ps,
the capturing register's hold) counts from the latest clock among the registers that drive it and
its maximum delay from the earliest. These arrivals exist only once the clock tree is built, so
`syn/clock_bound.tcl` reads the SDC again after clock tree synthesis, global routing repairs hold
against the bounds, and the corner report reads the SDC again with the routed clock before it
times the layout. Timed from the ideal clock edge instead, the inputs that go straight into wide
register banks would need more hold delay than the repair can insert.

Cells after synthesis at the reduced geometry, where the link receiver, the calibration, the
readout, the framer, the spy and the control unit are of this release and the other units those of
release 1.0, which this release leaves unchanged:

| Unit | Cells | Worst setup slack | Measured by |
|---|---|---|---|
| `l1c_spy` | 5,340 and 3 SRAM macros | +1482 ps | `make synth DESIGN=l1c_spy GEOMETRY=reduced` |
| `l1c_ctrl` | 7,727 | +1015 ps | `make synth DESIGN=l1c_ctrl GEOMETRY=reduced` |
| `l1c_jet_sort` | 9,461 | +1345 ps | `make pnr DESIGN=l1c_jet_sort GEOMETRY=reduced`, timed after its synthesis |
| `l1c_jet_finder` | 14,677 | not timed alone | `make pnr DESIGN=l1c_jet_finder GEOMETRY=reduced`, its synthesis step |
| `l1c_energy_sums` | 16,966 | not timed alone | `make pnr DESIGN=l1c_energy_sums GEOMETRY=reduced`, its synthesis step |
| `l1c_cluster` | 17,421 | +1100 ps | `make synth DESIGN=l1c_cluster GEOMETRY=reduced` |
| `l1c_merge_sort` | 20,517 | +1094 ps | `make synth DESIGN=l1c_merge_sort GEOMETRY=reduced` |
| `l1c_pileup` | 30,560 | +830 ps | `make synth DESIGN=l1c_pileup GEOMETRY=reduced` |
| `l1c_link_rx` | 34,131 and 18 register-file macros | +1300 ps | `make synth DESIGN=l1c_link_rx GEOMETRY=reduced` |
| `l1c_readout` | 35,752 and 18 SRAM macros | +960 ps | `make synth DESIGN=l1c_readout GEOMETRY=reduced` |
| `l1c_out_framer` | 37,241 | +1484 ps | `make synth DESIGN=l1c_out_framer GEOMETRY=reduced` |
| `l1c_tower_cal` | 49,265 | +971 ps | `make synth DESIGN=l1c_tower_cal GEOMETRY=reduced` |
| `l1c_window` | 61,586 | +567 ps | `make synth DESIGN=l1c_window GEOMETRY=reduced` |

### Window in parts

The window engine has 61,586 cells after synthesis at the reduced geometry, more than one layout
can take on this machine, so it is laid out in parts. Each part is a submodule of `l1c_window`
and is laid out as a design of its own from the same `syn/config.mk` and `syn/constraints.sdc`.
`l1c_window` itself holds only the wiring between the parts and the registers that delay the
crossing tag and the η side.

Below the three row stages the window is split by site field. Each of the four field parts holds
the line buffer rows of the fields it reads, forms its partials in stage 2 and its site fields in
stage 3, and drives its outputs from registers. Every input of a part reaches a register inside
the part, so every path between two parts runs from a register to a register through wire only,
as the 500 ps input and output delays of the SDC assume. Apart from the row stage outputs, two
groups of signals pass between parts: the ECAL of the centre rows, from the 3 × 3 sums to the
3 × 3 maxima, and the classes of the rows next to each centre, from the 9 × 9 maxima to the
3 × 3 maxima.

| Part | Instances | Contents | Port bits | Cells | Worst setup slack | Utilization |
|---|---|---|---|---|---|---|
| `l1c_window_row` | 3 | row stage of one arriving row: tower totals and the nine-, five- and three-wide row partials | 1,133 | 6,207 | +1040 ps | 15% |
| `l1c_window_sum9` | 1 | 9 × 9 and 5 × 5 sums and the 9 × 9 saturation flag, with the held rows of nine- and five-wide sums | 1,069 | 13,345 | +603 ps | 35% |
| `l1c_window_max9` | 1 | row classes, runs of row maxima and the strict and loose 9 × 9 maxima, with the held rows of nine-wide maxima and centre-row halves | 1,035 | 13,983 | +225 ps | 35% |
| `l1c_window_sum3` | 1 | 3 × 3 T, ECAL and HCAL sums, ECAL strip, centre ECAL and 3 × 3 flags, with the held rows of three-wide sums and tower ECAL | 1,903 | 12,010 | +1298 ps | 10% |
| `l1c_window_max3` | 1 | centre T and the strict and loose 3 × 3 maxima, with the held rows of three-wide maxima and tower totals | 1,895 | 13,273 | +1042 ps | 10% |

The cells and slacks are after synthesis at WC, measured by
`make synth DESIGN=<part> GEOMETRY=reduced`. The worst paths of the row stage and of the 3 × 3
sums run from a register to a register inside the part, and those of the other parts from an
input port to a register. Synthesized on their own, the seven instances add up to 71,232 cells,
against 61,586 for the window synthesized whole, whose worst path (+567 ps) runs from a row stage
register into the stage 2 register of the 9 × 9 maxima. The paths between the parts are timed,
without the wires of a layout, by the linked top of `make synth` and, at the reduced geometry, by
`make synth DESIGN=l1c_window GEOMETRY=reduced`. Each part's synthesis took 61 to 77 s at
0.35 GB, and the whole window's 235 s at 0.53 GB, two at a time beside layouts on this machine.
The layouts of the parts are the rows marked as parts of `l1c_window` in the layout table.

`syn/floorplan.mk` sizes each part's die by its pins. Pins may sit on adjacent tracks, and each
part's core utilization gives every port bit at least as much die edge as the row stage has at
15%, so the 9 × 9 parts take 35% and the 3 × 3 parts 10%.

In `syn/pnr_units.txt` a part is written as `l1c_window/<module>`, and `make pnr-table` marks
its row as a part of `l1c_window` and names the parts below the table. A part with top
parameters takes them in `PARAMS`, as names and values in pairs, which the flow hands to slang as
`-G` options. `make synth DESIGN=<part>` and `make pnr` build each set of values in a work folder of its own,
named after the module and the values, the list writes such a part as
`<unit>/<module>:<name>=<value>`, and `make pnr-table` fails on a layout made with other
parameters. No part of the window takes parameters.

### Readout in parts

The readout is laid out in two parts, each a submodule of `l1c_readout` laid out as a design of
its own from the same `syn/config.mk` and `syn/constraints.sdc`. `l1c_readout` holds only the
wiring between them. The parts meet at registers: every signal from one part to the other leaves
a register, through buffers at most, and meets logic only on the receiving side. The 500 ps of
input and output delay that the SDC gives a part's ports therefore stand for a real register,
and each part's layout times all of the logic of a path that crosses between them.

| Part | Contents | Cells | Registers | Macros | Port bits | Worst setup slack |
|---|---|---|---|---|---|---|
| `l1c_readout_ring` | latency ring: two banks of six SRAM macros, the record registers on their write side, the bank select and the read data register | 6,314 | 2,900 | 12 | 2,921 | +1542 ps |
| `l1c_readout_events` | register file, accept pipeline, descriptor queue, copy engine, derandomizer with its SRAM macros, stream and busy | 29,195 | 6,142 | 6 | 1,944 | +909 ps |

The figures are after synthesis at the reduced geometry, measured by
`make synth DESIGN=<part> GEOMETRY=reduced`. The ring holds 512 records at either geometry and
is the same at full size. The events part holds 12 derandomizer macros at full size. The two
parts add up to 35,509 cells, against 35,752 for the readout synthesized whole at the reduced
geometry (+960 ps, `make synth DESIGN=l1c_readout GEOMETRY=reduced`). The ring stores record
words 0 to 21 and the 36 bits of the out-of-time counts, 1,444 bits a record in the same six
macros a bank. In the
reports of `make synth DESIGN=<part> GEOMETRY=reduced`, both parts show no path from an input port to an output port and no
output port driven through logic.

Four changes give the parts their register boundary. None of them changes the cycle at which
anything happens, at the readout's ports or between the parts:

- The ring registers its read data once, after the bank select, instead of once per bank ahead of
  it. The read still takes two cycles.
- The ring hands its registered record strobe to the events part, which grants the copy engine's
  read on a cycle without a record write. The grant used to cross the ring without a register.
- The copy engine drives its ring read request from a flop of its own, set exactly while the
  engine is in its read state, instead of from a decode of that state. The readout checker
  asserts that the two agree.
- The record words past the integrity word, which the ring keeps as their 36 count bits, are
  rebuilt in `l1c_readout`.

`syn/readout_macros.tcl` places the macros of either part in six column stacks, one for each
256-bit macro column, with a channel on the left of each stack, where the macro pins are. Rows
are cut up to 5 µm above and below every macro, so that no cell can sit in the gaps between the
macros of a stack or below it. The first layout of the ring kept the default 2 µm, and its
detailed placement failed in clock tree synthesis on port and hold buffers trapped in those
gaps. The second blocked placement over each stack instead, and failed the check after detailed
placement on the tap cells left in the blocked rows. The die of each part is sized by the width of its stacks and channels: 45% utilization
and an aspect ratio of 0.55 for the ring (a core of 375 by 206 µm and channels of 29.3 µm), and
30% and 0.35 for the events part, which works out to a core of about 360 by 126 µm with channels
of about 27 µm. The first layouts of both parts, on the release 1.0 RTL, ended in detailed
routing when the kernel stopped them at 12.1 and 10.1 GB with other jobs beside them. Alone, the
router held at 16.5 GB for the events part and 18.9 to 20.9 GB for the ring. The ring's first
routed layout, with hold repaired to 20 ps, left -5.0 ps of hold (-60.7 ps in all) at the BC
corner on its macro write data pins, so the ring repairs hold to 40 ps. Detailed routing then
took up to 33 ps from those pins, leaving +7 ps.

### Calibration in parts

The tower calibration has more cells after synthesis at the reduced geometry than one layout can
take on this machine, so it is laid out in parts, as the window is. Each part is a submodule of
`l1c_tower_cal` and is laid out as a design of its own from the same `syn/config.mk` and
`syn/constraints.sdc`. `l1c_tower_cal` itself holds the wiring, the three stages of registers
that delay the tag, the OR of the parts' read data, the core row decode of the leaving beat and
the register tree that adds the parts' out-of-time counts into the crossing's four counts.

The beat is split into groups of two columns. Each column group holds the ECAL and HCAL tables of
its columns and its own copy of the rejection settings in both banks, registers the configuration
access from the unit's ports and decodes the writes and reads of its own columns, delays the bank
of the beat in both polarities, runs the three calibration stages of its towers with the rejection
test beside the segment select and the zeroing in the last stage, and counts the flagged and
rejected deposits of its core towers on each beat. A read of one of its columns loads the addressed word
into the group's read data register in the cycle after the access, and any other access clears
that register, so a group whose columns are not addressed returns zero. `l1c_tower_cal` ORs the
groups' read data registers onto `cfg_rdata_o`, as the control unit ORs the read data of the
units. The rejection masks are read back the same way, each group returning its own bits, and the
ceilings come from the first group. Every calibration register belongs to one column, so no
register is kept outside the groups.

No signal passes between two parts. Every input of a part comes from a port of the unit, or for
the core rows from the decode of the tag's output register, and reaches a register inside the
part, and every output of a part is a register. The towers drive
the unit's ports directly and the read data through the OR, so the 500 ps input and output delays
of the SDC stand for real registers. Behaviour and latency at the unit's ports are those of the
whole unit (three cycles for the towers, one cycle for read data, and a write seen from the
second cycle after its access).

| Part | Instances | Contents | Port bits | Cells | Worst setup slack | Make target |
|---|---|---|---|---|---|---|
| `l1c_tower_cal_columns` | 4 (`FirstColumn` 0, 2, 4, 6) | two columns: their tables and rejection settings in both banks, the write and read decode of their words, the read data registers, the bank delay, the three calibration stages of 3 rows × 2 columns × ECAL and HCAL with the rejection test and gate, and the counts of their core deposits | 451 | 12,508, 12,503, 12,819, 12,961 | +1130, +1126, +1165, +1071 ps | `make synth DESIGN=l1c_tower_cal_columns GEOMETRY=reduced PARAMS="FirstColumn 0"` |

The cells and slacks are after synthesis at WC. The worst paths of the column groups run from the
bank bit of the tag, which selects the breakpoints, into the stage 1 difference registers.
Synthesized on their own, the four groups add up to 50,791 cells, against 49,265 for the
calibration synthesized whole (+971 ps, from the tag's bank bit into a stage 1 register,
`make synth DESIGN=l1c_tower_cal GEOMETRY=reduced`), which had 46,320 cells before out-of-time
rejection. Each group's `make synth` took 37 to 45 s at 0.35 GB, and the whole calibration's
127 s at 0.49 GB, side by side with other syntheses and layouts on this machine.

The parts have 451 port bits, fewer for their cells than the whole calibration, so they take the
default floorplan of `syn/floorplan.mk` (40% utilization, default pin spacing). In
`syn/pnr_units.txt` each column group is written as
`l1c_tower_cal/l1c_tower_cal_columns:FirstColumn=<column>` and is laid out with, for example,
`make pnr DESIGN=l1c_tower_cal_columns GEOMETRY=reduced PARAMS="FirstColumn 0"`.

## Gate-level runs

`make gls` runs the top-level test `jet_single` (613 crossings, 8 events, latency 32, every
frame and event compared with the C model) in Verilator on the unit netlists that `make synth`
left, linked by its glue, and starts the netlist from X in Icarus through reset, requiring every
control output to be known in reset and for 200 cycles after it. The linked top has 1,429,441
cells, more than one Verilator build takes on this 24 GB machine, so each run takes a group of
units from their netlists and the others, named in `GLS_RTL_UNITS`, from the elaborated RTL.
Every unit's netlist has passed `jet_single` in one of the groups below. The first row is of the
netlists in the synthesis table, whose mends changed the readout's window arithmetic, the end of a
resync in the control unit and the alignment strobe that the link receiver sends it. The next two
rows are of release 1.1 before those mends, and the other rows of release 1.0.

| Units at gate level | Netlists from | Verilator build | `jet_single` | Icarus reset from X |
|---|---|---|---|---|
| `l1c_ctrl`, `l1c_spy`, `l1c_out_framer`, `l1c_readout`, `l1c_link_rx` | 0313c07 | 1,187 s, 4.9 GB | PASS, 1.8 s, 0.1 GB | PASS, build 148 s at 3.0 GB, run 27 s at 1.1 GB |
| `l1c_ctrl`, `l1c_spy`, `l1c_out_framer`, `l1c_readout`, `l1c_link_rx` | cb2b0e9 | 2,322 s, 4.8 GB | PASS, 2.7 s, 0.1 GB | PASS, build 520 s at 3.0 GB, run 65 s at 1.1 GB |
| `l1c_tower_cal` | cb2b0e9 | 1,769 s, 4.8 GB | PASS, 14 s, 0.1 GB | not run |
| `l1c_ctrl`, `l1c_readout`, `l1c_out_framer` | 7fe241b | 542 s, 2.6 GB | PASS, 1.5 s, 0.1 GB | PASS, build 98 s at 1.8 GB, run 25 s at 0.6 GB |
| `l1c_tower_cal` | 7fe241b | 1,158 s, 4.6 GB | PASS, 3.8 s, 0.1 GB | not run |
| `l1c_window` | 7fe241b | 4,028 s, 9.1 GB | PASS, 3.6 s, 0.1 GB | not run |
| `l1c_pileup`, `l1c_jet_finder` | d2d39e5 | 32 min, 5.2 GB | PASS, 3 s, 0.1 GB | not run |
| `l1c_cluster`, both `l1c_merge_sort` | ab7c9c0 | 32 min, 6.2 GB | PASS, 18 s, 0.1 GB | not run |
| `l1c_ctrl`, `l1c_spy`, `l1c_out_framer`, `l1c_readout`, `l1c_link_rx`, `l1c_jet_sort`, `l1c_energy_sums` | ab7c9c0 | 47 minutes front end at about 6 GB, with line counters | PASS, 12 s, 0.2 GB | PASS, build 687 s at 3.7 GB, run 75 s at 1.4 GB |

The run of commit 0313c07 was built with `make gls GLS_MODE=all COVERAGE=
GLS_MEMORY_KB=6500000 GLS_RTL_UNITS="<the other units>"`, beside two layouts and a CI run. The
two runs of commit cb2b0e9 were built with `make gls COVERAGE=` and `GLS_MODE=all` or
`GLS_MODE=verilator`, side by side with each other, two layouts, the linked top's timing and a
CI run. The calibration's source later gained an elaboration check that adds no logic, and the spy
and the framer are unchanged since. The runs from commit 7fe241b are of the release 1.0 RTL, built with
`make gls GLS_MODE=verilator COVERAGE= GLS_RTL_UNITS="<the other units>"` (the Icarus run with
`GLS_MODE=icarus`), beside each other, a CI run and test builds. The logic of the pileup unit,
the jet finder, the cluster finder, the merge sorter, the jet sorter and the energy sums has not
changed since their netlists' commits (shared constants moved into
`rtl/l1c_pkg.sv`, and the jet finder's result store lost a parameter that only its checker read).
The oldest group's build ran with line counters, as `make gls` then did, and its compile was
finished by hand with more jobs. The cluster group's test was run by hand on the binary its
build left. `make gls` now builds with four compile jobs (`GLS_BUILD_JOBS`). The window's build spent 60 of its
67 minutes in Verilator's conversion of the netlist, at up to 9.1 GB, so it must run beside small
jobs only.

## Known issues

Each line is a missing feature, a missed target or a weakness, with its reason. Failing tests
and surviving mutants are also listed in `dv/known_issues.txt`, which keeps them from failing CI.

| Issue | Reason |
|---|---|
| No gate-level run has the whole top | The linked top (1,429,441 cells) does not fit one Verilator build on this 24 GB machine, so each gate-level run takes a group of units from their netlists and the rest from the elaborated RTL (see Gate-level runs). The Icarus reset from X has not been run with the calibration, the window, the pileup unit, the jet finder, the cluster finder or the merge sorters at gate level. |
| The reduced build differs in its registers | `SPY_ADDR` packs its fields for 9 lanes and 16 crossings, with the upper half in bit 0, the lane in 4:1, the beat in 8:5 and the crossing index in 12:9, and bits 15:13 read as zero. The reset value of `BUSY_LEVELS` follows the reduced descriptor queue (0x0608, with a highest level of 8). The banked map is decoded in full. Entries of columns that the geometry lacks read as zero and ignore writes without PSLVERR, and `ET_MASK` and `HT_MASK` keep 4 bits and `REJECT_ECAL` and `REJECT_HCAL` keep 8. That build therefore does not follow the register map of the specification. The readout's unit test does not check the busy target there, because 8 descriptors and 4 events cannot hold the bursts its accept model builds, and it accounts for every drop instead. The full build follows the specification. |
| The readout unit test's accept model does not check the rate it reaches | Each burst of eight accepts starts 40 crossings plus an exponential draw of mean 280 crossings after the one before, one accept per 40 crossings on average, and the test checks over 20,000 crossings that busy never rises and nothing is lost. The rate of a given seed varies. Seed 1 places 320 accepts (one per 62 crossings), and seeds 2 to 9 place 432 to 592 (the unit binary that `make unit` builds, run by hand with `+seed=<n>`). The rate is checked at the top level, where the accept model places at least one accept per 40 crossings by construction and a run of the readout target fails when it places fewer (`make run SCENE=readout L1A_MEAN=40 BURST=8 WINDOW=5 SINK_READY=50`). |
| The top-level accept model groups at most two bursts | Each burst start is drawn within the last `8(m − w) + 1` crossings before a grid point every `8m` crossings (see the interface specification, Busy and drops), so that every run holds at least one accept per mean spacing. Two bursts can therefore come close together, but not three, where a Poisson process of starts would now and then group three or more. The readout unit test's phase with three bursts within 39 crossings covers that grouping at the readout's ports. |
| Records from before an alignment can be read out as data | Until the first record of a new alignment is written, an accept's window is looked up among records numbered by the free-running count of the previous alignment. A record whose old crossing number happens to equal the one that the copy expects passes its check, so the event is sent with data from a crossing read before the alignment, for example with an orbit of 20, a latest record of crossing 24 and a window that ends at crossing 10. The interface specification, Readout, allows this. |
| The sink service bound is loose | The flow checker allows a complete event to wait 12 cycles in a row at a ready sink (`StallBound`, a derandomizer event's rows plus four). At the proof size it never waits more than four: `make formal FORMAL_SBY=dv/formal/readout_serve.sby`, with the bound edited in the proof's copy of the checker, passes at 4 and fails at 3. The failing trace, 38 cycles from reset, stalls while the copy engine's derandomizer writes hold off the record fetch and the record buffer drains. A fault that adds up to eight cycles of stall therefore passes the proof. |
| The lane alignment proof's skew properties have no simulation form | They rest on the proof's lane model (offsets, lock and mask held, orbits at least 160 cycles apart). In simulation the checker tests the window membership, the 16 quiet cycles before the window and the start of the first aligned crossing instead. |
| Some cover points are weak | The two plateau-edge cover points of the calibration checker count equal towers of at least 5 GeV across the core and halo boundary, which pileup scenes also hit. The testbench's cover points `jet_tie_won_across_phi_edge` to `jet_tie_inside_core` confirm plateaus with equal 9 × 9 sums at the ports in the `ties` tests. |
| CI limits are wall-clock limits | Each proof has 240 s and each top-level test 1,200 s. On a machine loaded by other jobs three readout proofs and `rates_saturate` ran past them, although they take 3 to 53 s and about 180 s alone. A `.ci/run` of commit e4ad6d3 held to two cores (`taskset -c 6,7`, so that `nproc` gave 2), beside a layout and three gate-level builds, passed in 55 minutes and 76 CPU-minutes. |
| `make formal` has one set of proof sizes | The proofs run at the reduced sizes that each `dv/formal/*.sby` file states (and `bank_switch` at full size) whatever the geometry, so there is no separate run of them at the reduced geometry. The lane alignment proof has one tower lane beside the three timing lanes. |
| Weak points of the timing lane tests | The top-level test `oot_rho` decides that rejection moved a tower across the pileup threshold from the lane words, assuming the identity calibration, and ρ itself is compared with the C model on every frame. The testbench's own count of rejected deposits per rate interval takes the aligned, missing and CRC bits of the link word, the crossing number and the header edge from the model's frame, which the scoreboard compares word for word with the block's. |
| Rate results saturate in one unit test only | The rejected deposit results fill after 8,521,761 crossings of 504 rejected deposits, the most that the core can reject in a crossing. That is 2,392 orbits of 3,564 crossings, well within one interval of at most 65,535 orbits. The `l1c_rate_counters` unit test drives both past it on the rate counters alone, in about 3 CPU-minutes at 86 million cycles, which is too long for a top-level test. The other rate results cannot fill within one interval, so at the top only the 16-bit error counters are driven to saturation (`rates_saturate`). `CNT_DROPPED` is not driven to saturation, because the C model holds at most 4,096 pending accepts. |
| The testbench's own HT evaluation uses the frame's twelve jets | The C model computes HT over all 24 candidates and every sums word is compared with it. The testbench's cross-check of the model is exact only when a crossing has fewer than twelve jets, so it is skipped on the others. |
| Some line and branch points cannot be counted | 19 line points and 16 branch arms of the RTL count nothing in `make coverage`. Seventeen of these points belong to constant functions of localparams in the jet finder and the jet sort, which `dv/coverage_exclusions.txt` does not list, unlike their neighbours. Fourteen belong to arms that the tests run but Verilator does not count: the four arms of a `case` in a function called with an unrolled loop index (the calibration table's read) and four `if` arms that end in a `return` (the cluster's ET clamp and the lane's header entry selection). The other four are a loop with no iteration in the rate counters, the all-ones hold of the lock wait counter, which the longest wait cannot reach, and the `default` arm of the readout copy state. The test plan lists each under Line and branch coverage. |
| Two guards are exercised by unit tests only | The framer reads a store miss as zero words and the energy sums skip a crossing whose first core beat came before reset ended. Neither happens in the block, whose one reset restarts every unit together, so no top-level test reaches them. The `l1c_out_framer` unit test withholds inputs from 32 crossings and checks that each missing input's words are zero, and the `l1c_energy_sums` unit test ends resets on every beat of a crossing and checks that a crossing whose first core beat is sampled before reset ends leaves no sums. The Output lanes section of the interface specification gives the framer's own rule for a frame that lacks an input (zero object and sums words, and a link quality word with only the bank bit, where a crossing read while not aligned has every lane missing). The framer test turns every assertion off over those 32 frames, because each store's serial-match assertion fires on the miss and Verilator applies `$assertoff` to the whole design, not to the named scope. The branch counters of the framer's three miss selections are hit on cycles without a read, so they do not show the guard. |
| `make pnr` does not lay a unit out again after a change to the flow settings | The flow remakes a layout's steps when the unit's sources or the SDC change, but not when `syn/config.mk`, `syn/floorplan.mk` or a hook script changes, so after such a change `make pnr` and `make pnr-table` take the earlier layout as it is. Remove the layout's folder under `build/syn` to lay it out again. |
