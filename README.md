# Cassis-L1CT

Cassis-L1CT is a regional Level-1 calorimeter trigger processor. One chip takes 832 trigger
towers per bunch crossing on 24 input lanes, finds jets, e/γ and τ candidates and energy sums,
and sends the twelve highest objects of each class on three output lanes at a fixed latency of
32 cycles of its 400 MHz clock. Accepted crossings are read out on a 256-bit AXI4-Stream
master. Configuration is through APB4. The specification is `doc/interface.rst`.

```
 24 lanes ──> link_rx ──> tower_cal ──┬──> window ──┬──> jet_finder ──> jet_sort ──┐
 (64 bit)     lock, CRC,   4-segment  │    9-row    │     24 slots,     bitonic     │
              deskew       gain       │    buffer   │     ρ subtract    24 -> 12    │
                  │                   └──> pileup ──┘                              v
                  │                        ρ per ring ─────────────────────> out_framer ──> 3 lanes
                  └──────── link status ─────────────────────────────────────>   │
                                                                                 v record
 fast commands ──> ctrl (APB4, banks, timebase) ── L1A ──> readout: ring 512, descriptors,
 APB4 <──────────>                                         derandomizer 16 ──> AXI4-Stream, busy
```

## Features

| Unit | Function | State |
|---|---|---|
| `l1c_link_rx` | 24 lane receivers (lock FSM, header check, CRC-32), 32-word elastic buffers, alignment to crossing zero with the 16-cycle window, masking, link status, lane counters | built |
| `l1c_tower_cal` | 96 calibrators a cycle, four-segment gain per column for ECAL and HCAL, two banks | built |
| `l1c_pileup` | ρ per η ring from a reciprocal table, two cycles after the last row | built |
| `l1c_window` | 3×3, 5×5, 9×9 sums and strict and loose maxima for 84 sites a cycle | built |
| `l1c_jet_finder` | seeds in the global order, 24 fixed slots, ρ subtraction, η scale | built |
| `l1c_jet_sort` | bitonic network, top twelve of 24 | built |
| `l1c_out_framer` | three output lanes at the fixed slot, CRC-32, link quality word, crossing record | built |
| `l1c_readout` | 512-crossing ring in SRAM macros, windows of 1 to 5, 32 descriptors, 16-event derandomizer, AXI4-Stream master, busy | built |
| `l1c_ctrl` | APB4 slave, configuration bus, bank switch, fast-command decoder, local timebase | built |
| e/γ and τ clustering, merge sorters | | not built: output lanes 1 and 2 carry zero objects |
| energy sums | | not built: words 7 and 8 carry zero |
| spy buffer, rate counters | | not built: their addresses answer with PSLVERR |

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
| `make model && ./build/l1c_model --scene plateau --config cfg/default.cfg --dump` | the C model alone |
| `make mutants` | applies the mutant table to copies of the RTL and runs each unit test |
| `make synth DESIGN=<unit>` | stock OpenROAD flow synthesis and timing on ASAP7 |
| `make pnr DESIGN=<unit>` | layout of one unit (outside CI) |

CI runs `.ci/run`, which calls `make lint`, `make elab`, `make test` and `make mutants`.

## Measured results

Every figure below was measured on this repository with the command in its row.

| Target | Requirement | Result | Measured by |
|---|---|---|---|
| Fixed latency | at most 48 cycles, the same on every crossing | 32 cycles on every crossing of every top-level test, skew 0 to 16 | `make run SCENE=pileup N=20000 SEED=11`, `make run SCENE=links SKEW=16 DROP_LANE=7 CRC_ERR=3`, `make test` |
| Crossings without a gap | 20,000 at full occupancy | 20,306 crossings, one frame each, consecutive numbers | `make run SCENE=pileup N=20000 SEED=11` |
| Jet ET residual | 99.5% within max(1 LSB, 1%) above 20 GeV | 29,543 of 29,543 jets (100%) | `make run SCENE=pileup N=20000 SEED=11` |
| e/γ ET residual | same | not measured, the e/γ unit is not built | |
| Readout | nothing lost, busy never raised at one accept per 40 crossings | 400 events, nothing lost, busy never rose | `make run SCENE=readout L1A_MEAN=40 BURST=8 WINDOW=5 SINK_READY=50` |
| Readout, three bursts within 39 crossings | busy never raised | 14 events pending, busy low | `make unit` (`l1c_readout`) |
| Mutants | every one killed or proved equivalent, at most two waived | 26 of 30 killed, 2 waived as equivalent (11, 29), 2 surviving (19, 21) | `make mutants` |

Synthesis of each unit with the stock OpenROAD flow on ASAP7 at 2,500 ps, slow corner
(`make synth DESIGN=<unit>`). No path fails. The whole top was not synthesized, because the
units together come to about 1.7 million cells.

| Unit | Worst setup slack | Cells |
|---|---|---|
| `l1c_link_rx` | +1457 ps | 334,472 |
| `l1c_tower_cal` | +980 ps | 270,690 |
| `l1c_pileup` | +653 ps (ρ multiply stage +711 ps) | 118,614 |
| `l1c_window` | +751 ps | 734,287 |
| `l1c_jet_finder` | +510 ps | 85,990 |
| `l1c_jet_sort` | +1197 ps | 41,009 |
| `l1c_out_framer` | +1494 ps | 36,856 |
| `l1c_readout` | +900 ps | 57,216 and 24 SRAM macros |
| `l1c_ctrl` | +1122 ps | 3,233 |

`make pnr DESIGN=l1c_ctrl` routed `l1c_ctrl` with no router violations and +1147 ps of setup
slack after global route, with no hold violation at either corner. No other unit was laid out.

## Known issues

Each line is a missing feature, a missed target or a weakness, with its reason.

| Issue | Reason |
|---|---|
| e/γ and τ clustering, merge sorters and energy sums are not built | Output lanes 1 and 2 carry zero objects and words 7 and 8 carry zero sums. The scoreboard still compares these fields and prints their mismatch counts on every run, but the verdict rests on the built fields only (`UNBUILT=egamma,tau,sums`). |
| Spy buffer and rate counters are not built | Their address range answers with PSLVERR. |
| Design review finding 1 is covered only for ρ in the jet finder | Isolation and sums, which also read per-crossing stores, are not built. |
| Units far past the 40,000-cell layout size | The window (734k cells), the link receiver (334k) and the tower calibration (271k) hold most of their state and datapath in flops. Only `l1c_ctrl` was laid out. `make synth` of the whole top and the release checks of `make pnr` were not run. |
| CI takes longer than the ten-minute aim | `.ci/run` took 12 to 16 minutes on an 8-core machine, because `make test` builds the top testbench in about five minutes and `make mutants` builds a unit testbench for each of the 30 mutants. |
| Mutants 19 and 21 survive their unit tests | Both look equivalent (a masked saturation bit of the sorter's padding entries, two leaves of one maximum tree in swapped order). `eqy` stalled in its partition step and `dv/mutants/prove.sh` did not finish within 30 minutes, so neither is proved. They are listed in `dv/known_issues.txt`. |
| Coverage and formal targets are not run | They join CI once every unit runs at the top level. The checkers' properties run as concurrent SVA in simulation only. |
| The testbench does not compare frames read within 20 cycles of a resync | The specification does not fix the edge at which a resync starts on the read side. |
| Events of an overloaded readout may be sent with data or as no-data | The specification leaves the copy time of a record open. The testbench accepts either outcome only when every record sent equals the frame that was sent. |
| `STATUS` and the fast-command counters are predicted by the testbench's own decoder | The C model does not predict them. |
