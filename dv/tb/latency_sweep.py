#!/usr/bin/env python3
"""Summary of a 40G latency sweep: one line per run and the merged histograms."""

import re
import sys
from collections import Counter

RANGE = re.compile(r"^tb: latency 40G .*over (\d+) orders: min (\d+), max (\d+) cycles")
HISTOGRAM = re.compile(r"^tb: latency histogram \(cycles:orders\)((?: \d+:\d+)*),")
REGISTERS = re.compile(r"^tb: latency registers checked after each of (\d+) orders, (\d+) mismatches")


def read_run(path):
    """Orders, range, histogram, register mismatches and pass of one log, or None if unreadable."""
    try:
        with open(path, encoding="utf-8", errors="replace") as log:
            lines = log.read().splitlines()
    except OSError:
        return None
    run = {"passed": "tb: PASS" in lines, "histogram": Counter()}
    for line in lines:
        match = RANGE.match(line)
        if match:
            run["orders"], run["min"], run["max"] = (int(value) for value in match.groups())
        match = HISTOGRAM.match(line)
        if match:
            for pair in match.group(1).split():
                cycles, orders = pair.split(":")
                run["histogram"][int(cycles)] += int(orders)
        match = REGISTERS.match(line)
        if match:
            run["mismatches"] = int(match.group(2))
    for key in ("orders", "min", "max", "mismatches"):
        if key not in run:
            return None
    if sum(run["histogram"].values()) != run["orders"]:
        return None
    return run


def histogram_text(histogram):
    return " ".join(f"{cycles}:{histogram[cycles]}" for cycles in sorted(histogram))


def main():
    if len(sys.argv) < 3:
        print("usage: latency_sweep.py SWEEP_DIR RUN...")
        return 1
    folder, runs = sys.argv[1], sys.argv[2:]
    failed = 0
    merged = {}
    for name in runs:
        test = name.rsplit("-", 2)[0]
        run = read_run(f"{folder}/{name}/sim.log")
        if run is None:
            print(f"{name}: FAIL, no complete log")
            failed += 1
            continue
        status = "pass" if run["passed"] else "FAIL"
        failed += not run["passed"]
        print(f"{name}: {status}, {run['orders']} orders, {run['min']} to {run['max']} cycles, "
              f"{run['mismatches']} register mismatches")
        merged.setdefault(test, Counter()).update(run["histogram"])
    for test, histogram in merged.items():
        orders = sum(histogram.values())
        print(f"test-top-{test}-40g merged over {orders} orders (cycles:orders): {histogram_text(histogram)}")
    print(f"latency sweep: {len(runs) - failed} of {len(runs)} runs passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
