# Korea-D2D die-to-die link adapter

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

The specification is [doc/interface.rst](doc/interface.rst). The design review record is [doc/design_review.rst](doc/design_review.rst), and the protocol models are described in [doc/protocol_models.rst](doc/protocol_models.rst).

## Features

- 18 lanes per direction (16 in use, 2 spares), each a 40-bit word per cycle at 400 MHz, carrying 320-byte flits with a CRC-32 (as zlib computes it) and a CRC-8 check byte per lane, so every error is charged to the lane that made it.
- Training with alignment marker and set index, deskew of up to 8 words per lane, lane IDs, reversal detection, and lanes that fail training left out of the map.
- BER-driven spare repair while traffic runs: tumbling error windows per lane, charged only by flits with exactly one failing lane not already replaced, and a map switch at an agreed flit with the map acknowledgement in its own header field.
- Half-width fallback on 8 lanes after a management acknowledgement, with the healthy direction running on, because acks and credits travel in a link record that is repeated on two lane groups with its own CRC-16.
- Go-back-N replay from a 32-flit replay buffer in SRAM macros, with NAK epochs, re-request and ack timers, and a rewind at every switch flit.
- Warm retrain by command, by consecutive rejected flits, by a flit counter mismatch, or on training sets seen in flit mode. A protocol error and a die reset restart the link cold, with the flush rules of the specification (no headless or joined cell, cut cells marked with tuser, credits restarted at free space).
- Three classes on one link: two 512-bit cell ports packed as byte streams, so cells of any length of 64 bytes or more fill every slot, and a 64-bit control port with strict priority under a token bucket. The cell classes share the rest by deficit round robin with programmable weights. Each class has its own credit pool, so a stalled class never blocks the others.
- APB3 registers with per-lane and per-class counters, interrupts and the management acknowledgement, and a C header in `sw/`.
- Build options: `SPARE_EN = 0` (16 lanes, reversal only) and `CTRL_EN = 0` (no control class).

## Using it

The RTL is in `rtl/`. `rtl/kor_d2d_adapter.f` lists the design sources of every build, and `rtl/kor_checkers.f` the bound assertion checkers for simulation. Build options are the top-level parameters `SPARE_EN` and `CTRL_EN` (see the specification). Software sees the block through `sw/kor_d2d_regs.h`.

| Command | What it does |
|---|---|
| `make lint test elab formal mutants coverage` | The test command that CI runs |
| `make test` | Model self-test and every top-level test run (`make -C dv RUN` runs one) |
| `make lint` | Verilator `-Wall` and slang on the default, `SPARE_EN=0` and `CTRL_EN=0` builds |
| `make elab` | Synthesis lint of every build: no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of ordering, ownership and credit bounds |
| `make mutants` | The table of 30 one-line RTL faults in `dv/mutants`, each run against its test |
| `make coverage` | Every top-level test under Verilator with line and branch coverage of the RTL, at least 90% of each |
| `make model` | The Murphi protocol models (outside CI) |
| `make synth` | Synthesis of the default build for ASAP7 at 400 MHz, slow corner |

`bash .ci/run` installs the Python packages and runs `make lint test elab formal mutants coverage`. The tools and their versions are listed in [tools/README.rst](tools/README.rst).

## Measured results

All figures come from two adapters joined by a 16-cycle channel model (seed 1), except synthesis. Each names the make target that measured it. `make -C dv RUN` runs one test run and prints the figure in `build/dv/RUN/sim.log`.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Payload utilization, zero BER, 65-byte cells | at least 95% of 204.8 Gb/s | 100.0% | `make -C dv util65` |
| Payload utilization, cells of 64 to 1,518 bytes | at least 95% | 100.0% | `make -C dv utilrand` |
| NOPs in steady state at a round trip of exactly 128 cycles | none | 0 in 256 flits | `make -C dv roundtrip` |
| Cell slot shares over 10,210 flits, both cell ports saturated, control at its cap | within 2% of the weight share | 1:1 gives 0.5000 / 0.5000, 3:1 gives 0.7500 / 0.2500, 1:4 gives 0.2000 / 0.8000, 7:2 gives 0.7778 / 0.2222 | `make -C dv fair11 fair31 fair14 fair72` |
| Control latency, messages of 1 to 8 beats, saturated cells, worst over the run | at most 48 cycles | 35 cycles | `make -C dv latency ctrllength` |
| Threshold crossing to traffic on the spare, marginal lane, both cell ports saturated | at most 4,000 cycles | 272 cycles, no byte lost, duplicated or reordered | `make -C dv repairtime` |
| Dead lane to traffic on the spare, default RETRAIN_LIMIT | at most 4,000 cycles, no retrain | 272 cycles, no retrain | `make -C dv repair` |
| Reset to link up | | 208 cycles | `make -C dv bringup` |
| Synthesis, ASAP7 slow corner, 2,500 ps | no negative slack | worst setup slack +149 ps (ideal clock, no placement), 251,538 cells, 51,140 flops, 44,741 um2 with the macros | `make synth` |
| Formal proofs (SymbiYosys, unbounded) | | 22 of 22 tasks pass | `make formal` |
| RTL mutants | every row killed or waived | 30 of 30 killed | `make mutants` |
| Protocol models (Murphi) | | 7 runs, no error or deadlock | `make model` |
| Top-level tests | | 74 tests in 47 runs pass | `make test` |
| Line and branch coverage of the RTL, all 74 tests under Verilator | at least 90% each | 97.8% of lines, 97.2% of branches | `make coverage` |

Synthesis maps the replay buffer to 8 `fakeram7_128x64` macros, each cell RX buffer to 8 `fakeregfile_128x64` and the control RX buffer to 12 `fakeregfile_32x46`. Its slack comes from the path report of the synthesis tool, which assumes an ideal clock and wires from fan-out alone, and hold is not timed there.

## Synthesis by unit

The table divides the synthesized default build (ASAP7 slow corner, 2,500 ps) among the submodule instances of `kor_d2d_adapter`, as measured by `make synth-units`. That run keeps every module in the netlist but lets synthesis optimise across the module borders, so its totals and slack are exactly those of `make synth`. Logic that synthesis shares between units is counted at the top level, and the area includes the macros.

| Unit | Instance | Cells | Flops | Macros | Area (um2) |
|---|---|---:|---:|---:|---:|
| Class arbiter with cell and control packers | `u_class_arb` | 39,499 | 8,338 | | 5,716 |
| Retry TX with the replay buffer | `u_retry_tx` | 15,206 | 6,360 | 8 | 5,612 |
| Flit packer | `u_flit_pack` | 13,417 | 2,624 | | 2,261 |
| TX remap | `u_remap_tx` | 20,233 | 2,076 | | 3,021 |
| Deskew | `u_deskew` | 22,325 | 7,560 | | 3,702 |
| Lane monitor | `u_lane_monitor` | 5,450 | 547 | | 776 |
| RX remap | `u_remap_rx` | 10,850 | 2,004 | | 1,695 |
| Flit unpacker | `u_flit_unpack` | 24,109 | 4,206 | | 3,703 |
| Retry RX | `u_retry_rx` | 2,080 | 573 | | 358 |
| RX class buffers | `u_rx_class_buf` | 58,508 | 13,060 | 28 | 13,786 |
| Link controller with sideband and training | `u_link_ctrl` | 12,017 | 2,399 | | 1,677 |
| Registers | `u_apb_regs` | 5,869 | 1,409 | | 805 |
| Top level (logic shared between units) | | 21,667 | | | 1,622 |
| Total | | 251,230 | 51,156 | 36 | 44,733 |

The three largest flop holders are these:

- The RX class buffers keep only slot data in their register-file macros. Each cell class holds its 128 slot descriptors in flops, and its egress has a three-slot skid, a 128-byte realignment ring and a two-beat output queue, about 5,500 flops per cell class.
- The class arbiter registers each 512-bit cell port beat and builds a partial 64-byte slot, with a two-entry queue of beats and another of finished slots behind it, about 3,200 flops per cell port. The control packer adds 1,720 flops for the same stages.
- The deskew unit keeps a history line of nine 40-bit words with their lock bits on each of the 18 RX lanes (6,642 flops), from which the training-set finder reads four words and the aligned word is picked at the lane's delay.

## Known issues

- Place and route (`make pnr`), equivalence of the netlist against the RTL and gate-level simulation from unknown state are not built yet, so hold timing and timing after placement are unchecked.
- The cover points of the test plan are not collected as functional coverage. Line and branch coverage is measured (see the results).
- Some formal properties have no concurrent SVA twin in the bound checkers yet, so they are checked only by the prover. `formal/README.rst` lists them.
- When every MAP_REQ of a same-width repair is lost until after its switch flit, the link recovers through a warm retrain after RETRAIN_LIMIT rejected flits instead of a late switch (about 430 cycles in `make -C dv models`). Dead lanes in both directions at once recover the same way, one retrain per side.
- At extreme weights with long random cells (255:1 with 64 to 1,518 bytes and no control), the heavier class gets 0.962 of the slots against a share of 0.996, because its packer takes one ingress beat per cycle and cannot fill every slot. The fairness target holds at the weights tested above.
- The protocol models leave out data in the B to A direction, the control class, DRR and the token bucket, slot packing, and combinations of events within one run (`doc/protocol_models.rst`).
- Half-width traffic has no rate target in the requirements. The test expects at least 95% of 102.4 Gb/s and measures 100%.

