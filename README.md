# Korea-D2D die-to-die link adapter, traffic manager and package link

Korea-D2D joins the core die of a switch to a SerDes I/O die over 18 physical lanes in each direction, each carrying a 40-bit word per cycle at 400 MHz. Sixteen lanes carry a continuous stream of 320-byte flits and two are spares. Two 512-bit cell ports and one 64-bit control port share 204.8 Gb/s of payload each way. The far end of the link is a second copy of the same block.

```
             +------------------------------ kor_d2d_adapter ---------------------------------+
 s_cell0 --> | class arbiter --> retry TX --> flit packer --> TX remap                        | --> phy_tx_data
 s_cell1 --> | (DRR, bucket,     (seq, replay  (header,       (map, spares, half width,       |     (18 x 40)
 s_ctrl  --> |  TX credits)       RAM)          CRCs)          training sets)                 |
             |                                                                                |
 m_cell0 <-- | RX class buffers <-- retry RX <-- flit unpacker <-- RX remap <-- lane monitor  | <-- phy_rx_data
 m_cell1 <-- | (credit return)      (seq check,  (CRC verdict,     (map)        <-- deskew    | <-- phy_rx_lock
 m_ctrl  <-- |                       NAK)         header)                                     |
             |                                                                                |
 APB3   <--> | registers, counters, irq            training and repair controller             |
             +--------------------------------------------------------------------------------+
```

This repository holds the adapter, its companion the shared-buffer traffic manager `kor_tm` that feeds the adapter's two cell ports (see [Traffic manager](#traffic-manager)), and the package link `kor_plink`, which carries the adapter's traffic between two packages over a four-lane SerDes channel (see [Package link](#package-link)). Release 1.1 holds the adapter and the traffic manager. The adapter's link controller, sideband engine, deskew unit and training-set generator and reader have changed since then (its training sets now carry an epoch), and its figures below, layout included, are those of the current RTL. The package link is new and not yet released: its RTL and top-level tests are complete, and its synthesis, timing, proofs, mutants and layout have not been run. Everything up to the traffic manager's section describes the adapter.

The specification is [doc/interface.rst](doc/interface.rst). The design review record is [doc/design_review.rst](doc/design_review.rst), and the protocol models are described in [doc/protocol_models.rst](doc/protocol_models.rst).

## Features

- 18 lanes per direction (16 in use, 2 spares), each a 40-bit word per cycle at 400 MHz, carrying 320-byte flits with a CRC-32 (as zlib computes it) and a CRC-8 check byte per lane, so every error is charged to the lane that made it.
- Training with alignment marker and set index, deskew of up to 8 words per lane, lane IDs, reversal detection, and lanes that fail training left out of the map. Every set carries the sender's training epoch and echoes the partner's, so neither side follows a countdown that answers an earlier training, at any channel delay the retry unit covers.
- BER-driven spare repair while traffic runs: tumbling error windows per lane, charged only by flits with exactly one failing lane not already replaced, and a map switch at an agreed flit with the map acknowledgement in its own header field. The request is repeated until it is answered, so a request lost until after its switch flit is applied late, with no retrain.
- Half-width fallback on 8 lanes after a management acknowledgement, with the healthy direction running on, because acks and credits travel in a link record that is repeated on two lane groups with its own CRC-16.
- Go-back-N replay from a 32-flit replay buffer in SRAM macros, with NAK epochs, re-request and ack timers, and a rewind at every switch flit.
- Warm retrain by command, by consecutive rejected flits, by a flit counter mismatch, or on training sets seen in flit mode. A protocol error and a die reset restart the link cold, with the flush rules of the specification (no headless or joined cell, cut cells marked with tuser, credits restarted at free space).
- Three classes on one link: two 512-bit cell ports packed as byte streams, so cells of any length of 64 bytes or more fill every slot, and a 64-bit control port with strict priority under a token bucket. The cell classes share the rest by deficit round robin with programmable weights. Each class has its own credit pool, so a stalled class never blocks the others.
- APB3 registers with per-lane and per-class counters, interrupts and the management acknowledgement, and a C header in `sw/`.
- Build options: `SPARE_EN = 0` (16 lanes, reversal only) and `CTRL_EN = 0` (no control class).

## Using it

The RTL is in `rtl/`. `rtl/kor_d2d_adapter.f` lists the design sources of every build, and `rtl/kor_checkers.f` the bound assertion checkers for simulation. Build options are the top-level parameters `SPARE_EN` and `CTRL_EN` (see the specification). Software sees the block through `sw/kor_d2d_regs.h`. The tools behind each make target and their versions are listed in [tools/README.rst](tools/README.rst).

| Command | What it does |
|---|---|
| `make lint test elab formal mutants coverage` | The test command that CI runs |
| `make test` | Model self-tests, the unit testbenches of the traffic manager and of the package link's FEC decoder, and every top-level test run of the three blocks (`make -C dv RUN` runs one) |
| `make lint` | Verilator `-Wall` and slang on the default, `SPARE_EN=0` and `CTRL_EN=0` builds, on `kor_tm`, and on both builds of `kor_plink` |
| `make elab` | Synthesis lint of every build, of `kor_tm` and of both builds of `kor_plink`: no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of ordering, ownership and credit bounds in the adapter and the traffic manager |
| `make mutants` | The table of 61 one-line RTL faults in `dv/mutants` (31 for the adapter and 30 for the traffic manager), each run against its test |
| `make coverage` | Every top-level test under Verilator with line and branch coverage of the RTL (at least 90% of each) for each block, and the cover points of the test plan (every one hit) for the adapter and the traffic manager |
| `make model` | The Murphi protocol models of the adapter and of the package link (outside CI; `make -C model plink` runs the package link's alone) |
| `make synth` | Synthesis of every build and of `kor_tm` for ASAP7 at 400 MHz, slow corner (outside CI) |
| `make synth-units` | Cells, flops and area by unit, of the adapter's default build and of `kor_tm` (outside CI) |
| `make pnr` | Synthesis and layout of the adapter's default build (`make pnr-adapter`) and of `kor_tm` (`make pnr-tm`) under OpenROAD-flow-scripts at the WC and BC corners, with a check of the flow's reports (outside CI) |
| `make equiv` | Equivalence of the synthesized netlists of the adapter and of `kor_tm` with the RTL, or of other netlists with `NETLIST=...` and `TM_NETLIST=...`, such as `build/pnr/kor_d2d_adapter_routed.v` and `build/pnr-tm/kor_tm_routed.v` after `make pnr` (outside CI) |
| `make gls` | Synthesis, then the bring-up, traffic and X-start tests with adapter A as the netlist, and the same three with `kor_tm` as the netlist (outside CI) |

`bash .ci/run` installs the Python packages and runs `make lint test elab formal mutants coverage`.

## Measured results

All simulation figures come from two adapters joined by a 16-cycle channel model (seed 1). Each names the make target that measured it. `make -C dv RUN` runs one test run and prints the figure in `build/dv/RUN/sim.log`.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Payload utilization, zero BER, 65-byte cells | at least 95% of 204.8 Gb/s | 100.0% | `make -C dv util65` |
| Payload utilization, cells of 64 to 1,518 bytes | at least 95% | 100.0% | `make -C dv utilrand` |
| NOPs in steady state at a round trip of exactly 128 cycles | none | 0 in 256 flits | `make -C dv roundtrip` |
| Cell slot shares over 10,210 flits, both cell ports saturated, control at its cap | within 2% of the weight share | 1:1 gives 0.5000 / 0.5000, 3:1 gives 0.7500 / 0.2500, 1:4 gives 0.2000 / 0.8000, 7:2 gives 0.7778 / 0.2222 | `make -C dv fair11 fair31 fair14 fair72` |
| Cell 0 slot share at 255:1, cells of 64 to 1,518 bytes, no control | within 2% of the smaller of the weight share (0.9961) and the rate port 0 can offer (0.9607) | 0.9608 | `make -C dv fair255` |
| Control latency, messages of 1 to 8 beats, saturated cells, worst over the run | at most 48 cycles | 35 cycles | `make -C dv latency ctrllength` |
| Threshold crossing to traffic on the spare, marginal lane, both cell ports saturated | at most 4,000 cycles, no payload byte lost, duplicated or reordered | 272 cycles, none lost, duplicated or reordered | `make -C dv repairtime` |
| Dead lane to traffic on the spare, default RETRAIN_LIMIT | at most 4,000 cycles | 272 cycles, no retrain | `make -C dv repair` |
| Dead lane with every MAP_REQ lost until after the switch flit | at most 4,000 cycles | 340 cycles, no retrain, none lost, duplicated or reordered | `make -C dv latemap` |
| Reset to link up | | 208 cycles | `make -C dv bringup` |
| Top-level tests of the adapter | every test passes | 98 tests in 62 runs pass | `make test` |
| Line and branch coverage of the RTL, all 98 tests under Verilator | at least 90% each | 97.9% of lines, 97.8% of branches | `make coverage` |
| Cover points of the test plan (`dv/README.rst`) | every one hit | 179 of 179, none excluded | `make coverage` |
| Formal proofs of the adapter (SymbiYosys, unbounded), each property also a concurrent assertion in simulation | | 26 of 26 tasks pass, 4 of them the proof of mutant row 10 | `make formal` |
| RTL mutants of the adapter (rows 1 to 34, 31 rows) | every row killed or waived | 30 killed, 1 proved equivalent (row 10, `dv/mutants/README.rst`) | `make mutants` |
| Protocol models (Murphi) | no error or deadlock | 9 runs pass (the two of the training handshake check that the link comes up, in place of deadlock), the longest 119 s | `make model` |
| Synthesis, ASAP7 slow corner, 2,500 ps, default build | no negative slack | +129 ps (ideal clock, no placement), 251,312 cells, 51,192 flops, 44,633 um2 with the macros | `make synth-default` |
| Synthesis of the `SPARE_EN = 0` and `CTRL_EN = 0` builds | no negative slack | +132 ps, 241,044 cells, 49,584 flops, 43,481 um2, and +209 ps, 236,466 cells, 47,140 flops, 41,232 um2 | `make synth-spare_off synth-ctrl_off` |
| Layout of the whole default build at full size, WC and BC, 2,500 ps | every net routed, no router DRC violation, no negative setup or hold slack | 306,077 of 306,077 nets routed, 0 router violations, worst setup +506.5 ps (WC) and +891.6 ps (BC), worst hold +43.1 ps (WC) and +9.5 ps (BC), no negative total | `make pnr-adapter` |
| Layout size | | 301,385 cells (27,287 of them hold buffers) and 36 macros, core 112,670 um2 at 43.7% utilization, 10 minutes on 4 cores with synthesis | `make pnr-adapter` |
| Equivalence with the RTL, macros compared at their pins | exit 0 | synthesized netlist: exit 0 in 295 s; routed netlist: exit 0 in 247 s | `make equiv-adapter`, `make equiv-adapter NETLIST=build/pnr/kor_d2d_adapter_routed.v` |
| Gate-level simulation, adapter A as the synthesized netlist, B as RTL | the bring-up and traffic tests pass | bring-up 3 of 3 and traffic 2 of 2 pass, link up after 208 cycles as in RTL | `make gls-adapter` |
| Control outputs of the netlist after reset, from unknown state | every tready, tvalid, tlast, tuser, pready, pslverr, irq and phy_tx_data known in every cycle | 1,040 cycles checked from the first cycle after reset, none with an unknown value | `make gls-adapter` |

Synthesis maps the replay buffer to 8 `fakeram7_128x64` macros, each cell RX buffer to 8 `fakeregfile_128x64` and the control RX buffer to 12 `fakeregfile_32x46`. Its slack comes from the path report of the synthesis tool, which assumes an ideal clock and wires from fan-out alone, and hold is not timed there. The layout times the ports against a virtual clock that follows the clock tree, keeps a hold margin of 10 ps and a setup margin of 50 ps, and times the reset from clock tree synthesis on (`syn/kor_d2d_adapter.sdc` gives the reasons).

## Synthesis by unit

The table divides the synthesized default build (ASAP7 slow corner, 2,500 ps) among the submodule instances of `kor_d2d_adapter`, as measured by `make synth-units`. That run keeps every module in the netlist but lets synthesis optimise across the module borders, so its totals and slack are exactly those of `make synth`. Logic that synthesis shares between units is counted at the top level, and the area includes the macros.

| Unit | Instance | Cells | Flops | Macros | Area (um2) |
|---|---|---:|---:|---:|---:|
| Class arbiter with cell and control packers | `u_class_arb` | 40,323 | 8,338 |  | 5,770 |
| Retry TX with the replay buffer | `u_retry_tx` | 15,496 | 6,360 | 8 | 5,628 |
| Flit packer | `u_flit_pack` | 11,626 | 2,624 |  | 1,991 |
| TX remap | `u_remap_tx` | 20,745 | 2,076 |  | 3,069 |
| Deskew | `u_deskew` | 22,344 | 7,596 |  | 3,710 |
| Lane monitor | `u_lane_monitor` | 5,519 | 547 |  | 775 |
| RX remap | `u_remap_rx` | 10,745 | 2,004 |  | 1,685 |
| Flit unpacker | `u_flit_unpack` | 25,114 | 4,206 |  | 3,773 |
| Retry RX | `u_retry_rx` | 2,238 | 573 |  | 364 |
| RX class buffers | `u_rx_class_buf` | 59,397 | 13,060 | 28 | 13,834 |
| Link controller with sideband and training | `u_link_ctrl` | 12,247 | 2,399 |  | 1,695 |
| Registers | `u_apb_regs` | 5,877 | 1,409 |  | 805 |
| Top level (logic shared between units) | | 19,641 | | | 1,533 |
| Total | | 251,312 | 51,192 | 36 | 44,633 |

The three largest flop holders are these:

- The RX class buffers keep only slot data in their register-file macros. Each cell class holds its 128 slot descriptors in flops, and its egress has a three-slot skid, a 128-byte realignment ring and a two-beat output queue, about 5,500 flops per cell class.
- The class arbiter registers each 512-bit cell port beat and builds a partial 64-byte slot, with a two-entry queue of beats and another of finished slots behind it, about 3,200 flops per cell port. The control packer adds 1,720 flops for the same stages.
- The deskew unit keeps a history line of nine 40-bit words with their lock bits on each of the 18 RX lanes (6,642 flops), from which the training-set finder reads four words and the aligned word is picked at the lane's delay.

## Traffic manager

The traffic manager, `kor_tm`, is the adapter's companion and a second top level in this repository. It sits in front of the adapter's transmit side: two ingress ports take cells from the two halves of the switch pipeline, and two egress ports feed the adapter's two cell ports. Cells wait in one shared 128 KB buffer, in a queue per egress port and priority, until the port's scheduler sends them. Lossless priorities are paused through `pause_out` and never dropped, and lossy ones are dropped whole by dynamic thresholds.

```
 s_in0 --> ingress 0 --+                                     +--> scheduler 0 --+
                       +--> buffer manager --> data banks ---+                  +--> read arbiter --> egress 0 --> m_out0
 s_in1 --> ingress 1 --+    (free bitmaps,     (4 x 256 x    |                  |    (one read a      (unit to beats,
           (admission,       bank choice)       1,024 bits)  +--> scheduler 1 --+     cycle)           output FIFO) --> m_out1
            unit build)          |                                                    |
                                 +----------- queue manager (17 lists, unit records) <+
 admission and accounting (PG and queue counters, thresholds, pause_out)      APB registers, irq
```

The specification is [doc/traffic_manager.rst](doc/traffic_manager.rst). The findings of the plan's review are rows TM1 to TM9 of [doc/design_review.rst](doc/design_review.rst), and those of a code review of the built block rows TM10 to TM16.

### Features

- Two 512-bit AXI4-Stream ingress ports and two egress ports, one beat per cycle each at 400 MHz, cells of 1 byte to a programmable maximum (9,216 bytes by default). Longer cells are cut, counted and thrown away.
- One shared buffer of 1,024 units of 128 bytes in four single-port banks (16 `fakeram7_256x256` in synthesis), with the unit records and lists in flops so that the reader follows a cell one unit per cycle.
- 16 queues (egress port and priority) with strict priority and byte-granular deficit round robin (quanta of 64 bytes times the weight, negative deficit carried over, kept while a queue is paused), `pause_in` per queue, port enable and a flush command whose discard walker frees units without a buffer read.
- Admission per priority group (ingress port and priority) with a guaranteed minimum, a shared pool with dynamic thresholds (alpha from 1/16 to 8) per PG and per queue, a reserve, and for lossless PGs XOFF and XON with hysteresis and a headroom pool sized by the specification's formula.
- APB3 registers with per-PG and per-queue counters (48-bit byte counters read through a shadow), watermarks and interrupts, and a C header in `sw/kor_tm_regs.h`.

### Using it

`rtl/kor_tm.f` lists the design sources and `rtl/kor_tm_checkers.f` the bound checkers. The one build parameter is `PAUSE_RESPONSE` (default 32), which sets the reset values of the headroom registers. Software sees the block through `sw/kor_tm_regs.h`. The make targets above take the traffic manager beside the adapter. `make -C dv tm_<name>` runs one of its top-level runs and `make -C dv unit_<name>` one of its unit testbenches (`dv/README.rst` lists them).

### Measured results

The figures come from the traffic manager's own testbench at seed 1, except where a row names the adapter pair. `make -C dv RUN` runs one test run and prints each figure on a `FIGURE` line of `build/dv/RUN/sim.log`.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Ingress rate, both ports, cells of 1, 63, 64, 65, 127, 128, 129 and random 1 to 9,216 bytes | one beat per cycle per port with `tready` high while the buffer has room | 1.0000 beats per cycle on each port, no cycle with `tready` held | `make -C dv tm_rate` |
| Egress rate, one port alone, 64, 65, 128, 129, 9,216-byte and random cells from 64 bytes | one beat per cycle | 1.0000 beats per cycle for every length | `make -C dv tm_rate` |
| Same while the discard walker frees a flush of the other port | one beat per cycle | 1.0000 beats per cycle for every length | `make -C dv tm_rate` |
| Egress rate, both ports together, the same lengths | at least 64 bytes per cycle | 64.00 (64 bytes), 65.00 (65), 128.00 (128), 64.50 (129), 126.80 (9,216) and 126.03 (random) bytes per cycle | `make -C dv tm_rate` |
| DRR shares over 10,000 cells, every DRR queue of the port backlogged | each within 2% of its weight share | worst 0.00% at 1:1, 0.02% at 1:3, 0.20% at 1:2:4:8 and 0.04% beside a strict queue, over 64-byte and random cells | `make -C dv tm_fair` |
| DRR under pause: weights 1 and 8, 9,216-byte cells, the weight-1 queue paused 20 cycles as each of its cells ends, 800 cells (10,000 would take 1.4 million cycles) | weight 8 within 2% of 8/9, weight 1 at most 1/9 + 0.02 | 0.8912 and 0.1087 (0.5000 and 0.5000 before the scheduler kept a paused queue's deficit) | `make -C dv tm_review10` |
| DRR under random `pause_in` pulses on one queue (10, 30 and 60% of cycles), weights 1:2:4:8, 2:3:5 and 1:1:1:1, 64-byte and random cells, 10,000 cells each | every queue not paused at least its weight share less 0.02 | all 18 cases pass, smallest margin +0.0009, the paused queue always below its own share | `make -C dv tm_drrpause tm_drrpause1 tm_drrpause2 tm_drrpause3 tm_drrpause4` |
| A queue whose cells arrive just in time against a backlogged one, 10,000 cells | at most its weight share plus 0.02 | 0.1066 against 0.1111 (1:8, 64-byte cells against 1,024-byte), 0.2153 against 0.2500 (1:3, random cells) | `make -C dv tm_drrjit` |
| Latency from the last beat of a 64-byte cell to its first egress beat, empty buffer | at most 16 cycles | 7 cycles (worst of 120 cells) | `make -C dv tm_latency` |
| 2:1 lossless incast, egress paused for 10,000 cycles, pipelines at their full `PAUSE_RESPONSE` (the last cell, of the maximum length, started exactly `PAUSE_RESPONSE` cycles after each rise), headroom set to the formula, at `PAUSE_RESPONSE` 32, 64 and 1 (H = 112, 144 and 81 units) | no lossless cell dropped, no `tready` hold | none dropped, no hold, no exhaustion wait, at most 104 of 112, 136 of 144 and 73 of 81 headroom units used per PG | `make -C dv tm_lossless tm_lossless64 tm_lossless1` |
| `pause_out` after the beat that completes a unit taking a PG to its threshold (or after the port's wait, for a unit held behind an exhausted PG) | at most 6 cycles | 3 cycles at worst over 1,363 crossings in the 34 runs | every top-level run (`kor_tm_checker` line of each `sim.log`) |
| Isolation: egress 1 stalled, and priority 5 of egress 0 paused | the other port at its full rate | 1.0000 beats per cycle on the other port in both cases, only the priorities sending to the stalled port paused | `make -C dv tm_isolation` |
| Adapter pair, cell class 1 stalled at B's egress | no lossless cell dropped, the other port at full share | none dropped, B's egress 0 at 1.0000 of 64 bytes per cycle, only priority 6 of ingress 0 paused | `make -C dv tm_pair` |
| One congested lossy queue, alpha codes 2, 4 and 6 | within 72 units (one maximum cell) of alpha / (1 + alpha) of the 528-unit pool | 123 against 105.6, 284 against 264.0, 443 against 422.4 units | `make -C dv tm_threshold` |
| Top-level tests | every test passes | 72 tests in 34 runs pass | `make test` |
| Unit testbenches (queue manager, admission, write side, read side, registers) | every check passes | 5 of 5 pass | `make -C dv unit` |
| Line and branch coverage of the `kor_tm` RTL over its top-level runs under Verilator | at least 90% each | 99.7% of lines (978 of 981), 97.9% of branches (507 of 518) of the `rtl/kor_tm*` files, checkers included, none excluded (69 tests; the adapter-pair run and the runs at other `PAUSE_RESPONSE` values stay on the simulator) | `make coverage` |
| Cover points of the traffic manager (`dv/README.rst`) | every one hit | 106 of 106 hit, 6 excluded with their reasons | `make coverage` |
| RTL mutants of the traffic manager (rows 35 to 64) | every row killed or waived | 29 killed, 1 waived (row 38, reason in `dv/mutants/README.rst`) | `make mutants` |
| Synthesis, ASAP7 slow corner, 2,500 ps | no negative slack | +31.7 ps (ideal clock, no placement), 354,780 cells, 67,762 flops, 94,171 um2 with the 16 macros | `make synth` |
| Layout at full size, WC and BC, 2,500 ps | every net routed, no router DRC violation, no negative setup or hold slack | 419,863 of 419,863 nets routed, 0 router violations, worst setup +388.6 ps (WC) and +813.2 ps (BC), worst hold +39.6 ps (WC) and +12.7 ps (BC), no negative total | `make pnr-tm` |
| Layout size | | 410,556 cells (23,123 of them hold buffers) and 16 macros, core 287,127 um2 at 34.7% utilization, 24 minutes on 4 cores | `make pnr-tm` |
| Equivalence with the RTL, macros compared at their pins | exit 0 | synthesized netlist: exit 0 in 1,202 s; routed netlist: exit 0 in 1,016 s | `make equiv-tm`, `make equiv-tm TM_NETLIST=build/pnr-tm/kor_tm_routed.v` |
| Gate-level simulation of the synthesized netlist, zero delay, against the reference model | the bring-up and mixed traffic tests pass | bring-up 2 of 2 and mixed traffic 1 of 1 pass (150 cells per port, 1 to 2,000 bytes, every priority, random `tready` and `pause_in`) | `make gls-tm` |
| Control outputs of the netlist after reset, from unknown state | every `tready`, `tvalid`, `tlast`, `tuser`, `pause_out`, `pready`, `pslverr` and `irq` known in every cycle | 2,211 cycles checked from the first cycle after reset, none unknown | `make gls-tm` |
| Formal proofs (SymbiYosys, unbounded), each property also a concurrent assertion in simulation | | 11 of 11 tasks pass: unit ownership and bank choice of the buffer manager, the place of every unit, list counts and cell order of the queue manager (at 3 unit records), order and room of the egress FIFO, and each scheduler's choice, deficit rules and deficit bounds (16,511 bytes either way) | `make formal` |

Synthesis maps the data banks to 16 `fakeram7_256x256` macros. Its slack comes from the same path report as the adapter's (ideal clock, wires from fan-out alone), and the tool's layout estimate gives +2.2 ps on the same netlist. The layout, which places and sizes the cells, meets 2,500 ps at WC with 388.6 ps to spare. The reader frees a unit one cycle after its read, from registers, to keep the record lookup out of the counter updates, and a flush relinks a queue from its registered head, because the port's scheduler starts no cell while the port is flushed. The layout keeps a 5 um halo round each bank and a 33% utilization, because the unit records' 1,024-way lookups are dense in wires (`syn/kor_tm_config.mk`).

### Synthesis by unit

Measured by `make synth-units` in the same way as the adapter's table.

| Unit | Instance | Cells | Flops | Macros | Area (um2) |
|---|---|---:|---:|---:|---:|
| Ingress ports | `u_ingress0`, `u_ingress1` | 9,896 | 4,598 |  | 1,942 |
| Admission and accounting | `u_admit` | 7,560 | 933 |  | 1,072 |
| Buffer manager | `u_buf_mgr` | 7,391 | 1,107 |  | 969 |
| Data banks | `u_buffer` | 6,335 | 2 | 16 | 44,776 |
| Queue manager | `u_qmgr` | 203,408 | 42,718 |  | 29,838 |
| Schedulers | `u_sched0`, `u_sched1` | 12,923 | 678 |  | 1,520 |
| Read arbiter | `u_read_arb` | 14,992 | 96 |  | 1,983 |
| Egress ports | `u_egress0`, `u_egress1` | 25,083 | 8,330 |  | 3,800 |
| Registers | `u_apb_regs` | 46,489 | 9,300 |  | 6,145 |
| Top level (logic shared between units) | | 20,703 | | | 2,126 |
| Total | | 354,780 | 67,762 | 16 | 94,171 |

The queue manager holds most of the flops: the records of the 1,024 units (owner, next unit and its meta, next cell and its meta, 42 bits each) sit in flops because the reader follows a cell one unit per cycle, and its lookups are 1,024-way multiplexers.

## Package link

The package link, `kor_plink`, is the third top level of this repository. It carries the adapter's three traffic classes between two packages over a four-lane SerDes channel, 160 bits per lane per cycle at 400 MHz, where the raw bit error rate can reach 1e-5 and errors come in short bursts on one lane. Every 320-byte flit carries eight interleaved RS(40,38) codewords that repair one bad byte each, a CRC-64 that catches what the code gets wrong, and a sequence number. The receiver asks for exactly the flits it finds missing and the sender replays only those, and slots are placed in the receive buffers by their index within their class, so a lost flit delays only the classes that had slots in it.

```
            +---------------------------------- kor_plink -------------------------------------+
 s_cell0 -->| class arbiter --> retry TX ----------> flit TX --------------> link control        |--> phy_tx_data
 s_cell1 -->| (adapter's:       (seq, replay RAM,    (header, CRC-64,        (training sets,      |    (4 x 160)
 s_ctrl  -->|  DRR, bucket,      request queue)       RS check symbols)       link state)         |
            |  TX credits)                                                                        |
            |                                                                                     |
 m_cell0 <--| RX class buffers <-- retry RX <-- flit RX <-------- FEC decoder <------ deskew      |<-- phy_rx_data
 m_cell1 <--| (placement by        (E, maps,     (CRC-64          (syndromes,         (lane        |<-- phy_rx_lock
 m_ctrl  <--|  index, credits,      requests,     verdict,          locate, correct,    delays,     |
            |  adapter's egress)    timers)       header)           lane counts)        lane order) |
 APB3   <-->| registers, lane statistics, irq                                                     |
            +-------------------------------------------------------------------------------------+
```

The specification is [doc/package_link.rst](doc/package_link.rst). The findings of the plan's review are rows PL1 to PL3 of [doc/design_review.rst](doc/design_review.rst), and the protocol models are described in [doc/protocol_models.rst](doc/protocol_models.rst).

### Features

- Four lanes each way, one 160-bit word per lane per cycle at 400 MHz, carrying 320-byte flits back to back: a 40-byte header, four 64-byte slots, a CRC-64/XZ and 16 FEC check symbols, so 204.8 Gb/s of payload each way.
- Eight interleaved RS(40,38) codewords per flit, byte `q` of a lane in codeword `q mod 8`, so one bad byte per codeword and any burst of up to 57 bits on one lane is corrected where it lands. Corrected bytes are counted per lane, with lifetime counters and tumbling windows with a threshold interrupt.
- Selective replay with 10-bit sequence numbers and a 128-flit window: the receiver keeps a received map, a frontier and a requested map, and asks for the oldest missing flit in the next header. Every header carries the two newest numbered requests, so one lost reverse flit loses no request, and REQUEST_TIMEOUT and REPLAY_TIMEOUT recover a lost request or replay. The sender serves each request number once from a queue of 8, replays before new flits, and keeps its flits in a one-port replay RAM.
- Slots are placed by their index in their class into 512-slot cell buffers and a 128-slot control buffer, so a lost flit holds back only the classes that had slots in it. Credits are cumulative slot counts in every header.
- The adapter's class arbiter, cell and control packers, egress realigners, RAM wrappers and FIFO, unchanged: two 512-bit cell ports sharing by deficit round robin and a 64-bit control port under a token bucket.
- Training sets with marker and set index, deskew of up to 8 words per lane, straight or reversed lane order, a countdown to flit 0, warm retrain by command, by RETRAIN_LIMIT rejected flits, by lock loss or on the partner's training sets, and a cold restart with the adapter's flush rules after a protocol error or a reset of one side. A side that cannot train reports its failing lanes and retries.
- APB3 registers with per-lane statistics, event counters, protocol errors by kind and interrupts, and a C header in `sw/kor_plink_regs.h`.
- Build option `CTRL_EN = 0` (no control class), and the buffer depths `RX_CELL_SLOTS` and `RX_CTRL_SLOTS`.

### Using it

`rtl/kor_plink.f` lists the design sources and `rtl/kor_plink_checkers.f` the bound checkers. The field tables of the FEC decoder, `rtl/kor_plink_gf_pkg.sv`, are generated by `rtl/gen/kor_plink_gf_tables.py` and committed. Software sees the block through `sw/kor_plink_regs.h`. The make targets above take the package link beside the other blocks. `make -C dv plink_<name>` runs one of its top-level runs, `make -C dv plink` all of them, and `make -C dv unit_plink_fec` the FEC decoder's own testbench. The testbench joins two `kor_plink` instances through a channel model per direction with a settable delay, skew, reversal, random bit errors, bursts, chosen bad bytes in chosen flits, lost flits, dead lanes and lock loss (`dv/tb_plink`), and every run checks every byte of every class, the bound checkers and the flit logs of both directions against the reference model in `dv/model`.

### Measured results

The figures come from two `kor_plink` instances joined by the testbench's channel model (seed 1). `make -C dv RUN` runs one test run and prints each figure on a `FIGURE` line of `build/dv/RUN/sim.log`. Utilization is payload delivered at the receiving ports over 256 bytes every 4 cycles, in steady state.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Utilization, no errors, both cell ports saturated, cells of 64 to 1,518 bytes and of 65 bytes, 16-cycle channel | at least 95% of 204.8 Gb/s | 99.99% and 99.99% over 2,000 flits | `make -C dv plink_util16` |
| Utilization, no errors, both cell ports saturated, 64-cycle channel | at least 95% | 100.00% | `make -C dv plink_util64` |
| Utilization, no errors, cell port 0 alone, 64-cycle channel | at least 95% | 95.99% (random cells of 64 to 1,518 bytes fill about 96% of the port's beats) | `make -C dv plink_utilone` |
| FEC: one bad byte in each of the 8 codewords of 64 flits, and 228 bursts of 1 to 57 bits on every lane | every flit delivered with no replay, corrections as injected | 512 of 512 and 1,026 of 1,026 bytes corrected, no replay, no CRC reject | `make -C dv plink_fec` |
| Utilization, 1% of flits uncorrectable in both directions, both cell ports saturated, 64-cycle channel | at least 90%, every byte once and in order | 99.46% over 3,000 flits (the model predicts 98.86%), every byte once and in order | `make -C dv plink_loss` |
| Utilization, random bit errors at 1e-5 on every lane, 64-cycle channel | at least 95% | 100.00% | `make -C dv plink_ber` |
| Loss recovery, worst of 6 single losses | at most 2 x channel + 64 cycles | 72 cycles at a 16-cycle channel (limit 96), 168 at 64 (limit 192) | `make -C dv plink_recovery` |
| Isolation: a lost flit holding only cell 0 slots | cell 1 and control never wait for its replay, and are delayed only by replays sent ahead of them, 4 cycles each | 6 cases, cell 1 and control bytes behind the loss delivered before the replay | `make -C dv plink_isolation` |
| Isolation: cell 1's credits never return | the other classes at full share | cell 0 and control take 99.99% of the slots (cell 0 0.8950, control 0.1049 against a 10% cap) | `make -C dv plink_isolation` |
| Cell 0 slot share over 10,000 flits, control at a 10% cap, no errors | within 2% of the weight share | 1:1 gives 0.5000, 3:1 gives 0.7500, 7:1 gives 0.8750, 1:7 gives 0.1250 | `make -C dv plink_fair` |
| The same at 1% uncorrectable flits, 64-cycle channel (review row PL2) | within 2% of the weight share | 7:1 gives 0.8750, 1:7 gives 0.1250 | `make -C dv plink_fairloss` |
| Control latency, messages of 1 to 8 beats, saturated cells | at most 48 cycles at a 16-cycle channel, 96 at 64 | 42 and 90 cycles | `make -C dv plink_latency` |
| Reset to link up, 16-cycle channel | | 136 to 152 cycles | `make -C dv plink_training` |
| FEC decoder testbench: every single-byte error at each of the 320 positions, all 255 values at 28 positions, 1,000 double errors against reedsolo, 57-bit bursts at all 640 offsets of every lane and shorter bursts across beat and flit ends | every flit as reedsolo decodes it | 13,161 flits, 0 errors, 0 disagreements with reedsolo | `make -C dv unit_plink_fec` |
| Protocol models (Murphi) | no error or deadlock | 5 runs pass, the longest 72 s | `make -C model plink` |
| Top-level tests of the package link | every test passes | 61 tests in 36 runs pass | `make test` |
| Line and branch coverage of the `kor_plink` RTL over its top-level runs under Verilator | at least 90% each | 99.9% of lines (716 of 717), 96.1% of branches (371 of 386) of the `rtl/kor_plink*` files, checkers and elaboration-time functions excluded (`dv/plink_coverage_waivers.txt`), the fairness runs and the runs of other builds or tops left out | `make coverage` |

## Known issues

- The layout was run with one placement seed and is checked by the router alone. On an earlier layout of the same configuration, the router's own DRC check of the routed database listed 11 V4 cut-spacing items between supply vias and a V4 blockage that keeps the router off the pins of the register-file macros, and that check was not repeated on the final layout. The blockage is not drawn in the GDS. There is no sign-off DRC deck for ASAP7 in the flow, so no separate DRC or LVS was run.
- Gate-level simulation runs with zero-delay cell models and timing checks off, so it checks function and reset, not timing. Only adapter A is a netlist.
- A request that is never answered (dead lanes in both directions at once, or every MAP_REQ lost for good) still ends in one warm retrain per side, after the 64-flit bound of the specification (694 cycles after the lane dies in `make -C dv models`). No byte is lost.
- At a late switch, A can send one NOP on the new map stamped with the NAK epoch it already honoured, so B opens a new epoch and A rewinds once more (design review row T3). It costs about one round trip and loses nothing.
- The protocol models leave out data in the B to A direction, the control class, DRR and the token bucket, slot packing, and combinations of events within one run. The training model steps one set at a time with both ends in the same set phase and equal delays both ways, and leaves out the training timeout, DOWN and the lane masks (`doc/protocol_models.rst`).
- A corrupted set that still reads as a good set (marker intact and a matching CRC-8) with another epoch while our TX counts down sends our TX back to READY sets although the partner has not restarted. The link then waits for the 8,192-cycle training timeout and trains again.
- The training epoch is 2 bits wide, so a countdown that answers a training four epochs back is taken for one that answers the current training. It takes four restarts of one side between a set it sends and the partner's answer. The training model shows the link stalling after four retrain commands until the training timeout ends it (`doc/protocol_models.rst`), and no simulation run has shown it.
- When both adapters are reset while training sets are still in flight on a long channel (8 cycles of reset on a 32-cycle channel), a receiver can align its lanes on the stale sets, and the link comes up only after the 8,192-cycle training timeout (8,436 cycles after the reset) instead of about 276 cycles. The tests hold the reset for longer than the channel delay.
- A late request of the same width is acknowledged from flit F on but applied at F + 2 (F + 1 at half width), so B can reject a flit on the old map after its hold has ended, and with a `RETRAIN_LIMIT` below 3 a late switch can end in a warm retrain.
- The concurrent twin `no_handoff_before_restart` of the link controller proof behind mutant row 10 has not been seen to fail on a planted fault, as the other twins were, because no one-line fault of the link controller was found that breaks it.
- Half-width traffic has no rate target in the requirements. The test expects at least 95% of 102.4 Gb/s and measures 100%.
- The `SPARE_EN = 0` and `CTRL_EN = 0` builds are synthesized but not laid out. The synthesis tool's layout estimate leaves them +51 ps and +41 ps (+132 ps and +209 ps on the path report), on the path from the link controller's word counter to the chip enable of a replay RAM macro and on the flit packer's CRC path.
- Traffic manager: the layout was run with one placement seed and is checked by the router alone, as the adapter's. The macro placer arranges the 16 banks differently for small netlist changes, and at 40% utilization with a 2 um halo one arrangement left about 17,000 tracks of global routing overflow, so the configuration keeps both a 33% utilization and a 5 um halo.
- Traffic manager: the synthesis margin is thin, +31.7 ps on the path report and +2.2 ps on the tool's layout estimate, on the path from an ingress port's head slot to the admission unit's headroom count. The layout meets with +388.6 ps at WC.
- Traffic manager: the gate-level runs use zero-delay cells without timing checks, and they are short, because the netlist simulates at about four cycles per second. The bound checkers and cover points do not run at gate level. They were run on the netlist synthesized before the queue manager's record count became a parameter. The netlist of the final RTL has the same cells, flops and slack, and it is the one checked for equivalence. The equivalence check takes 17 to 25 minutes of a 4,500 s budget, and once ran out of a 3,000 s budget on a loaded machine (no answer, counted as a failure).
- Traffic manager: the reference model cannot know the cycle of a free, so it checks each drop against bounds of the units held and accepts every outcome between them.
- Traffic manager: the random-delay pipeline of the testbench counts its delay from the registered flag word, so at its largest delay it can start a cell one cycle after the `PAUSE_RESPONSE` limit. The lossless runs use a pipeline that starts its last cell exactly at the limit.
- Traffic manager: the model pairs an egress cell with the first waiting cell of its queue that has the same data, so tests with cells of a few bytes give each cell a sequence number.
- Traffic manager: the DRR case of review row TM10 runs 800 cells of 9,216 bytes rather than 10,000, which would take 1.4 million cycles.
- Traffic manager: the buffer manager's proof follows one unit at a time, and the free counts are shown equal to the bitmap population in simulation only. The queue manager's lists are proven at 3 unit records (at 4 the induction was undecided after 19 minutes) and checked at full size in simulation only (`formal/README.rst`). DRR shares are measured in simulation, not proven.
- Traffic manager: two cover points of the register counters, a 32-bit and a 48-bit counter at its top, are excluded at the top level, because no run can count that far. The register unit testbench reaches both by presetting a counter.
- Package link: synthesis, timing at 400 MHz, layout, equivalence, gate-level runs, formal proofs and mutants have not been run on `kor_plink`, so it has no measured slack, area or cell count, and `make synth`, `make pnr`, `make equiv`, `make gls`, `make formal` and `make mutants` do not take it. Its units were written for 2,500 ps stages, but no path has been timed.
- Package link: the receive buffers keep their 15-bit slot records in a second register file beside each cell buffer, so the block needs 80 register-file tiles where the architecture counted 76, and its fallback to one-port banks has not been tried.
- Package link: `make coverage` measures lines and branches only. The package link has no list of cover points of its own, and the `cp_` points in its register checker are collected but not checked. Verilator 5.052 does not count an `if` arm whose body is only a `return`, so 7 such arms in the package and in the retry RX read as missed although the tests take them. The fairness runs are left out of the coverage step for its run time.
- Package link: `make -C dv plink_isolation` checks that cell 1 and control behind a lost flit are delivered before its replay, but it does not measure the delay that the replays sent ahead of them add, which the target bounds at 4 cycles a replay.
- Package link: the training epoch is 2 bits wide, so a partner that restarts four times while our receiver reads none of its sets would look unchanged. No run has shown it.
- Package link: the flit log checker of the reference model infers warm retrains and the flits lost around them from gaps in the log and from later acks, because the channel cannot see a receiver's state.
- Package link: the protocol models leave out data in the B to A direction, a third class, several slots per flit, more than one flit in flight each way, training, timer values and more than one retrain or reset per run (`doc/protocol_models.rst`).
- Package link: with random cells of 64 to 1,518 bytes one cell port alone can fill only about 96% of its beats, so the one-port utilization target is met with about one point of margin (95.99%).
- Package link: while one cell class has no credit, control is served in every slot the other cell class cannot use, as in the adapter, so it can pass its token bucket cap (0.1049 of the slots against a 10% cap in `make -C dv plink_isolation`).
