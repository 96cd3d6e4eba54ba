Known issues
============

Each line is a feature not yet built, a missed target, a failing check or a known weakness, with
its reason. None of them lets an order on a failed frame leave with a good FCS.

Not built
---------

* 40GBASE-R is specified but not built: there is no marker lock, deskew, lane distribution or BIP,
  and in that mode the block sends only idles. The 10G and 25G path came first.
* The layout (``make pnr``), the equivalence check of routed netlists and the gate-level
  simulation have not been run, because they belong to a release and the clock is not met yet.

Missed targets and failing checks
---------------------------------

* Timing: ``make synth`` on this revision misses the 2,500 ps clock at the slow corner by 114 ps
  (ideal clock), in the RX copy's write queue (``align_valid`` to ``wq``), while synthesis's own
  layout estimate meets it with 2 ps to spare. The best figure, on the revision before, was a pass
  with 23 ps to spare. The parser and the RX copy have each had two passes on their paths, every
  unit meets the clock between its own registers, and the whole-design figure moves by over 100 ps
  between runs after small unrelated changes, so the margin is thin and layout must decide. Layout
  has not been run.
* Mutants (``make mutants``): of the 30 rows, 26 are killed and two are waived with their reasons.
  Row 4 (a lane block marked valid right after reset) and row 18 (a narrower cast of a constant
  that still fits) survive. Both look equivalent at the ports, but neither has a finished
  equivalence proof and neither has a test that catches it.
* The test plan's cover points are not written yet, so ``make coverage`` reports line and branch
  coverage only.

Weaknesses
----------

* With two lanes or two slots (40GBASE-R), two events of one kind in the same cycle count once
  (two lanes timing out together, two invalid blocks in one beat).
* The beat format cannot mark a failed old frame and a new frame in the same beat, which 40GBASE-R
  can produce when a start in slot 0 closes a frame and data follows in slot 1. The format must
  change before 40GBASE-R.
* The reference model checks some counters as ranges where the specification leaves the order of
  events free (for example ``KILL`` against ``CANCEL`` for an order on a failed frame), and it does
  not predict exact start cycles. The testbench checks start timing against the start rule and
  the latency target instead.
* The model learns of a loss of signal only when ``rx_valid`` returns or every 64 cycles.
* A fire that arrives while the previous frame's idle gap is still in the TX stream misses the fast
  path and starts from the queue, with its start block at least four cycles later. The latency
  target still holds.
