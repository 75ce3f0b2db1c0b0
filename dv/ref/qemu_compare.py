#!/usr/bin/env python3
"""Compare a reference-model trace with QEMU's per-instruction CPU log."""
import re
import sys

# crt0 clears x1..x31 in its first 31 instructions; QEMU's boot ROM leaves values before that
FIRST_COMPARED_STEP = 31
ENTRY = 0x80000000


def qemu_states(path):
    states = []
    pc = None
    regs = {}
    with open(path) as log:
        for line in log:
            match = re.match(r"\s*pc\s+([0-9a-f]+)", line)
            if match:
                if pc is not None:
                    states.append((pc, regs))
                pc = int(match.group(1), 16)
                regs = {}
                continue
            for number, value in re.findall(r"x(\d+)/\w+\s+([0-9a-f]+)", line):
                regs[int(number)] = int(value, 16)
    if pc is not None:
        states.append((pc, regs))
    while states and states[0][0] != ENTRY:
        states.pop(0)
    return states


def iss_steps(path):
    steps = []
    with open(path) as trace:
        for line in trace:
            fields = line.split()
            fetch_fault = len(fields) > 32 and fields[32] == "trap" and fields[33] == "1"
            steps.append((int(fields[0], 16), [int(value, 16) for value in fields[1:32]],
                          fetch_fault))
    return steps


def main():
    iss_path, qemu_path = sys.argv[1], sys.argv[2]
    iss = iss_steps(iss_path)
    qemu = qemu_states(qemu_path)
    if not iss or len(qemu) <= len(iss):
        print(f"FAIL: {len(iss)} model steps, {len(qemu)} QEMU states")
        return 1
    # QEMU logs no state for a fetch that faults, so such a model step takes no QEMU state
    position = 0
    for index, (pc, regs, fetch_fault) in enumerate(iss):
        if fetch_fault:
            continue
        if qemu[position][0] != pc:
            print(f"FAIL: step {index}: model pc {pc:08x}, QEMU pc {qemu[position][0]:08x}")
            return 1
        position += 1
        if index < FIRST_COMPARED_STEP:
            continue
        after = qemu[position][1]
        for number in range(1, 32):
            if after.get(number) != regs[number - 1]:
                print(f"FAIL: step {index} pc {pc:08x}: x{number} model "
                      f"{regs[number - 1]:08x}, QEMU {after.get(number, 0):08x}")
                return 1
    print(f"match over {len(iss)} instructions")
    return 0


if __name__ == "__main__":
    sys.exit(main())
