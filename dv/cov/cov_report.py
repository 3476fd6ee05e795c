#!/usr/bin/env python3
"""Line, branch and functional coverage of rtl/ from a merged Verilator coverage file."""
import argparse
import collections
import glob
import os
import re
import sys

# fields every point of a counted type must carry
REQUIRED = {
    "line": ("f", "l", "n", "o", "page"),
    "branch": ("f", "l", "n", "o", "page"),
    "user": ("f", "l", "o", "page"),
    "covergroup": ("f", "l", "page", "bin", "h"),
}


class Coverage:
    def __init__(self):
        self.points = collections.Counter()
        self.groups = collections.defaultdict(dict)
        self.other = collections.Counter()
        self.errors = []
        self.lines = 0


def parse_point(text):
    """Fields and count of one point line, or None when the line is not a point."""
    match = re.match(r"C '(.*)' (\d+)$", text)
    if not match:
        return None
    fields = {}
    for part in match.group(1).split("\x01"):
        if not part:
            continue
        name, mark, value = part.partition("\x02")
        if not mark or not name or name in fields:
            return None
        fields[name] = value
    return fields, int(match.group(2))


def read_coverage(path):
    coverage = Coverage()
    try:
        handle = open(path, encoding="utf-8", errors="replace")
    except OSError as error:
        coverage.errors.append(f"{path}: cannot read ({error.strerror})")
        return coverage
    with handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            coverage.lines = number
            if number == 1:
                if not text.startswith("# SystemC::Coverage-"):
                    coverage.errors.append(f"{path}:1: no coverage file header")
                continue
            parsed = parse_point(text)
            kind = parsed[0].get("t", "") if parsed else ""
            if parsed and kind in REQUIRED and all(field in parsed[0] for field in REQUIRED[kind]):
                fields, count = parsed
                if add_point(coverage, fields, count):
                    continue
            elif parsed and kind and kind not in REQUIRED:
                coverage.other[kind] += 1
                continue
            coverage.errors.append(f"{path}:{number}: cannot parse: {text[:120]!r}")
    if coverage.lines == 0:
        coverage.errors.append(f"{path}: empty")
    return coverage


def add_point(coverage, fields, count):
    kind = fields["t"]
    if not fields["l"].isdigit():
        return False
    if kind == "covergroup":
        page = fields["page"]
        if not page.startswith("v_covergroup/"):
            return False
        group = page.split("/", 1)[1]
        point, dot, name = fields["h"].partition(".")[2].partition(".")
        if not fields["h"].startswith(group + ".") or not dot or name != fields["bin"]:
            return False
        crossed = tuple(fields["Cb"].split(",")) if "cross" in fields else ()
        if "cross" in fields and len(crossed) < 2:
            return False
        bins = coverage.groups[group]
        key = (point, name)
        bins[key] = (max(bins.get(key, (0, ()))[0], count), crossed)
        return True
    page = fields["page"]
    if page.startswith("v_user"):
        page = page + "/" + fields["o"]
    else:
        page = ""
    key = (fields["f"], int(fields["l"]), fields.get("n", ""), kind, fields["o"], page)

    # A point counts once, hit when any instance hits it. This also merges the copies of an
    # include file's function in each module that includes it.
    coverage.points[key] = max(coverage.points[key], count)
    return True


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
    """Cover point and covergroup names in the last column of the test plan's table."""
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


def is_covergroup(name):
    return name.endswith("_cg")


def read_declared(path):
    with open(path, encoding="utf-8") as handle:
        return re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", handle.read(), re.M)


def is_rtl(name):
    return name.startswith("rtl/") and not name.endswith("_sva.sv")


def unit_of(name):
    return name.split("/")[1]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def new_row():
    return {"line": [0, 0], "branch": [0, 0], "excluded": 0}


def figure(pair):
    if not pair[1]:
        return f"{'-':>5} {'':5} {'':6}"
    return f"{pair[0]:5}/{pair[1]:<5} {percent(*pair):5.1f}%"


def print_modules(modules):
    """One row per RTL source, which is one module, or an include file's functions."""
    print(f"\n{'module':22} {'unit':8} {'lines':>15} {'branches':>15} {'excluded':>9}")
    for name in sorted(modules, key=lambda source: (unit_of(source), source)):
        row = modules[name]
        module = os.path.basename(name)
        if module.endswith(".v"):
            module = module[:-2]
        print(f"{module:22} {unit_of(name):8} {figure(row['line'])} {figure(row['branch'])}"
              f" {row['excluded']:9}")


def check_crosses(group, bins):
    """A cross must hold every combination of the bins of its coverpoints."""
    failures = []
    points = collections.defaultdict(set)
    crosses = collections.defaultdict(list)
    for (point, name), (_, crossed) in bins.items():
        if crossed:
            crosses[point].append(crossed)
        else:
            points[point].add(name)
    for cross, combinations in sorted(crosses.items()):
        expected = 1
        for names in zip(*combinations):
            sizes = [len(points[point]) for point in points if points[point] == set(names)]
            expected *= sizes[0] if sizes else 0
        if len(set(combinations)) != expected or not expected:
            failures.append(f"{group} cross {cross} has {len(combinations)} bins, which are not every"
                            " combination of its coverpoints' bins")
    return failures


def bin_order(item):
    """Coverpoints ahead of crosses, and kind[2] ahead of kind[10]."""
    (point, name), (_, crossed) = item
    return (bool(crossed), point,
            [int(part) if part.isdigit() else part for part in re.split(r"(\d+)", name)])


def check_covergroups(plan, groups):
    """List every bin of the test plan's covergroups; return the failures."""
    failures = []
    wanted = [name for name in plan if is_covergroup(name)]
    if wanted:
        print("\ncovergroups")
    for group in wanted:
        bins = groups.get(group)
        if not bins:
            failures.append(f"{group} is in no run")
            continue
        empty = [key for key, (count, _) in bins.items() if not count]
        print(f"  {group}: {len(bins) - len(empty)} of {len(bins)} bins hit")
        for (point, name), (count, crossed) in sorted(bins.items(), key=bin_order):
            print(f"    {'hit ' if count else 'MISS'} {count:10} {point}.{name}{' (cross)' if crossed else ''}")
        if empty:
            failures.append(f"{group} has {len(empty)} of its {len(bins)} bins never hit")
        failures += check_crosses(group, bins)
    return failures, len(wanted)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--missed", default=None, help="write the points never hit here")
    parser.add_argument("--testplan", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--each", action="append", default=[],
                        help="sources under this path must each reach --min on their own")
    args = parser.parse_args()

    coverage = read_coverage(args.merged)
    for text in coverage.errors[:10]:
        print(f"FAIL {text}")
    if len(coverage.errors) > 10:
        print(f"FAIL and {len(coverage.errors) - 10} more lines that cannot be parsed")
    points = coverage.points
    rules = read_exclusions(args.exclude)
    table = collections.defaultdict(new_row)
    modules = collections.defaultdict(new_row)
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
            modules[name]["excluded"] += 1
            continue
        row[kind][1] += 1
        modules[name][kind][1] += 1
        if count:
            row[kind][0] += 1
            modules[name][kind][0] += 1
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
    print_modules(modules)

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

    # Sources that must reach the minimum on their own, not only within their unit
    below = []
    for name in sorted(modules):
        if not any(name.startswith(prefix) for prefix in args.each):
            continue
        for kind in ("line", "branch"):
            if modules[name][kind][1] and percent(*modules[name][kind]) < args.min:
                below.append(f"{name} {kind}s {percent(*modules[name][kind]):.1f}%")
                print(f"FAIL {name}: {kind}s {figure(modules[name][kind]).strip()}, below {args.min:.0f}%")
    for prefix in args.each:
        if not any(name.startswith(prefix) for name in modules):
            below.append(f"{prefix} in no run")
            print(f"FAIL {prefix}: no source measured")

    # Exclusions name lines, so an edit above one can move it onto a blank line or another point.
    # One that matches nothing has moved, and the list must be corrected before the figure counts.
    stale = [rule for rule in rules if not rule["used"]]
    for rule in stale:
        print(f"FAIL exclusion {rule['file']}:{rule['line']} matches no point")
    for kind, count in sorted(coverage.other.items()):
        print(f"note: {count} points of type {kind} are not counted")

    # Every point of the test plan must be declared, built into a run and hit.
    plan = read_plan(args.testplan)
    properties = [name for name in plan if not is_covergroup(name)]
    declared = read_declared(args.points)
    counts = collections.Counter()
    for name, _, _, count in covers:
        counts[name] = max(counts[name], count)
    cover_failures = []
    for name in properties:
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

    group_failures, group_count = check_covergroups(plan, coverage.groups)
    for text in group_failures:
        print(f"FAIL covergroup {text}")

    if args.missed:
        with open(args.missed, "w", encoding="utf-8") as handle:
            handle.write("\n".join(missed) + "\n")

    # An empty or unreadable file has no points, and that is never a pass.
    verdicts = []
    if coverage.errors:
        verdicts.append(f"{args.merged} cannot be read in full ({len(coverage.errors)} errors)")
    if not total["line"][1] or not total["branch"][1]:
        verdicts.append(f"no line or branch points of rtl/ in {args.merged}")
    elif line_pct < args.min or branch_pct < args.min:
        verdicts.append(f"coverage below {args.min:.0f}% (lines {line_pct:.1f}%, branches {branch_pct:.1f}%)")
    if below:
        verdicts.append(f"{len(below)} sources below {args.min:.0f}% on their own")
    if stale:
        verdicts.append(f"{len(stale)} exclusions match no point")
    if unmeasured:
        verdicts.append(f"{len(unmeasured)} sources with procedural code were in no run")
    if cover_failures:
        verdicts.append(f"{len(cover_failures)} of the {len(properties)} cover points of the test plan")
    if group_failures:
        verdicts.append(f"{len(group_failures)} faults in the {group_count} covergroups of the test plan")
    for text in verdicts:
        print(f"FAIL {text}")
    if verdicts:
        return 1
    bins = sum(len(coverage.groups[name]) for name in plan if is_covergroup(name))
    print(f"coverage passes: lines {line_pct:.1f}%, branches {branch_pct:.1f}%,"
          f" {len(properties)} cover points and {group_count} covergroups ({bins} bins)"
          " of the test plan hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
