#!/usr/bin/env python3
"""Line and branch coverage of rtl/ from a merged Verilator coverage file."""
import argparse
import collections
import glob
import re
import sys


def read_points(path):
    points = collections.Counter()
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                continue
            fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if part)
            page = fields.get("page", "")
            if page.startswith("v_user"):
                page = page + "/" + fields.get("o", "")
            else:
                page = ""
            key = (fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""),
                   fields.get("t", ""), fields.get("o", ""), page)
            # A point counts once, hit when any instance hits it. This also merges the copies of
            # an include file's function in each module that includes it.
            points[key] = max(points[key], int(match.group(2)))
    return points


def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            where, _, reason = text.partition(" ")
            if not reason.strip():
                sys.exit(f"{path}:{number}: exclusion without a reason")
            parts = where.split(":")
            rules.append({"file": parts[0], "line": int(parts[1]),
                          "kind": parts[2] if len(parts) > 2 else None,
                          "reason": reason.strip(), "used": 0})
    return rules


def excluded(key, rules):
    for rule in rules:
        if rule["file"] == key[0] and rule["line"] == key[1] and rule["kind"] in (None, key[4]):
            rule["used"] += 1
            return True
    return False


def read_plan(path):
    """Cover point names in the last column of the test plan's table."""
    names = []
    in_table = False
    rules = 0
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            if re.match(r"^=+(\s+=+)+\s*$", text):
                rules += 1
                in_table = rules in (2,)
                continue
            if in_table and text.strip():
                cell = re.split(r"\s{2,}", text.strip())[-1]
                names += [name for name in re.findall(r"[a-z][a-z0-9_]+", cell) if "_" in name]
    if not names:
        sys.exit(f"{path}: no cover points found in the table")
    return names


def read_declared(path):
    with open(path, encoding="utf-8") as handle:
        return re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", handle.read(), re.M)


def is_rtl(name):
    return name.startswith("rtl/") and not name.endswith("_sva.sv")


def unit_of(name):
    return name.split("/")[1]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--missed", default=None, help="write the points never hit here")
    parser.add_argument("--testplan", required=True)
    parser.add_argument("--points", required=True)
    args = parser.parse_args()

    points = read_points(args.merged)
    rules = read_exclusions(args.exclude)
    table = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    missed = []
    covers = []
    for key, count in sorted(points.items()):
        name, line, _, kind, what, page = key
        if page.startswith("v_user"):
            covers.append((page.split("/")[-1], name, line, count))
            continue
        if not is_rtl(name) or kind not in ("line", "branch"):
            continue
        row = table[unit_of(name)]
        if excluded(key, rules):
            row["excluded"] += 1
            continue
        row[kind][1] += 1
        if count:
            row[kind][0] += 1
        else:
            missed.append(f"{name}:{line}:{what} ({kind})")

    total = {"line": [0, 0], "branch": [0, 0], "excluded": 0}
    print(f"{'unit':8} {'lines':>15} {'branches':>15} {'excluded':>9}")
    for unit in sorted(table):
        row = table[unit]
        for kind in ("line", "branch"):
            total[kind][0] += row[kind][0]
            total[kind][1] += row[kind][1]
        total["excluded"] += row["excluded"]
        print(f"{unit:8} {row['line'][0]:5}/{row['line'][1]:<5} {percent(*row['line']):5.1f}%"
              f" {row['branch'][0]:5}/{row['branch'][1]:<5} {percent(*row['branch']):5.1f}%"
              f" {row['excluded']:9}")
    line_pct = percent(*total["line"])
    branch_pct = percent(*total["branch"])
    print(f"{'all':8} {total['line'][0]:5}/{total['line'][1]:<5} {line_pct:5.1f}%"
          f" {total['branch'][0]:5}/{total['branch'][1]:<5} {branch_pct:5.1f}% {total['excluded']:9}")

    # A source with procedural code or a function but no points was in no run, so the figure would
    # leave it out.
    seen = {key[0] for key in points}
    unmeasured = []
    for name in sorted(glob.glob("rtl/**/*.v", recursive=True)):
        if name in seen:
            continue
        with open(name, encoding="utf-8") as handle:
            procedural = re.search(r"^\s*(always|function)\b", handle.read(), re.M)
        if procedural:
            unmeasured.append(name)
            print(f"FAIL {name} has procedural code or a function and no points, so no run measured it")
        else:
            print(f"note: {name} has no points (no procedural code or function)")

    for rule in rules:
        if not rule["used"]:
            print(f"warning: exclusion {rule['file']}:{rule['line']} matches no point")

    # Every point of the test plan must be declared, built into a run and hit.
    plan = read_plan(args.testplan)
    declared = read_declared(args.points)
    counts = collections.Counter()
    for name, _, _, count in covers:
        counts[name] = max(counts[name], count)
    cover_failures = []
    for name in plan:
        if name not in declared:
            cover_failures.append(f"{name} is in the test plan but not in {args.points}")
        elif name not in counts:
            cover_failures.append(f"{name} is in no run")
        elif not counts[name]:
            cover_failures.append(f"{name} was never hit")
    print("\ncover points")
    for name, source, line, count in covers:
        print(f"  {'hit ' if count else 'MISS'} {count:10} {name} ({source}:{line})")
    for text in cover_failures:
        print(f"FAIL cover point {text}")

    if args.missed:
        with open(args.missed, "w", encoding="utf-8") as handle:
            handle.write("\n".join(missed) + "\n")

    if line_pct < args.min or branch_pct < args.min:
        print(f"FAIL coverage below {args.min:.0f}% (lines {line_pct:.1f}%, branches {branch_pct:.1f}%)")
        return 1
    if unmeasured:
        print(f"FAIL {len(unmeasured)} sources with procedural code were in no run")
        return 1
    if cover_failures:
        print(f"FAIL {len(cover_failures)} of the {len(plan)} cover points of the test plan")
        return 1
    print(f"coverage passes: lines {line_pct:.1f}%, branches {branch_pct:.1f}%,"
          f" {len(plan)} cover points of the test plan hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
