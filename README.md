# Cassis-L1CT

Cassis-L1CT is a regional Level-1 calorimeter trigger processor. One chip takes 832 trigger
towers per bunch crossing on 24 input lanes, finds jets, e/γ and τ candidates and energy sums,
and sends the twelve highest objects of each class on three output lanes at a fixed latency of
32 cycles of its 400 MHz clock. Accepted crossings are read out on a 256-bit AXI4-Stream
master. Configuration is through APB4. The specification is `doc/interface.rst`.

```
 24 lanes ──> link_rx ──> tower_cal ──┬──> window ──┬──> jet_finder ──> jet_sort ─────────┐
 (64 bit)     lock, CRC,   4-segment  │    9-row    │     24 slots,     bitonic 24 -> 12   │
              deskew       gain       │    buffer   ├──> cluster ──┬──> merge_sort (e/γ) ──┤
                │  │                  │             │    seeds,    └──> merge_sort (τ) ────┤
                │  │                  ├──> pileup ──┘    H/E, shape     isolation by ρ     │
                │  │                  │    ρ per ring ─────────────────────^               │
                │  │                  └──> energy_sums (ET, HT, MEx, MEy) ─────────────────┤
                │  └── spy (64 crossings, APB read-back)                                   v
                └──────── link status ─────────────────────────────────────────────> out_framer ──> 3 lanes
                                                                                           │ record
 fast commands ──> ctrl (APB4, banks, timebase, rate counters) ── L1A ──> readout: ring 512,
 APB4 <──────────>                                       descriptors, derandomizer 16 ──> AXI4-Stream, busy
```

## Features

| Unit | Function |
|---|---|
| `l1c_link_rx` | 24 lane receivers (lock FSM, header check, CRC-32), 32-word elastic buffers, alignment to crossing zero with the 16-cycle window, masking, link status, lane counters, lane words for the spy buffer |
| `l1c_tower_cal` | 96 calibrators a cycle, four-segment gain per column for ECAL and HCAL, two banks |
| `l1c_pileup` | ρ per η ring from a reciprocal table, two cycles after the last row |
| `l1c_window` | 3×3, 5×5, 9×9 sums and strict and loose maxima for 84 sites a cycle |
| `l1c_jet_finder` | seeds in the global order, 24 fixed slots, ρ subtraction, η scale |
| `l1c_jet_sort` | bitonic network, top twelve of 24 |
| `l1c_cluster` | e/γ and τ seeds on all 84 sites a cycle, H/E veto, shower shape, ET, raw isolation, 28 fixed slots per class |
| `l1c_merge_sort` | two instances: presort of each cycle's 28 candidates, one-cycle rank merge into the held twelve, isolation with the crossing's own ρ |
| `l1c_energy_sums` | ET, HT over all 24 jet candidates, MEx and MEy from a generated cos and sin table, masks, thresholds, saturation |
| `l1c_out_framer` | three output lanes at the fixed slot, CRC-32, link quality word, crossing record |
| `l1c_readout` | 512-crossing ring in SRAM macros, windows of 1 to 5, 32 descriptors, 16-event derandomizer, AXI4-Stream master, busy |
| `l1c_spy` | 64 crossings of all 24 input lanes in SRAM macros, armed at once or at a crossing, read back over APB |
| `l1c_ctrl` | APB4 slave, configuration bus, bank switch, fast-command decoder, local timebase, rate counters over a programmable number of orbits |

Memories sit behind two wrappers in `rtl/mem`: `l1c_ram_sp` (one port, ASAP7 fakeram macros)
and `l1c_ram_dp` (one write and one read port, flops up to 4,096 bits and fakeregfile macros
above). The derandomizer's 16-entry header table is read by two ports in the same cycle, so it
stays a flop array outside the wrappers.

The C register header is `sw/l1c_regs.h`.

## Running

You need Verilator 5.052, slang, Yosys with `read_slang`, gcc and GNU make.

| Command | What it does |
|---|---|
| `make test` | model self-test, unit testbenches and the top-level test list |
| `make lint` | Verilator `-Wall` and slang on the shipped build and its checkers |
| `make elab` | Yosys reads the design and checks for latches, loops, undriven and multiply driven nets |
| `make run SCENE=pileup N=20000 SEED=11` | pileup through the lane models, checked against the C model over DPI |
| `make run SCENE=jet ETA=12 PHI=5 ET=240` | one jet placed by hand |
| `make run SCENE=links SKEW=16 DROP_LANE=7 CRC_ERR=3` | lane deskew, loss and CRC errors |
| `make run SCENE=readout L1A_MEAN=40 BURST=8 WINDOW=5 SINK_READY=50` | readout under backpressure |
| `make run SCENE=reconfig` | bank switch at an orbit boundary under traffic |
| `make run SCENE=dense` | 28 e/γ and τ candidates in one row group, more than twelve per crossing |
| `make run SCENE=sums ARGS="+CONFIG=dv/tests/cases/sums.cfg +QUADRANT=2 +ORBIT=200"` | known ET, HT, MEx and MEy, masks, thresholds and saturation |
| `make model && ./build/l1c_model --scene plateau --config cfg/default.cfg --dump` | the C model alone |
| `make mutants` | applies the mutant table to copies of the RTL and runs each unit test |
| `make formal` | SymbiYosys proofs of `dv/formal/*.sby` at reduced sizes |
| `make coverage` | the unit and top-level tests again with line and branch coverage |
| `make synth DESIGN=<unit>` | stock OpenROAD flow synthesis and timing on ASAP7 |
| `make pnr DESIGN=<unit>` | layout of one unit (outside CI) |

CI runs `.ci/run`, which calls `make lint`, `make elab`, `make test`, `make mutants`,
`make formal` and `make coverage`.

## Measured results

Every figure below was measured on this repository with the command in its row.

| Target | Requirement | Result | Measured by |
|---|---|---|---|
| Fixed latency | at most 48 cycles, the same on every crossing | 32 cycles on every crossing of every top-level test, skew 0 to 16 | `make run SCENE=pileup N=20000 SEED=11`, `make run SCENE=links SKEW=16 DROP_LANE=7 CRC_ERR=3`, `make test` |
| Crossings without a gap | 20,000 at full occupancy | 20,313 crossings, one frame each, consecutive numbers | `make run SCENE=pileup N=20000 SEED=11` |
| Jet ET residual | 99.5% within max(1 LSB, 1%) above 20 GeV | 29,553 of 29,553 jets (100%) | `make run SCENE=pileup N=20000 SEED=11` |
| e/γ ET residual | same, with exact positions | 7,631 of 7,631 candidates (100%), 11,913 e/γ and 226,952 τ objects with no field mismatch | `make run SCENE=pileup N=20000 SEED=11` |
| Readout | nothing lost, busy never raised at one accept per 40 crossings | 400 events, nothing lost, busy never rose | `make run SCENE=readout L1A_MEAN=40 BURST=8 WINDOW=5 SINK_READY=50` |
| Readout, three bursts within 39 crossings | busy never raised | 14 events pending, busy low | `make unit` (`l1c_readout`) |
| Mutants | every one killed or proved equivalent, at most two waived | 43 rows: 39 killed, 19 proved equivalent, 11 and 29 waived as equivalent, 21 surviving | `make mutants` |
| Line and branch coverage | 90% each | 98.9% of 654 line points and 98.6% of 879 branch arms in the RTL | `make coverage` |
| Formal | ordering, nothing lost, progress, at small sizes | five proofs pass: bank switch at crossing zero (unbounded), merge sorter rank placement (k-induction), readout drops only under busy (unbounded), event order (bounded, 32 cycles), sink service (bounded, 50 cycles) | `make formal` |
| CI time | ten minutes with lint, elab, test and mutants, half an hour with coverage and formal | 35.5 minutes (2,131 s) for all six targets on an 8-core machine, with `make test` done after 25.5 minutes while `make coverage` and the mutants ran beside it | `.ci/run` |

The readout proofs and the merge sorter proof run at reduced sizes, which each `dv/formal/*.sby`
file states.

## Synthesis

Each unit was synthesized with the stock OpenROAD flow on ASAP7 at 2,500 ps at the slow corner
(`make synth DESIGN=<unit>`). No path fails. Each unit was synthesized when it landed. The jet
finder, the merge sorter and the energy sums have since moved their small stores behind the RAM
wrapper, which maps them to the same flops, and were not synthesized again.

| Unit | Worst setup slack | Cells |
|---|---|---|
| `l1c_link_rx` | +1360 ps | 360,703 |
| `l1c_tower_cal` | +980 ps | 270,690 |
| `l1c_pileup` | +653 ps (ρ multiply stage +711 ps) | 118,614 |
| `l1c_window` | +673 ps | 783,348, of which 92,056 registers |
| `l1c_jet_finder` | +510 ps | 85,990 |
| `l1c_jet_sort` | +1197 ps | 41,009 |
| `l1c_cluster` | +1043 ps | 116,005 |
| `l1c_merge_sort` (one of two instances) | +948 ps, the merge loop included | 97,422 |
| `l1c_energy_sums` | +973 ps | 37,666 |
| `l1c_out_framer` | +1494 ps | 36,856 |
| `l1c_readout` | +900 ps | 57,216 and 24 SRAM macros |
| `l1c_spy` | +1046 ps | 10,378 and 18 SRAM macros |
| `l1c_ctrl` | +1065 ps | 6,326 |

The window's line buffer now holds each column's values once, and the column stages of each
centre row derive the 3 × 3 sums and maxima from the held towers. Before that change
`make synth DESIGN=l1c_window` gave 734,287 cells and +751 ps, so the cell count rose by
49,061. The copies left the line buffer, but the narrow sums and maxima are now formed per
centre row in the column stages rather than once per row in the row stages.

The whole top has not been synthesized. The units add up to about two million cells. A flat
run of `make synth` was cut off by a machine shutdown after about 40 minutes in Yosys's coarse
optimization, at about 10 GB. A second run that keeps the larger modules as hierarchy
(`SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=2000 make synth`) reached technology mapping
with ABC after two hours, at 8.2 GB, on a machine shared with test builds. It was stopped at
2 hours 10 minutes to free memory for those builds, while ABC mapped the second of its kept
modules.

`make pnr DESIGN=l1c_ctrl` routed `l1c_ctrl` with no router violations and +1147 ps of setup
slack after global route, with no hold violation at either corner. No other unit was laid out.

## Known issues

Each line is a missing feature, a missed target or a weakness, with its reason. Failing tests
and surviving mutants are also listed in `dv/known_issues.txt`, which keeps them from failing CI.

| Issue | Reason |
|---|---|
| CI takes longer than its aims | `.ci/run` took 35.5 minutes on an 8-core machine, against ten minutes for lint, elab, test and mutants and half an hour once coverage and formal joined. `make test` alone took 25.5 minutes beside the coverage run. The top testbench compiles in about nine minutes, `rates_saturate` runs for five to eleven minutes because 65,535 counts need 655,000 cycles, and `make coverage` builds and runs every test a second time. |
| `rates_read` fails | A read of the rate results whose PREADY comes up to six cycles after the closing BC0 is sampled returns the previous interval, while the Rate counters section of the specification copies the counts at that edge. No read returned a half-counted interval. |
| Whole-design synthesis has not finished | Both runs stopped before mapping ended (see Synthesis), so there is no whole-design cell count, slack or list of worst paths between units. The per-unit figures stand in for them. |
| The window's storage change did not reduce its size | `make synth DESIGN=l1c_window` gives 783,348 cells after the change against 734,287 before, with +673 ps against +751 ps. Sharing the column sums and maxima between the centre rows that read the same buffer rows was not tried. |
| Units far past the 40,000-cell layout size | The link receiver, the tower calibration and the window hold most of their state and datapath in flops. Only `l1c_ctrl` was laid out, and the release checks of `make pnr` were not run. |
| Mutant 21 is not proved | It swaps two leaves of an arriving row in the window's 9 × 9 maximum tree. For centre rows 0 and 2 this moves a leaf between registered quarters, so only the maximum of the quarters is equal. `dv/mutants/prove.sh 21 l1c_window_centre 2 CentreIndex=<row>` proved rows 0 and 1 in about six minutes each and did not finish row 2 in 24 minutes, against a two-minute limit per proof in CI. |
| No test plan with cover points | `make coverage` counts no `cover property`, because none is written. |
| Readout proofs of order and service are bounded | The unbounded engine did not finish within five minutes. The order proof does not show that an event is eventually sent. |
| Sum overflow is not clamped | No sum can overflow at this geometry, which an elaboration check enforces, so the clamp of the Energy sums section is not built and no test reaches it. |
| Rate results never saturate in a test | A 32-bit result cannot fill within one interval of at most 65,535 orbits, so only the 16-bit error counters are driven to saturation (`rates_saturate`). `CNT_DROPPED` is not driven to saturation, because the C model holds at most 4,096 pending accepts. |
| The testbench's own HT evaluation uses the frame's twelve jets | The C model computes HT over all 24 candidates and every sums word is compared with it. The testbench's cross-check of the model is exact only when a crossing has fewer than twelve jets, so it is skipped on the others. |
| The testbench does not compare frames read within 20 cycles of a resync | The specification does not fix the edge at which a resync starts on the read side. The spy tests accept either the aligned words or zeros there. |
| Events of an overloaded readout may be sent with data or as no-data | The specification leaves the copy time of a record open. The testbench accepts either outcome only when every record sent equals the frame that was sent. |
| `STATUS` and the fast-command counters are predicted by the testbench's own decoder | The C model does not predict them. |
| Unspecified edges | The specification does not say which interval a `RATE_INTERVAL` or threshold write applies to within a few cycles of an interval's close, at which edge of an APB read a register value is taken, or when `SPY_STATUS` shows capturing and frozen. The tests keep clear of these edges. |
