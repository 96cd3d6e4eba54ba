# Alford-T2T

Alford-T2T is a cut-through tick-to-trade port engine. It serves one Ethernet port in 10GBASE-R,
25GBASE-R or four-lane 40GBASE-R, chosen at run time, parses market data straight from the 64b/66b
blocks, two blocks per cycle, looks instruments up in a 4,096-entry trigger table, and
starts a patched order from one of 16 templates before the trigger frame's FCS has arrived. An
order whose trigger frame fails any check is killed at one commit point, so no action on a bad
frame reaches the exchange. It runs on one 400 MHz clock and targets ASAP7.

```
 rx_block[0..3] --> lane lock --> (40G: marker lock, deskew) --> descramble, decode
                                                                      |
            +------------------------------+--------------------------+
            v                              v                          v
      frame parser ----------------> FCS check --> verdict      RX copy --> m_axis_rx
            |  (message walk)                        | state, broadcast
            v                                        v
      feed framer --> trigger table --> fire --> order queue
                      (4 x 1,024 SRAM)     |         |
                                           |         v
 s_axis_tx --> host TX buffer ------> TX framer (template RAM, patch, checksums, CRC)
                                           |         |
                                           v         v
                                      output stage <-- commit point --> tx_block[0..3]

 AXI4-Lite <--> registers, counters, latency capture, table and template staging
```

## Features

These work and are tested at the top level in 10GBASE-R, 25GBASE-R and 40GBASE-R:

- Block lock with bit slip and loss of signal, the descrambler and the Clause 49 receive rules,
  two blocks per cycle with up to two frame boundaries in one beat.
- In 40GBASE-R: alignment-marker lock with programmable markers, interval and BIP position, the
  BIP check per PCS lane, deskew of up to 32 blocks per lane in 48-block FIFOs with lane reorder
  and realignment after any lock loss, and on transmit lane distribution of an aggregate scrambled
  stream with markers and BIP3/BIP7.
- Ethernet with up to two VLAN tags, IPv4 with options, UDP, 64 multicast groups, the IPv4 header
  checksum, the length prediction with the padded-then-tagged allowance, runt and giant, CRC-32,
  and one verdict per frame.
- The feed walk, two length prefixes per beat, with eight message templates, sequence tracking with
  serial-number arithmetic, and a 4-way 4,096-entry trigger table with one-shot arms and hitless
  host commands, including a write that keeps the arm.
- An eight-order queue with the speculation rule, the commit point that kills any order whose
  frame has not passed, taking two blocks per cycle, 16 patched templates with incremental IPv4 and
  UDP checksums, and host TX with its cap, abort and enable rules.
- RX copy of every frame with its verdict, AXI4-Lite registers, 44 counters that count every event
  of a cycle, and latency capture.

## Interfaces

| Interface | Ports | Description |
|---|---|---|
| Clock and reset | `clk`, `rst_n` | One 400 MHz clock. `rst_n` is asynchronous and active low, released through a two-flop synchronizer. |
| Receive lanes | `rx_block[3:0][65:0]`, `rx_valid[3:0]`, `rx_slip[3:0]` | One 66-bit block per lane from the gearbox, and a bit-slip request back. |
| Transmit lanes | `tx_ready[3:0]`, `tx_block[3:0][65:0]`, `tx_valid[3:0]` | Each request is answered with one block exactly one cycle later. |
| Registers | `s_axil_*` | AXI4-Lite slave, 32-bit data, 16-bit byte address. |
| RX copy | `m_axis_rx_*` | AXI4-Stream master, 128 bits, every received frame with `tuser[0]` set on a failed frame. |
| Host TX | `s_axis_tx_*` | AXI4-Stream slave, 128 bits, frames without FCS, `tuser[0]` aborts. |

The mode is chosen in `CTRL.MODE` while the datapath is disabled. 10GBASE-R and 25GBASE-R use lane
0 only, and 40GBASE-R uses all four lanes with up to 32 blocks of skew between them. Every port
and register is specified in `doc/interface.rst`.

## Resources

From `make pnr` on ASAP7 at 2,500 ps:

| Item | Count |
|---|---|
| Standard cells (no fill or tap cells) | 263,992 |
| Registers | 45,564 |
| RAM macros | 17: eight `fakeram7_256x256` (trigger table), one `fakeram_256x128` (templates), eight `fakeregfile_128x64` (RX copy and host TX buffers) |
| Standard cell area after synthesis (`make synth`) | 59,479 um2 |
| Core | 133,767 um2, 46.7% filled by cells and macros |

## Results

Every figure below was measured on the present tree with the make target named beside it. The tests
ran in `bash .ci/run` on a clean clone.

| Target | Requirement | 10GBASE-R | 25GBASE-R | 40GBASE-R | Make target |
|---|---|---|---|---|---|
| Latency, completing block to start block, TX idle, orders that start at once | 16 cycles or fewer | 7 to 9 cycles (96 orders, every request phase) | 7 cycles (96 orders); 7 to 8 by design, see below | 8 to 13 cycles (960 orders in two lane setups, every request phase, each PCS lane, 86 right after a TX marker round in the first); 8 to 14 cycles over eight seeds of `make latency-sweep-40g` (7,680 orders) | `test-top-latency-10g`, `-25g`, `test-top-latency-fast-40g` |
| Latency of orders from a 60-byte template, which the 40G margin holds at their fire unless the frame has passed | none (held to the pre-FCS target) | | | 8 to 13 cycles (480 orders in two lane setups); 8 to 16 cycles over eight seeds of `make latency-sweep-40g` (3,840 orders) | `test-top-latency-40g` |
| Latency registers against the ports | exact | every order of the latency tests | every order | every order, triggers completing in either slot of a beat | `test-top-latency-*` |
| Pre-FCS start, trigger 64 bytes or more before the FCS | always, at 10G | 68 positions with the 60- and 256-byte templates, none late, smallest lead 3 cycles | | | `test-top-prefcs-10g` |
| Back-to-back 64-byte frames at minimum gap | no message missed | 600 frames, all passed and looked up | 600 frames | 600 frames, with markers and skew | `test-top-b2b-10g`, `-25g`, `-40g` |
| Noise at 1e-4 per block | no bad order escapes, no good order killed | 18,000 frames (6,000 long), 211 hit; orders started before their verdict: 98 killed, 9,595 passed; 71 cancelled; none killed on a good frame | 19,000 frames (7,000 long), 223 hit; 90 killed, 7,644 passed; 81 cancelled; none killed on a good frame | 22,000 frames on four lanes (10,000 long), 256 hit, 9 markers hit; 79 killed, 6,976 passed; 108 cancelled; none killed on a good frame | `test-top-noise-10g`, `-25g`, `-40g` |

At 25GBASE-R about one cycle in 43 has no TX request, and a start block due in that cycle leaves
one cycle later, so the design gives 7 to 8 cycles. `test-top-latency-25g` requests at that rate,
with a new request phase for each order, and none of its 96 starts fell on a missing request.

| Check | Requirement | Measured | Make target |
|---|---|---|---|
| Clock at the ASAP7 slow corner before layout | 2,500 ps | met by 77.2 ps with an ideal clock, every endpoint; layout estimate +47.3 ps | `make synth` |
| Each unit alone | 2,500 ps | every unit meets it between its own registers (smallest internal slack +88.1 ps, the UDP walk); the parser, the trigger table and the output stage miss by 15.7 to 35.0 ps only from inputs that the unit runs take 750 ps late | `make synth-units` |
| Layout at WC and BC | setup met at 2,500 ps at WC, hold met at BC, no DRC errors, every net routed | setup +298.6 ps at WC after routing (+57.3 ps after the clock tree), hold +14.9 ps at BC, setup and hold also met at the other corner, 0 DRC and 0 antenna faults, every net routed, 7 slew faults and no capacitance or fan-out faults, 528 s in the flow on six cores; the target fails on any negative slack, DRC or antenna fault or unrouted net | `make pnr` |
| Equivalence of the netlists with the RTL | a proof | proved for the synthesized netlist (217 s) and the routed netlist (441 s), 3,904 points each: the 461 output bits and the pins of the 17 macros | `make equiv-synth`, `make equiv` |
| Gate-level simulation from X | the smoke tests pass, and control outputs are known after reset | 4 of 4 pass on the routed netlist and 4 of 4 on the synthesized netlist (10G, 25G and 40G smoke, 40G kill smoke), 9 to 16 s each, with every control output and response known in reset from the cycle after its first clock edge and in every cycle after reset, and data known whenever its valid is high | `make gls`, `make gls-synth` |
| Line and branch coverage | 90% each, and the test plan's cover points | 98.5% of lines and 97.0% of branches of the RTL, all 54 cover points reached | `make coverage` |
| Kill and deskew invariants | proved at small sizes | the kill proofs at full size, and the deskew's no-loss, order, read-out and alignment-hold properties proved by induction at FIFO depths 2 and 3 | `make formal` |
| Mutants | every one caught, at most two waived | 43 rows: 41 killed, 2 waived with their reasons | `make mutants` |
| Tests | all pass | 114 of 114 pass (model, unit and top-level tests), none expected to fail | `make test` |

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, reset, register map, host and hardware interactions |
| `doc/design.rst` | Units, pipeline, frame checks, feed format, trigger and commit rules |
| `doc/design_review.rst` | Review findings with their fixes, covering tests and results |
| `doc/test_plan.rst` | The tests of each target, the 40GBASE-R cases and the cover points |
| `doc/known_issues.rst` | Known weaknesses, and what the read of the code left on purpose |
| `sw/af_t2t_regs.h` | Register header for software, used by the testbench and the model |
| `syn/README.rst`, `syn/equiv.rst`, `pnr/README.rst`, `dv/gls/README.rst` | Synthesis, the equivalence check, layout and gate-level runs |
| `tools/README.rst` | The tools that run each step and their versions |

## Running

```
make ci
```

runs what CI runs: `make lint` (Verilator and slang), `make format-check` (Verible), `make elab`
(synthesis reads the whole design and refuses latches, combinational loops, undriven and multiply
driven nets), `make test` (every self-checking unit and top-level test), `make coverage` (the same
tests under Verilator, with the cover points), `make formal` (the kill and deskew invariants) and
`make mutants` (one-line faults, each against the one test that catches it).

The release checks take longer than CI allows on its machine and are not part of CI. `make synth`
and `make synth-units` synthesize the whole design and each unit. `make pnr` lays out the whole
design from the netlist of `make synth` to GDS. `make equiv-synth` and `make equiv` prove the
synthesized and routed netlists equal to the RTL, and `make gls` and `make gls-synth` run the smoke
tests on the routed and synthesized netlists from X. `make latency-sweep-40g` runs both 40GBASE-R
latency tests over eight seeds. The documents under `syn/`, `pnr/` and `dv/gls/` describe these
steps, and `tools/` holds the tool commands.

## Known issues

The block meets every target of the requirements in the results above. The known issues
document lists its weaknesses, with a reason for each. The main ones are:

- A 40GBASE-R start block can take 14 cycles after its completing block when a TX marker round
  follows, one more than the architecture budgeted (the requirement of 16 holds).
- Below the `AM_INTERVAL` bound for the lane skew, the deskew can align the lanes a marker round
  apart without noticing. The frames then fail their FCS and their orders are killed.
- Software cannot see when the transmit side has taken a new `MODE`, so it keeps the datapath
  disabled for a while after the write.
- The RX copy counts at most 64 waiting frames, not those already in its four-line output queue,
  so a burst of short frames can be dropped while the buffer still has room.
- Timing before layout moves by 100 ps or more with unrelated changes of structure, and the port
  budgets are placeholders until the gearbox and host sides give theirs.
- The deskew proofs run at FIFO depths of 2 and 3, not at the real 48 blocks.
- The reference model checks a number of counters as ranges where the interface document gives
  one count, so a fault that moved only those counts would pass the top-level tests.

## Release 1.0

Release 1.0 is the first release of the block, and `VERSION` reads 0x0001_0000 (major 1, minor
0). It contains every unit of the requirements in all three modes, the register header, the
reference model and testbenches, the formal proofs, the mutant table, and the scripts for
synthesis, layout, the equivalence check and the gate-level runs.

The present tree carries repairs made after release 1.0 (see the commit history), and `VERSION`
still reads 0x0001_0000.

It does not contain the later work (an inline pre-trade risk gate, an order-entry TCP engine with
speculative transmit, and a market-data feed handler with A/B line arbitration), port timing
budgets from the gearbox and host sides, or the contents of the RAM macros in the GDS, which the
platform does not provide. Netlists, layouts and logs are build outputs and are not part of the
release.
