#!/usr/bin/env python3
"""Checks that every flop outside the cores has a stated protection, and sums the bits of each."""

import argparse
import collections
import re
import sys

CORE_UNITS = {"main", "checker"}
TMR_COPY = re.compile(r"\.copy_[abc]_q$")
KINDS = {
    "tmr": "triplicated, outvoted every cycle",
    "secded": "data word with SECDED check bits, corrected when read",
    "parity": "parity-checked, a failure has a stated response",
    "voted": "one of three synchronizer chains or reset stages, voted at the output",
    "compare": "compared with the other core or a second copy before use",
    "detail": "error detail word with parity, logged as untrusted when it fails",
    "pin": "last register stage before a pin",
    "readback": "read back by software only, decides nothing",
    "single": "single flop, an upset changes no output or safety decision",
}


def read_flops(path):
    registers = collections.OrderedDict()
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 7:
                sys.exit(f"protection: unparsed line in {path}: {line.rstrip()}")
            unit, instance, register, _field, _first, bits, _width = fields
            if unit in CORE_UNITS:
                continue
            name = f"{instance}.{register}"
            key = (unit, name)
            registers[key] = registers.get(key, 0) + int(bits)
    return registers


def read_table(path):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 3 or fields[1] not in KINDS or not fields[2].strip():
                sys.exit(f"protection: {path}:{number}: want pattern, kind and reason")
            rows.append((re.compile(fields[0]), fields[1], fields[2], number))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--flops", required=True)
    parser.add_argument("--table", required=True)
    args = parser.parse_args()

    registers = read_flops(args.flops)
    rows = read_table(args.table)
    used = set()
    bits = collections.defaultdict(lambda: collections.Counter())
    missing = []
    for (unit, name), count in registers.items():
        if TMR_COPY.search(name):
            bits[unit]["tmr"] += count
            continue
        match = next((row for row in rows if row[0].search(name)), None)
        if match is None:
            missing.append(f"{unit} {name} ({count} bits)")
            continue
        used.add(match[3])
        bits[unit][match[1]] += count

    kinds = list(KINDS)
    print("unit".ljust(16) + "".join(kind.rjust(9) for kind in kinds))
    totals = collections.Counter()
    for unit in sorted(bits):
        totals.update(bits[unit])
        print(unit.ljust(16) + "".join(str(bits[unit][kind]).rjust(9) for kind in kinds))
    print("all".ljust(16) + "".join(str(totals[kind]).rjust(9) for kind in kinds))

    stale = [row[3] for row in rows if row[3] not in used]
    for number in stale:
        print(f"FAILED: {args.table}:{number} matches no flop")
    for entry in missing:
        print(f"FAILED: no stated protection for {entry}")
    if missing or stale:
        sys.exit(1)
    print(f"every one of {len(registers)} registers outside the cores has a stated protection")


if __name__ == "__main__":
    main()
