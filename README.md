# Alford-T2T

Alford-T2T is a cut-through tick-to-trade port engine. It serves one Ethernet port, parses market
data straight from the 64b/66b blocks, looks instruments up in a 4,096-entry trigger table, and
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

These work and are tested at the top level in 10GBASE-R and 25GBASE-R:

- Block lock with bit slip and loss of signal, the descrambler and the Clause 49 receive rules.
- Ethernet with up to two VLAN tags, IPv4 with options, UDP, 64 multicast groups, the IPv4 header
  checksum, the length prediction with the padded-then-tagged allowance, runt and giant, CRC-32,
  and one verdict per frame.
- The feed walk with eight message templates, sequence tracking with serial-number arithmetic, and
  a 4-way 4,096-entry trigger table with one-shot arms and hitless host commands, including a
  write that keeps the arm.
- An eight-order queue with the speculation rule, the commit point that kills any order whose
  frame has not passed, 16 patched templates with incremental IPv4 and UDP checksums, and host TX
  with its cap, abort and enable rules.
- RX copy of every frame with its verdict, AXI4-Lite registers, 44 counters and latency capture.

40GBASE-R is specified but not built. The known-issues list has everything that is missing.

## Results

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Latency, completing block to start block, TX idle | 16 cycles or fewer | 7 to 9 cycles at 10G, 7 at 25G (96 orders each, every request phase) | `test-top-latency-10g`, `test-top-latency-25g` |
| Pre-FCS start at 10G, trigger 64 bytes or more before the FCS | always | 34 positions with each of the 60- and 256-byte templates, none late, smallest lead 3 cycles | `test-top-prefcs-10g` |
| Back-to-back 64-byte frames at minimum gap | no message missed | 600 frames in each mode, every frame passed and every message looked up | `test-top-b2b-10g`, `test-top-b2b-25g` |
| Noise at 1e-4 per block | no bad order escapes, no good order killed | 12,000 frames in each mode (41 and 57 hit): 18 and 12 orders killed, all on bad frames, none on good ones | `test-top-noise-10g`, `test-top-noise-25g` |
| Clock at the ASAP7 slow corner | 2,500 ps | missed by 114 ps (ideal clock), layout estimate +2 ps; see the known issues | `make synth` |
| Line and branch coverage | 90% each | 97.5% of lines and 94.5% of branches of the RTL | `make coverage` |

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, reset, register map, host and hardware interactions |
| `doc/design.rst` | Units, pipeline, frame checks, feed format, trigger and commit rules |
| `doc/design_review.rst` | Review findings with their fixes and covering tests |
| `doc/test_plan.rst` | The tests of each target and the cases planned for 40GBASE-R |
| `doc/known_issues.rst` | Features not built, missed targets and known weaknesses |
| `sw/af_t2t_regs.h` | Register header for software, used by the testbench and the model |
| `tools/README.rst` | The tools that run each step and their versions |

## Running

```
make ci
```

runs what CI runs: `make lint` (Verilator and slang), `make elab` (synthesis reads the whole
design and refuses latches, combinational loops, undriven and multiply driven nets), `make test`
(every self-checking unit and top-level test), `make coverage` (the same tests under Verilator),
`make formal` (the kill invariant proofs) and `make mutants` (thirty one-line faults). `make synth`
synthesizes the whole design and is not part of CI. The tool commands are in `tools/`.
