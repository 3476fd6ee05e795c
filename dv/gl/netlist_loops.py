#!/usr/bin/env python3
"""Combinational loops and multiply driven nets in a flat netlist."""

import argparse
import re
import sys
from collections import defaultdict

# Flops and macros break a path at their data pins, but their asynchronous
# set, reset and clock pins reach the output in the same time step, so those
# count as combinational. Latches are transparent.
FLOP_PREFIXES = ("DFF", "SDF", "ICG")
LATCH_PREFIXES = ("DHL", "DLL")
THROUGH_PINS = {"RESETN", "SETN", "CLK"}

MODULE = re.compile(r"^\s*module\s+(\w+)")
OUTPUT = re.compile(r"^\s*output\s+(?:wire\s+|reg\s+)?(?:\[[^\]]*\]\s*)?([^;]*?)[;,]?\s*$")
INSTANCE = re.compile(r"^\s+(\S+)\s+(\\\S+|\S+)\s+\($")
PIN = re.compile(r"^\s+\.(\w+)\((.*)\),?$")


def read_outputs(paths):
    outputs = {}
    for path in paths:
        module = None
        with open(path) as handle:
            for line in handle:
                match = MODULE.match(line)
                if match:
                    module = match.group(1)
                    outputs[module] = set()
                    continue
                match = OUTPUT.match(line)
                if match and module:
                    for name in match.group(1).split(","):
                        name = name.strip()
                        if name:
                            outputs[module].add(name.split()[-1])
    return outputs


def read_cells(path, outputs):
    cells = []
    current = None
    with open(path) as handle:
        for line in handle:
            if current is None:
                match = INSTANCE.match(line)
                if match and match.group(1) in outputs:
                    current = (match.group(1), match.group(2), {})
                continue
            if line.strip() == ");":
                cells.append(current)
                current = None
                continue
            match = PIN.match(line)
            if match:
                nets = [net.strip() for net in match.group(2).strip("{} ").split(",")]
                current[2][match.group(1)] = nets
    return cells


def passes(cell_type, pin, macros):
    if cell_type in macros:
        return False
    if cell_type.startswith(FLOP_PREFIXES):
        return pin in THROUGH_PINS
    return True


def strong_components(count, successors):
    index = {}
    low = {}
    on_stack = set()
    stack = []
    found = []
    counter = 0
    for root in range(count):
        if root in index:
            continue
        index[root] = low[root] = counter
        counter += 1
        stack.append(root)
        on_stack.add(root)
        work = [(root, 0)]
        while work:
            node, position = work[-1]
            edges = successors.get(node, [])
            if position < len(edges):
                work[-1] = (node, position + 1)
                other = edges[position]
                if other not in index:
                    index[other] = low[other] = counter
                    counter += 1
                    stack.append(other)
                    on_stack.add(other)
                    work.append((other, 0))
                elif other in on_stack:
                    low[node] = min(low[node], index[other])
                continue
            work.pop()
            if work:
                parent = work[-1][0]
                low[parent] = min(low[parent], low[node])
            if low[node] == index[node]:
                component = []
                while True:
                    other = stack.pop()
                    on_stack.discard(other)
                    component.append(other)
                    if other == node:
                        break
                if len(component) > 1 or node in successors.get(node, []):
                    found.append(component)
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("cell_models", nargs="+")
    parser.add_argument("--macro", action="append", default=[], help="simulation model of a macro")
    args = parser.parse_args()

    outputs = read_outputs(args.cell_models)
    macros = read_outputs(args.macro)
    if not outputs or not macros:
        sys.exit("FAIL no cell or macro models read")
    outputs.update(macros)
    cells = read_cells(args.netlist, outputs)
    if not cells:
        sys.exit("FAIL no cells read from " + args.netlist)

    # drivers
    driver = {}
    multiple = []
    for number, (cell_type, _, pins) in enumerate(cells):
        for pin, nets in pins.items():
            if pin not in outputs[cell_type]:
                continue
            for net in nets:
                if net in driver:
                    multiple.append(net)
                driver[net] = number

    # edges from the driver of each pin that reaches the output in the same step
    successors = defaultdict(list)
    edges = 0
    for number, (cell_type, _, pins) in enumerate(cells):
        for pin, nets in pins.items():
            if pin in outputs[cell_type] or not passes(cell_type, pin, macros):
                continue
            for net in nets:
                source = driver.get(net)
                if source is not None and cells[source][0] not in macros:
                    successors[source].append(number)
                    edges += 1

    loops = strong_components(len(cells), successors)
    print(f"{len(cells)} cells, {edges} combinational edges, {len(loops)} loops, "
          f"{len(multiple)} multiply driven nets")
    for component in loops:
        print(f"loop of {len(component)} cells:")
        for number in component[:50]:
            cell_type, name, pins = cells[number]
            print("  " + cell_type + " " + name + " " +
                  " ".join(f"{pin}={','.join(nets)}" for pin, nets in pins.items()))
    for net in multiple[:50]:
        print("multiply driven: " + net)
    if loops or multiple:
        sys.exit(1)
    print("KD-PASS no combinational loop and no multiply driven net")


if __name__ == "__main__":
    main()
