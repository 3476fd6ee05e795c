#!/usr/bin/env python3
"""Write buffer fill of the two-bank RAM wrapper under lockstep traffic.

Follows the wrapper's policy (a read wins its bank, a bank not read takes its
oldest waiting write) with an unbounded buffer over every sequence of events,
and checks the slip rule: count one per odd change of the write-to-read
distance and minus one per idle cycle (never below zero); the fill of a bank
never exceeds the larger of one and that count.
"""
import itertools
import sys

EVENTS = ["valid", "idle", ("write", 1), ("write", -1), ("read", 1), ("write", 2)]


def fill_peak(read_pos, write_pos, events):
    waiting = [0, 0]
    peak = 0
    for event in events:
        if event == "idle":
            read_bank = write_bank = None
        else:
            if event != "valid":
                if event[0] == "write":
                    write_pos += event[1]
                else:
                    read_pos += event[1]
            read_bank, write_bank = read_pos % 2, write_pos % 2
            read_pos += 1
            write_pos += 1
        for bank in (0, 1):
            read_here = read_bank == bank
            write_here = write_bank == bank
            drain = not read_here and (waiting[bank] > 0 or write_here)
            waiting[bank] += int(write_here) - int(drain)
            peak = max(peak, waiting[bank])
    return peak


def slip_count_peak(events):
    count = peak = 0
    for event in events:
        if event == "idle":
            count = max(0, count - 1)
        elif event != "valid" and event[1] % 2:
            count += 1
        peak = max(peak, count)
    return peak


def main():
    length = int(sys.argv[1]) if len(sys.argv) > 1 else 6
    sequences = 0
    for events in itertools.product(EVENTS, repeat=length):
        bound = max(1, slip_count_peak(events))
        for write_pos in (0, 1):
            run = ["valid"] * 3 + list(events) + ["valid"] * 6
            peak = fill_peak(0, write_pos, run)
            if peak > bound:
                print(f"FAIL: fill {peak} above {bound} for {events}, distance parity {write_pos}")
                return 1
            sequences += 1
    print(f"KD-PASS occupancy: {sequences} sequences of {length} events within the slip rule")
    return 0


if __name__ == "__main__":
    sys.exit(main())
