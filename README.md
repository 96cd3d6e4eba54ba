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

## Results

Each figure comes from the make target named beside it.

| Target | Requirement | 10GBASE-R | 25GBASE-R | 40GBASE-R | Make target |
|---|---|---|---|---|---|
| Latency, completing block to start block, TX idle, orders that start at once | 16 cycles or fewer | 7 to 9 cycles (96 orders, every request phase) | 7 cycles (96 orders) | 8 to 13 cycles (960 orders in two lane setups, every request phase, each PCS lane, 245 past a TX marker round in the first); 8 to 14 over eight seeds of `make latency-sweep-40g` | `test-top-latency-10g`, `-25g`, `test-top-latency-fast-40g` |
| Latency of orders from a 60-byte template, which the 40G margin holds at their fire unless the frame has passed | none (held to the pre-FCS target) | | | 8 to 13 cycles (480 orders in two lane setups); 8 to 16 over eight seeds of `make latency-sweep-40g` | `test-top-latency-40g` |
| Latency registers against the ports | exact | every order of the latency tests | every order | every order, triggers completing in either slot of a beat | `test-top-latency-*` |
| Pre-FCS start, trigger 64 bytes or more before the FCS | always, at 10G | 68 positions with the 60- and 256-byte templates, none late, smallest lead 3 cycles | | | `test-top-prefcs-10g` |
| Back-to-back 64-byte frames at minimum gap | no message missed | 600 frames, all passed and looked up | 600 frames | 600 frames, with markers and skew | `test-top-b2b-10g`, `-25g`, `-40g` |
| Noise at 1e-4 per block | no bad order escapes, no good order killed | 18,000 frames (6,000 long), 211 hit; orders started before their verdict: 98 killed, 9,595 passed; 71 cancelled; none killed on a good frame | 19,000 frames (7,000 long), 223 hit; 90 killed, 7,644 passed; 81 cancelled | 22,000 frames on four lanes (10,000 long), 256 hit, 9 markers hit; 79 killed, 6,976 passed; 108 cancelled | `test-top-noise-10g`, `-25g`, `-40g` |

| Check | Requirement | Measured | Make target |
|---|---|---|---|
| Clock at the ASAP7 slow corner before layout | 2,500 ps | missed by 79.9 ps (ideal clock) on 17 endpoints, 16 from the input `tx_ready[0]`; layout estimate +0.9 ps; see the known issues | `make synth` |
| Each unit alone | 2,500 ps | every unit meets it between its own registers (smallest internal slack +227.6 ps, the TX framer); the parser, the trigger table and the output stage miss by 5.1 to 20.1 ps only from inputs taken 750 ps late | `make synth-units` |
| Layout at WC and BC | setup met at 2,500 ps at WC, hold met at BC, no DRC errors, every net routed | setup +280.5 ps at WC after routing (+114.6 ps after the clock tree), hold +11.5 ps at BC, 0 DRC and 0 antenna faults, every net routed; 263,338 cells, 45,541 registers, 17 macros, 46.7% of a 133,767 um2 core; 80 slew faults at WC (see the known issues) | `make pnr` |
| Equivalence of the netlists with the RTL | a proof | exit 0 for the synthesized and the routed netlist, all 461 outputs and the pins of the 17 macros compared | `make eqcheck-synth`, `make eqcheck` |
| Gate-level simulation of the routed netlist from X | the smoke tests pass | 4 of 4 pass from X (10G, 25G and 40G smoke, 40G kill smoke), 5 to 7 s each | `make gls` |
| Line and branch coverage | 90% each, and the test plan's cover points | 98.5% of lines and 97.1% of branches of the RTL, all 54 cover points reached | `make coverage` |
| Kill and deskew invariants | proved at small sizes | the kill proofs at full size, and the deskew's no-loss, order, read-out and alignment-hold properties proved by induction at FIFO depths 2 and 3 | `make formal` |
| Mutants | every one caught, at most two waived | 43 rows: 41 killed, 2 waived with their reasons | `make mutants` |

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, reset, register map, host and hardware interactions |
| `doc/design.rst` | Units, pipeline, frame checks, feed format, trigger and commit rules |
| `doc/design_review.rst` | Review findings with their fixes and covering tests |
| `doc/test_plan.rst` | The tests of each target, the 40GBASE-R cases and the cover points |
| `doc/known_issues.rst` | Features not built, missed targets and known weaknesses |
| `sw/af_t2t_regs.h` | Register header for software, used by the testbench and the model |
| `tools/README.rst` | The tools that run each step and their versions |

## Running

```
make ci
```

runs what CI runs: `make lint` (Verilator and slang), `make elab` (synthesis reads the whole
design and refuses latches, combinational loops, undriven and multiply driven nets), `make test`
(every self-checking unit and top-level test), `make coverage` (the same tests under Verilator,
with the cover points), `make formal` (the kill and deskew invariants) and `make mutants`
(one-line faults, each against the one test that catches it). `make synth` and `make synth-units`
synthesize the whole design and each unit. `make pnr` lays out the whole design from the netlist
of `make synth` to GDS (see `pnr/README.rst`), `make eqcheck-synth` and `make eqcheck` prove the
synthesized and routed netlists equal to the RTL, and `make gls` runs the smoke tests on the
routed netlist (see `syn/eqcheck.rst` and `dv/gls/README.rst`). These take longer than CI allows
on its machine and are not part of CI. `make latency-sweep-40g` runs both 40GBASE-R latency tests
over eight seeds. The tool commands are in `tools/`.
