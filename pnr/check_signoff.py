#!/usr/bin/env python3
"""Check the sign-off and DRC reports of one routed unit."""

import re
import sys
from pathlib import Path

SECTIONS = ["design", "routing", "timing", "end"]
CORNERS = ["WC", "BC"]
CHECKS = ["setup", "hold", "recovery", "removal"]


def fail(message):
    print(f"FAIL sign-off: {message}")
    sys.exit(1)


def read_signoff(path, clocks):
    if not path.is_file():
        fail(f"no report {path}")
    figures = {}
    slacks = {}
    seen = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) == 2 and words[0] == "section":
            seen.append(words[1])
        elif len(words) == 2 and words[0] in ("cells", "macros", "unrouted") and words[1].isdigit():
            figures[words[0]] = int(words[1])
        elif len(words) == 2 and words[0] == "area" and re.fullmatch(r"\d+\.\d", words[1]):
            figures["area"] = float(words[1])
        elif len(words) == 2 and words[0] == "routed" and words[1] in ("yes", "no"):
            figures["routed"] = words[1]
        elif (len(words) == 5 and words[0] == "slack" and words[1] in CORNERS
              and words[3] in CHECKS and re.fullmatch(r"-?\d+\.\d|none", words[4])):
            slacks[(words[1], words[2], words[3])] = words[4]
        else:
            fail(f"{path.name}:{number}: cannot parse '{line}'")
    if seen != SECTIONS:
        fail(f"{path.name}: sections {seen}, expected {SECTIONS}")
    for key in ("cells", "macros", "area", "unrouted", "routed"):
        if key not in figures:
            fail(f"{path.name}: no {key} line")
    for corner in CORNERS:
        for clock in clocks:
            for check in CHECKS:
                value = slacks.get((corner, clock, check))
                if value is None or value == "none":
                    fail(f"{path.name}: no {check} slack for {clock} at {corner}")
    extra = {clock for (_, clock, _) in slacks} - set(clocks)
    if extra:
        fail(f"{path.name}: clocks {sorted(extra)} not expected")
    return figures, {key: float(value) for key, value in slacks.items()}


def count_drc(path):
    if not path.is_file():
        fail(f"no report {path}")
    violations = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if text.startswith("violation type:"):
            violations += 1
        elif not (text == "" or text.startswith("srcs:") or text.startswith("bbox")
                  or text.startswith("comment:")):
            fail(f"{path.name}:{number}: cannot parse '{line}'")
    return violations


def main():
    if len(sys.argv) < 3:
        fail("usage: check_signoff.py REPORTS_DIR CLOCK...")
    reports = Path(sys.argv[1])
    clocks = sys.argv[2:]
    figures, slacks = read_signoff(reports / "6_signoff.rpt", clocks)
    violations = count_drc(reports / "5_route_drc.rpt")

    faults = []
    if figures["unrouted"] or figures["routed"] != "yes":
        faults.append(f"{figures['unrouted']} unrouted nets")
    if violations:
        faults.append(f"{violations} DRC violations")
    for (corner, clock, check), slack in sorted(slacks.items()):
        if slack < 0:
            faults.append(f"{check} slack {slack} ps on {clock} at {corner}")

    row = [f"cells={figures['cells']}", f"macros={figures['macros']}", f"area={figures['area']}",
           f"drc={violations}", f"unrouted={figures['unrouted']}"]
    for corner in CORNERS:
        for clock in clocks:
            for check in CHECKS:
                row.append(f"{corner}.{clock}.{check}={slacks[(corner, clock, check)]}")
    print(" ".join(row))
    if faults:
        fail(", ".join(faults))


if __name__ == "__main__":
    main()
