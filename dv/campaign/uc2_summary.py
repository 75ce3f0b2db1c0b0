#!/usr/bin/env python3
"""Summary of a use-case-2 flip campaign: outcome per register group, latencies, escapes."""

import argparse
import os
import re
import statistics
import sys
from collections import Counter, defaultdict

MEDIAN_TARGET = 200
WORST_TARGET = 400

FLIP = re.compile(
    r"^MEASURE uc2 flip (\d+): (\S+) (\S+) bit (\d+) field (\S+) at cycle (\d+), (.*), latency (-?\d+)$"
)
ESCAPE = re.compile(
    r"uc2 escape( after the last window)?: flip (\d+) (\S+) (\S+) bit (\d+) field (\S+) cycle (\d+): (.*)$"
)
RUN_END = re.compile(r"^MEASURE uc2: (\d+) flips")
ASSERTION = re.compile(r"^ERROR: \S+: (\S+): assertion \S+ failed")
TIME = re.compile(r"^\s+Time: (\d+)")
CLOCK_PS = 15625
# Responses that depart from the class of the flip's events come first, because some end in
# the name of a specified response
DEPARTURES = ["detected, never rewound", "rewound, no commit within the window", "rewound after a log-class event",
              "rolled back after a retry-class event", "retried, not rolled back", "core reset after a lower class",
              "safe mode after a lower class", "no core reset after a reset-class event",
              "no safe mode after a safe-class event", "core reset without an error event", "class out of range"]
RESPONSES = ["no error event", "logged, no rewind", "retried", "rolled back", "core reset", "safe mode"]
OUTCOMES = DEPARTURES + RESPONSES
COLUMNS = ["no event", "retried", "rolled back", "core reset", "no rewind", "departs", "escapes", "hangs"]
CLASS = re.compile(r", class ECLS_([A-Z]+), ")


def column_of(kind):
    """The table column of an outcome."""
    if kind in DEPARTURES:
        return "departs"
    return {"no error event": "no event", "logged, no rewind": "no rewind", "safe mode": "core reset"}.get(kind, kind)
CORE_UNITS = ("main", "checker")


def population_bits(svh_path):
    """Flop bits per (unit, register) from the generated list."""
    text = open(svh_path).read()

    def array(name):
        body = re.search(r"%s\[\w+\] = '\{([^}]*)\}" % name, text)
        if not body:
            sys.exit(f"{svh_path} has no {name}")
        return [int(v) for v in re.findall(r"\d+", body.group(1))]

    units = re.findall(r'^\s+(\d+): return "(\w+)";$', text.split("function automatic string flop_unit_name")[1]
                       .split("endfunction")[0], re.M)
    unit_names = {int(i): name for i, name in units}
    register_unit = {int(r): int(u) for r, u in
                     re.findall(r"^\s+(\d+): return (\d+);$", text.split("flop_register_unit")[1].split("endfunction")[0], re.M)}
    register_names = {int(r): name for r, name in re.findall(r'^\s+(\d+): `FLOP_FLIP(?:_ENUM)?\([^,]+, "([^"]+)"', text, re.M)}
    starts = array("FlopRunStart")
    registers = array("FlopRunRegister")
    total = int(re.search(r"FlopBits = (\d+);", text).group(1))
    bits = Counter()
    for i, start in enumerate(starts):
        end = starts[i + 1] if i + 1 < len(starts) else total
        register = registers[i]
        bits[(unit_names[register_unit[register]], register_names[register])] += end - start
    return bits


def outcome_class(text):
    for outcome in OUTCOMES:
        if text.endswith(outcome):
            return outcome
    return None


def group_of(unit, register, population):
    """Register group as module/register; both cores share their groups."""
    if unit in CORE_UNITS:
        parts = register.split(".")
        module = parts[0][2:] if len(parts) > 1 and parts[0].startswith("u_") else "core"
        return module, register
    return unit, register


def read_runs(run_dir, seeds, population):
    flips = []
    escapes = []
    problems = []
    assertions = []
    hangs = []
    for seed in seeds:
        log_path = os.path.join(run_dir, f"run_{seed}", "sim.log")
        if not os.path.exists(log_path):
            problems.append((seed, "no log: the run did not start"))
            continue
        lines = open(log_path, errors="replace").read().splitlines()
        finished = any(RUN_END.match(line) for line in lines)
        passed = "TEST PASSED" in lines
        run_escapes = []
        run_flips = []
        for index, line in enumerate(lines):
            match = ASSERTION.match(line)
            if match:
                time = TIME.match(lines[index + 1]) if index + 1 < len(lines) else None
                cycle = int(time.group(1)) // CLOCK_PS if time else -1
                assertions.append({"seed": seed, "name": match.group(1), "cycle": cycle, "flips": run_flips})
                continue
            match = FLIP.match(line)
            if match:
                number, unit, register, bit, field, cycle, outcome, latency = match.groups()
                kind = outcome_class(outcome)
                if kind is None:
                    problems.append((seed, f"unparsed outcome: {line}"))
                    continue
                found = CLASS.search(outcome)
                flips.append({"seed": seed, "number": int(number), "unit": unit, "register": register,
                              "bit": int(bit), "field": field, "cycle": int(cycle), "kind": kind,
                              "class": found.group(1) if found else None, "detail": outcome,
                              "latency": int(latency)})
                run_flips.append(flips[-1])
                continue
            match = ESCAPE.search(line)
            if match:
                late, number, unit, register, bit, field, cycle, seen = match.groups()
                run_escapes.append({"seed": seed, "late": bool(late), "number": int(number), "unit": unit,
                                    "register": register, "bit": int(bit), "field": field,
                                    "cycle": int(cycle), "seen": seen})
            elif "uc2 escape" in line:
                problems.append((seed, f"unparsed escape: {line}"))
        escapes.extend(run_escapes)

        # A program that never ends stopped at the last flip, because the next flip waits for
        # a control tick
        if any("cycle watchdog" in line for line in lines) and run_flips:
            hangs.append(run_flips[-1])
        if not finished:
            problems.append((seed, "no closing MEASURE line: the run crashed or timed out"))
        elif not passed and not run_escapes:
            errors = [line.strip() for line in lines if line.startswith("ERROR:") and "uc2 escape" not in line]
            problems.append((seed, "failed without an escape: " + (errors[0] if errors else "no error line")))
    return flips, escapes, problems, assertions, hangs


def table(title, rows, bits):
    header = f"{title:44s} {'bits':>6s} {'flips':>6s} " + " ".join(f"{c:>11s}" for c in COLUMNS)
    out = [header]
    for key in sorted(rows):
        counts = rows[key]
        name = "/".join(key) if isinstance(key, tuple) else key
        out.append(f"{name:44s} {bits.get(key, 0):6d} {counts['flips']:6d} "
                   + " ".join(f"{counts[c]:11d}" for c in COLUMNS))
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="campaign folder holding run_SEED/sim.log")
    parser.add_argument("--seeds", required=True, help="first and last seed, as 1:520")
    parser.add_argument("--population", choices=["core", "block", "legacy"], required=True)
    parser.add_argument("--flops", default="dv/tb/tb_uc2_flops.svh")
    parser.add_argument("--min-flips", type=int, required=True)
    args = parser.parse_args()

    first, last = (int(v) for v in args.seeds.split(":"))
    seeds = list(range(first, last + 1))
    flips, escapes, problems, assertions, hangs = read_runs(args.dir, seeds, args.population)

    register_bits = population_bits(args.flops) if args.population != "legacy" else Counter()
    group_bits = Counter()
    module_bits = Counter()
    unit_bits = Counter()
    for (unit, register), count in register_bits.items():
        if (unit in CORE_UNITS) != (args.population != "block"):
            continue
        module, _ = group_of(unit, register, args.population)
        group_bits[group_of(unit, register, args.population)] += count
        module_bits[module] += count
        unit_bits[unit] += count

    escaped = {(e["seed"], e["number"]) for e in escapes}
    by_group = defaultdict(Counter)
    by_module = defaultdict(Counter)
    by_unit = defaultdict(Counter)
    for flip in flips:
        column = column_of(flip["kind"])
        group = group_of(flip["unit"], flip["register"], args.population)
        for counter in (by_group[group], by_module[group[0]], by_unit[flip["unit"]]):
            counter["flips"] += 1
            counter[column] += 1
            if (flip["seed"], flip["number"]) in escaped:
                counter["escapes"] += 1
            if any(h is flip for h in hangs):
                counter["hangs"] += 1

    lines = []
    lines += table("unit", by_unit, unit_bits)
    lines.append("")
    if args.population != "block":
        lines += table("module", by_module, module_bits)
        lines.append("")
    lines += table("module/register", by_group, group_bits)
    missed = sorted(set(group_bits) - set(by_group))
    if missed:
        lines.append(f"{len(missed)} register groups drew no flip: " + ", ".join("/".join(g) for g in missed))
    lines.append("")

    latencies = [f["latency"] for f in flips if f["latency"] >= 0]
    failed = False
    if latencies:
        ordered = sorted(latencies)
        median = ordered[len(ordered) // 2]
        worst = ordered[-1]
        lines.append(f"MEASURE campaign-uc2 {args.population}: {len(flips)} flips in {len(seeds)} runs, "
                     f"{sum(1 for f in flips if f['kind'] != 'no error event')} with an error event, "
                     f"{len(latencies)} recoveries, latency median {median} worst {worst} cycles "
                     f"(targets under {MEDIAN_TARGET} and {WORST_TARGET}), {len(escapes)} escapes")
        for kind in ("retried", "rolled back", "core reset"):
            values = sorted(f["latency"] for f in flips if f["kind"] == kind)
            if values:
                lines.append(f"  {kind}: {len(values)}, median {values[len(values) // 2]}, worst {values[-1]}, "
                             f"mean {statistics.mean(values):.1f}")
        if median >= MEDIAN_TARGET or worst >= WORST_TARGET:
            failed = True
    else:
        lines.append(f"MEASURE campaign-uc2 {args.population}: {len(flips)} flips, no recovery measured")
        failed = True
    if len(flips) < args.min_flips:
        lines.append(f"only {len(flips)} flips, at least {args.min_flips} wanted")
        failed = True

    # A core reset reboots the program, so a later difference may come from the reboot
    for e in escapes:
        late = " (after the last window, charged to the last flip)" if e["late"] else ""
        resets = [f["number"] for f in flips
                  if f["seed"] == e["seed"] and f["number"] < e["number"] and f["kind"] == "core reset"]
        if resets:
            late += f" (after the core reset of flip {resets[0]})"
        lines.append(f"escape: seed {e['seed']} flip {e['number']} {e['unit']} {e['register']} bit {e['bit']} "
                     f"field {e['field']} cycle {e['cycle']}{late}: {e['seen']}")
    for h in hangs:
        lines.append(f"hang: seed {h['seed']} flip {h['number']} {h['unit']} {h['register']} bit {h['bit']} "
                     f"field {h['field']} cycle {h['cycle']} ({h['kind']}): the program never ended")
    # An assertion of the design is charged to the last flip planted before it fired
    for a in assertions:
        before = [f for f in a["flips"] if f["cycle"] <= a["cycle"]]
        last = before[-1] if before else None
        if last is None:
            lines.append(f"assertion {a['name']} at cycle {a['cycle']} of seed {a['seed']} before any flip")
        else:
            lines.append(f"assertion {a['name']} at cycle {a['cycle']} of seed {a['seed']}, "
                         f"{a['cycle'] - last['cycle']} cycles after flip {last['number']} {last['unit']} "
                         f"{last['register']} bit {last['bit']} field {last['field']} ({last['kind']})")
    for seed, problem in problems:
        lines.append(f"run {seed}: {problem}")
    # A failed design assertion fails the run as well, through the simulator's exit status
    asserted = {a["seed"] for a in assertions}
    failed_runs = sum(1 for seed in seeds
                      if seed in asserted
                      or not os.path.exists(os.path.join(args.dir, f"run_{seed}", "sim.log"))
                      or "TEST PASSED" not in open(os.path.join(args.dir, f"run_{seed}", "sim.log"),
                                                   errors="replace").read().splitlines())
    lines.append(f"{failed_runs} of {len(seeds)} runs failed")

    report = "\n".join(lines)
    print(report)
    with open(os.path.join(args.dir, "summary.txt"), "w") as out:
        out.write(report + "\n")
    if failed or escapes or hangs or problems or failed_runs:
        sys.exit(1)


if __name__ == "__main__":
    main()
