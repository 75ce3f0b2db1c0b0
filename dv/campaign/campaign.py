#!/usr/bin/env python3
"""Fault campaigns: draws every flip from the campaign's own seeded generator, runs the seeds in
parallel and resumes from the runs already finished, replays one seed or prints its plan, and
prints the summary."""

import argparse
import concurrent.futures
import hashlib
import json
import os
import re
import shlex
import shutil
import subprocess
import sys
from collections import Counter, defaultdict

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import uc2_summary  # noqa: E402
from protection import TMR_COPY  # noqa: E402

FLOP_TABLE = "dv/campaign/flops_large.tsv"
FLOP_SVH = "dv/tb/tb_uc2_flops.svh"
CORE_UNITS = ("main", "checker")
FLOP_CAMPAIGNS = ("uc2", "block", "sweep")

# Use case 1: arithmetic and register-file flips through the injection port
UC1_FLIPS = 10
UC1_UNITS = ("ALU", "MUL", "DIV", "REGFILE")
UC1_OFFSET = 200

# Use case 2 and the block campaign: one flop bit per control step
UC2_FLIPS = 10
BLOCK_FLIPS = 8
UC2_OFFSET = 800

# The sweep: every register outside the cores once, as many to a run as the block campaign
SWEEP_FLIPS = BLOCK_FLIPS
OTHER_COPY = re.compile(r"^(.*)copy_[bc]_q$")

# Use case 6: upsets at gaps of 1 to 19,999 cycles from the start of the cores until the program
# has ended. The cores start before cycle 10,000 in both builds (the image is 331 words), and the
# program has ended before the end attitude is taken (plant step 950, about cycle 610,000), so no
# upset is planned outside that span; the testbench leaves out those after the program's end.
# Each upset leaves room for its two host writes before the next one.
UC6_START = 10_000
UC6_END = 640_000
UC6_MEAN_GAP = 10_000
UC6_UPSET_CYCLES = 64
UC6_KINDS = ("ALU", "SHIFT", "MUL", "DIV", "REGFILE", "FLOP")

# The earlier list of 50 core registers that the use-case-6 flop upsets pick from, by the names
# the testbench logs
UC6_FLOPS = (
    "ex_q", "mem_q", "wb_q", "tag_q", "halted_q", "after_serial_q", "retired_q", "wfi_q", "flag_seen_q",
    "ex_issued_q", "div_started_q", "div_done_q", "div_result_q", "div_err_q", "discard_q", "rsp_fifo_q",
    "rsp_head_q", "rsp_count_q", "u_fetch.buf_q", "u_fetch.head_q", "u_fetch.count_q", "u_fetch.pc_q",
    "u_fetch.fetch_addr_q", "u_fetch.skip_q", "u_fetch.pend_q", "u_fetch.running_q", "u_regfile.regs_q",
    "u_csr.state_q", "u_mul.valid_q", "u_mul.partial_low_q", "u_mul.partial_high_q", "u_mul.a_neg_q",
    "u_mul.b_neg_q", "u_mul.product_neg_q", "u_mul.high_half_q", "u_mul.operand_err_q", "u_div.count_q",
    "u_div.dividend_q", "u_div.want_remainder_q", "u_div.quotient_neg_q", "u_div.remainder_neg_q",
    "u_div.div_zero_q", "u_div.overflow_q", "u_div.operand_err_q", "u_div.divisor_q", "u_div.divisor3_q",
    "u_div.work_q", "u_div.remainder_q", "u_div.result_q", "u_div.err_q",
)


# Minimum class of each error source and the response of each class, as the safety manager's
# description gives them. The testbench prints the highest class of a flip's events, which
# software may have raised above the minimum but never below it.
CLASS_ORDER = ("LOG", "RETRY", "ROLLBACK", "RESET", "SAFE")
MIN_CLASS = {
    "LOG": ("ERR_CKPT_WALK", "ERR_TCM_CE", "ERR_SCRUB_UE", "ERR_DEADLINE", "ERR_AHB_STORE", "ERR_AHB_TIMEOUT",
            "ERR_STORE_DROP", "ERR_ACT_CHECK", "ERR_INJECT", "ERR_TMR_STUCK"),
    "RETRY": ("ERR_RESIDUE",),
    "ROLLBACK": ("ERR_RETRY_LIMIT", "ERR_LOCKSTEP", "ERR_VCOPY_PARITY", "ERR_ITCM_UE_FETCH", "ERR_DTCM_UE_LOAD",
                 "ERR_SB_UNCOMMIT"),
    "RESET": ("ERR_CKPT_RESTORE", "ERR_REPLAY_DIV", "ERR_LOG_PARITY", "ERR_SB_COMMIT", "ERR_WDOG",
              "ERR_ROLLBACK_FAIL"),
}
SOURCE_CLASS = {source: name for name, sources in MIN_CLASS.items() for source in sources}
RESPONSE = {"LOG": "logged, no rewind", "RETRY": "retried", "ROLLBACK": "rolled back", "RESET": "core reset",
            "SAFE": "safe mode"}
FIRST_SOURCE = re.compile(r"^(ERR_[A-Z_]+) \d+ cycles after the flip")
DESIGN_ASSERTION = re.compile(r"^ERROR: rtl/\S+: (\S+): assertion")


def flip_verdict(flip):
    """"" when the flip got the response that its class specifies, else what departs. A core
    reset or safe mode fails the campaign even where the class asks for it."""
    if flip["kind"] == "no error event":
        return ""
    cls = flip.get("class")
    if cls not in CLASS_ORDER:
        return f"{flip['kind']}, no class printed"
    first = FIRST_SOURCE.match(flip["detail"])
    source = first.group(1) if first else None
    if source not in SOURCE_CLASS:
        return f"{flip['kind']}, unknown source {source}"
    if CLASS_ORDER.index(cls) < CLASS_ORDER.index(SOURCE_CLASS[source]):
        return f"class {cls} below the minimum {SOURCE_CLASS[source]} of {source}"
    if flip["kind"] != RESPONSE[cls]:
        return f"{flip['kind']} where class {cls} asks for {RESPONSE[cls]}"
    if flip["kind"] in ("core reset", "safe mode"):
        return flip["kind"]
    return ""


# The triplication reports that the testbench reads at the end of a flop run
TMR_REPORT = re.compile(r"^MEASURE uc2 tmr: (?:TMR_CORRECTIONS (\d+), TMR_STUCK ([0-9a-fA-F]+)|(.*))$")


def tmr_copies(path):
    """(unit, register) of every copy of a triplicated register in the flop list."""
    return {(r["unit"], r["register"]) for r in read_flop_table(path)
            if TMR_COPY.search(f"{r['instance']}.{r['register']}")}


def tmr_verdict(lines, run_flips, copies):
    """The count of the run and "" when TMR_CORRECTIONS equals the run's flips of triplicated
    copies and TMR_STUCK is clear, else what departs. Each such flip makes the copies differ
    until the next edge, also in a cycle where the copy is written anyway, so each counts once.
    A run that stopped before its end checks is already charged with that."""
    hits = [f for f in run_flips if (f["unit"], f["register"]) in copies]
    if not any(uc2_summary.RUN_END.match(line) for line in lines):
        return len(hits), None, ""
    reports = [m for m in map(TMR_REPORT.match, lines) if m]
    if not reports:
        return len(hits), None, "no TMR_CORRECTIONS read at the end of the run"
    if reports[-1].group(1) is None:
        return len(hits), None, f"TMR_CORRECTIONS not read: {reports[-1].group(3)}"
    count, stuck = int(reports[-1].group(1)), int(reports[-1].group(2), 16)
    departs = []
    if count != len(hits):
        named = ", ".join(f"{f['number']} {f['unit']} {f['register']}" for f in hits)
        departs.append(f"TMR_CORRECTIONS {count}, {len(hits)} flips of triplicated copies" +
                       (f" ({named})" if named else ""))
    if stuck:
        departs.append(f"TMR_STUCK {stuck:03x} after transient flips")
    return len(hits), count, "; ".join(departs)


def design_assertions(lines):
    """Each design assertion that fired, with the number of times, in the order of first firing."""
    fired = Counter()
    for line in lines:
        match = DESIGN_ASSERTION.match(line)
        if match:
            fired[match.group(1).split(".")[-1]] += 1
    return fired


class Draws:
    """The campaign's generator: SHA-256 of campaign, seed and a counter, so that a seed draws the
    same values whatever Python or testbench runs it."""

    def __init__(self, campaign, seed):
        self.key = f"{campaign}:{seed}"
        self.count = 0

    def below(self, bound):
        limit = (1 << 64) - (1 << 64) % bound
        while True:
            digest = hashlib.sha256(f"{self.key}:{self.count}".encode()).digest()
            self.count += 1
            value = int.from_bytes(digest[:8], "big")
            if value < limit:
                return value % bound

    def between(self, low, high):
        return low + self.below(high - low + 1)


def read_flop_table(path):
    rows = []
    for line in open(path):
        if line.startswith("#") or not line.strip():
            continue
        unit, instance, register, field, first, bits, width = line.rstrip("\n").split("\t")
        rows.append({"unit": unit, "instance": instance, "register": register, "field": field,
                     "first": int(first), "bits": int(bits), "width": int(width)})
    return rows


class Population:
    """Flop bits of some units of the list, each drawn with the same weight."""

    def __init__(self, rows, units):
        self.rows = [r for r in rows if r["unit"] in units]
        self.starts = []
        total = 0
        for row in self.rows:
            self.starts.append(total)
            total += row["bits"]
        self.total = total

    def pick(self, number):
        low, high = 0, len(self.rows) - 1
        while low < high:
            middle = (low + high + 1) // 2
            if self.starts[middle] <= number:
                low = middle
            else:
                high = middle - 1
        row = self.rows[low]
        return row["unit"], row["register"], row["first"] + number - self.starts[low]

    def unit_bits(self):
        bits = Counter()
        for row in self.rows:
            bits[row["unit"]] += row["bits"]
        return bits


class Sweep:
    """The registers outside the cores in the order of the flop list, with one copy of each
    triplicated register, dealt over the runs like cards so that a run holds registers of
    several units."""

    def __init__(self, rows, units):
        spans = defaultdict(list)
        for row in rows:
            if row["unit"] in units:
                spans[(row["unit"], row["register"])].append(row)

        def other_copy(unit, register):
            match = OTHER_COPY.match(register)
            return bool(match) and (unit, match.group(1) + "copy_a_q") in spans

        self.registers = [(key, spans[key]) for key in spans if not other_copy(*key)]
        self.runs = -(-len(self.registers) // SWEEP_FLIPS)

    def of_seed(self, seed):
        return self.registers[seed - 1::self.runs]

    def unit_registers(self):
        return Counter(unit for (unit, _), _ in self.registers)


def plan_sweep(seed, sweep, sweep_pass):
    if not 1 <= seed <= sweep.runs:
        sys.exit(f"the sweep of this flop list has runs 1 to {sweep.runs}, not {seed}")
    draws = Draws("sweep" if sweep_pass == 1 else f"sweep{sweep_pass}", seed)
    plan = []
    for (unit, register), spans in sweep.of_seed(seed):
        number = draws.below(sum(span["bits"] for span in spans))
        for span in spans:
            if number < span["bits"]:
                bit = span["first"] + number
                break
            number -= span["bits"]
        offset = draws.between(0, UC2_OFFSET)
        plan.append(f"{offset}:{unit}:{register}:{bit}")
    return [f"+uc2_flip{i}={spec}" for i, spec in enumerate(plan)]


def plan_uc1(seed):
    draws = Draws("uc1", seed)
    plan = []
    for _ in range(UC1_FLIPS):
        unit = UC1_UNITS[draws.below(len(UC1_UNITS))]
        bit = draws.between(0, 33)
        register = draws.between(1, 31)
        offset = draws.between(0, UC1_OFFSET)
        plan.append(f"{offset}:{unit}:{bit}:{register}")
    return [f"+uc1_flip{i}={spec}" for i, spec in enumerate(plan)]


def plan_flops(campaign, seed, population, flips):
    draws = Draws(campaign, seed)
    plan = []
    for _ in range(flips):
        unit, register, bit = population.pick(draws.below(population.total))
        offset = draws.between(0, UC2_OFFSET)
        plan.append(f"{offset}:{unit}:{register}:{bit}")
    return [f"+uc2_flip{i}={spec}" for i, spec in enumerate(plan)]


def plan_uc6(seed, build, no_flops):
    draws = Draws("uc6", seed)
    cores = ("main", "checker") if build == "large" else ("main",)
    kinds = UC6_KINDS[:-1] if no_flops else UC6_KINDS
    plan = []
    cycle = UC6_START
    while True:
        cycle += draws.between(1, 2 * UC6_MEAN_GAP - 1)
        if cycle >= UC6_END:
            break
        core = cores[draws.below(len(cores))]
        kind = kinds[draws.below(len(kinds))]
        if kind == "FLOP":
            what = UC6_FLOPS[draws.below(len(UC6_FLOPS))]
            bit = draws.below(1 << 31)
        elif kind == "REGFILE":
            bit = draws.between(0, 33)
            what = f"x{draws.between(1, 31)}"
        else:
            what = kind
            bit = draws.between(0, 33)
        plan.append(f"{cycle}:{core}:{what}:{bit}")
        cycle += UC6_UPSET_CYCLES
    return [f"+uc6_upset{i}={spec}" for i, spec in enumerate(plan)]


class Campaign:
    def __init__(self, name, options):
        self.name = name
        self.options = options
        self.build_dir = options.build_dir
        # Runs with other plusargs draw other upsets, so they keep a folder of their own
        extra = re.sub(r"[^A-Za-z0-9]+", "_", options.extra or "").strip("_")
        self.root = os.path.join(self.build_dir, "campaign", name + (f"_{extra}" if extra else ""))

        # Each further pass of the sweep draws other bits and offsets for the same registers
        self.sweep_pass = options.sweep_pass if name == "sweep" else 1
        if self.sweep_pass > 1:
            self.root = os.path.join(self.build_dir, "campaign", f"sweep_pass{self.sweep_pass}")
        if name == "uc1":
            self.builds = options.builds or ["large", "small"]
        elif name == "uc6":
            self.builds = options.builds or ["large", "small"]
        else:
            self.builds = ["large"]
        self.population = None
        self.sweep = None

    # Programs, arguments and fault-free runs of each campaign
    def program(self):
        name = "control_slew" if self.name == "uc6" else "control_short"
        return os.path.join(self.build_dir, "sw", name, f"{name}.hex")

    def golden_targets(self, build):
        top = os.path.join(self.build_dir, "top")
        if self.name == "uc1":
            return [os.path.join(top, f"uc1_{build}", "golden.txt")]
        if self.name == "uc6":
            return [os.path.join(top, f"uc6_{build}", "golden.txt")]
        return [os.path.join(top, "uc2_large", "golden_wheel.txt")]

    def base_args(self, build):
        top = os.path.join(self.build_dir, "top")
        if self.name == "uc1":
            golden = os.path.join(top, f"uc1_{build}", "golden.txt")
            return ["+test=uc1", f"+stream_in={golden}", "+max_cycles=300000"]
        if self.name == "uc6":
            golden = os.path.join(top, f"uc6_{build}", "golden.txt")
            return ["+test=loop", "+plant", "+max_cycles=800000", f"+attitude_in={golden}"] + \
                shlex.split(self.options.extra or "")
        golden = os.path.join(top, "uc2_large")
        return ["+test=uc2", f"+stream_in={golden}/golden_wheel.txt", f"+ahb_in={golden}/golden_ahb.txt",
                f"+pwm_in={golden}/golden_pwm.txt", "+max_cycles=300000"]

    def plan(self, build, seed):
        if self.name == "uc1":
            return plan_uc1(seed)
        if self.name == "uc6":
            return plan_uc6(seed, build, "+no_flops" in (self.options.extra or ""))
        if self.name == "sweep":
            return plan_sweep(seed, self.sweep, self.sweep_pass)
        flips = UC2_FLIPS if self.name == "uc2" else BLOCK_FLIPS
        return plan_flops(self.name, seed, self.population, flips)

    def run_dir(self, build, seed):
        return os.path.join(self.root, build, f"run_{seed}")

    # The flop list of the design as it is now, compared with the committed one
    def prepare_flops(self):
        if self.name not in FLOP_CAMPAIGNS:
            return
        work = os.path.join(self.build_dir, "campaign", "flop_list")
        os.makedirs(work, exist_ok=True)
        svh = os.path.join(work, "flops.svh")
        table = os.path.join(work, "flops.tsv")
        result = subprocess.run([sys.executable, "dv/campaign/flop_list.py", "--work", work, "--out", svh,
                                 "--table", table], stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if result.returncode != 0:
            sys.exit(f"the flop list could not be generated from the current RTL:\n{result.stdout}")
        if open(table).read() == open(FLOP_TABLE).read() and open(svh).read() == open(FLOP_SVH).read():
            print(f"flop list: the current RTL gives the list in {FLOP_TABLE}")
        else:
            before = Population(read_flop_table(FLOP_TABLE), set(r["unit"] for r in read_flop_table(FLOP_TABLE)))
            after = Population(read_flop_table(table), set(r["unit"] for r in read_flop_table(table)))
            old, new = before.unit_bits(), after.unit_bits()
            changes = [f"{u} {old.get(u, 0)} -> {new.get(u, 0)} bits" for u in sorted(set(old) | set(new))
                       if old.get(u, 0) != new.get(u, 0)]
            print("flop list: the current RTL gives another list than the one in the tree, which is replaced "
                  "by it (" + (", ".join(changes) if changes else "same bits per unit, other registers") + ")")
            shutil.copyfile(svh, FLOP_SVH)
            shutil.copyfile(table, FLOP_TABLE)
        self.load_population()

    def load_population(self):
        if self.name in FLOP_CAMPAIGNS:
            rows = read_flop_table(FLOP_TABLE)
            units = CORE_UNITS if self.name == "uc2" else set(r["unit"] for r in rows) - set(CORE_UNITS)
            self.population = Population(rows, units)
            if self.name == "sweep":
                self.sweep = Sweep(rows, units)
            self.flop_list_hash = hashlib.sha256(open(FLOP_TABLE, "rb").read()).hexdigest()[:12]

    # The sweep runs every seed of its list unless told otherwise
    def seeds(self, runs):
        if runs is None and self.name == "sweep":
            return list(range(1, self.sweep.runs + 1))
        return parse_runs(runs or "1")

    # The fault-free gate pulses come with the wheel stream, so a stream from before them is
    # made again
    def make_golden(self, build):
        for target in self.golden_targets(build):
            pulses = os.path.join(os.path.dirname(target), "golden_pwm.txt")
            if self.name in FLOP_CAMPAIGNS and os.path.exists(target) and not os.path.exists(pulses):
                os.remove(target)
            result = self.make(target, quiet=False)
            if result.returncode != 0:
                sys.exit(f"the fault-free run {target} failed:\n{result.stdout[-3000:]}")

    def make(self, *args, quiet=True):
        command = ["make", "--no-print-directory", f"BUILD_DIR={self.build_dir}"] + list(args)
        if quiet:
            command.insert(1, "-s")
        return subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)

    def simulate(self, build, args, run_dir):
        os.makedirs(run_dir, exist_ok=True)
        quoted = " ".join(shlex.quote(a) for a in [f"+prog={self.program()}"] + args)
        result = self.make("campaign-sim", f"CAMPAIGN_FILELIST=dv/top/tb_{build}.f",
                           f"CAMPAIGN_ARGS={quoted}", f"CAMPAIGN_RUN_DIR={run_dir}")
        return result.returncode, result.stdout

    def one_run(self, build, seed, commit, only=None, run_dir=None):
        run_dir = run_dir or self.run_dir(build, seed)
        plan = self.plan(build, seed)
        args = self.base_args(build) + plan
        if only is not None and self.name == "uc6":
            chosen = [a for a in plan if a.startswith(f"+uc6_upset{only}=")]
            if not chosen:
                sys.exit(f"seed {seed} plans no upset {only}")
            args = self.base_args(build) + ["+uc6_upset0=" + chosen[0].split("=", 1)[1]]
        elif only is not None:
            args.append(f"+{'uc1' if self.name == 'uc1' else 'uc2'}_only={only}")
        code, output = self.simulate(build, args, run_dir)
        lines = log_lines_at(run_dir)
        # The testbench's pass line comes after a design assertion too, so the exit status and
        # the assertion lines are read as well
        passed = code == 0 and "TEST PASSED" in lines and not design_assertions(lines)
        record = {"campaign": self.name, "build": build, "seed": seed, "commit": commit, "plan": plan,
                  "passed": passed, "exit": code, "only": only}
        if self.population is not None:
            record["flop_list"] = self.flop_list_hash
        with open(os.path.join(run_dir, "result.json.tmp"), "w") as out:
            json.dump(record, out, indent=1)
        os.replace(os.path.join(run_dir, "result.json.tmp"), os.path.join(run_dir, "result.json"))
        return record


def git_commit():
    head = subprocess.run(["git", "rev-parse", "--short=10", "HEAD"], stdout=subprocess.PIPE, text=True).stdout.strip()
    changed = subprocess.run(["git", "status", "--porcelain", "--", "rtl", "dv", "sw"], stdout=subprocess.PIPE,
                             text=True).stdout.strip()
    return head + ("+changes" if changed else "")


def parse_runs(text):
    if ":" in text:
        first, last = (int(v) for v in text.split(":"))
    else:
        first, last = 1, int(text)
    return list(range(first, last + 1))


def read_results(campaign, build, seeds):
    results = {}
    for seed in seeds:
        path = os.path.join(campaign.run_dir(build, seed), "result.json")
        if os.path.exists(path):
            results[seed] = json.load(open(path))
    return results


def run_campaign(campaign, options):
    commit = git_commit()
    campaign.prepare_flops()
    seeds = campaign.seeds(options.runs)
    os.makedirs(campaign.root, exist_ok=True)

    # A folder of runs on another flop list draws other flips for the same seeds
    for build in campaign.builds:
        for record in read_results(campaign, build, seeds).values():
            if record.get("flop_list") != getattr(campaign, "flop_list_hash", None):
                sys.exit(f"{campaign.root} holds runs on another flop list ({record.get('flop_list')}); "
                         "move it away to start the campaign again")
    for build in campaign.builds:
        campaign.make_golden(build)

    with open(os.path.join(campaign.root, "commits.txt"), "a") as out:
        out.write(f"{commit} {' '.join(campaign.builds)} runs {options.runs or compress(seeds)} jobs {options.jobs}\n")
    todo = [(build, seed) for build in campaign.builds for seed in seeds
            if not os.path.exists(os.path.join(campaign.run_dir(build, seed), "result.json"))]
    print(f"campaign {campaign.name} on {commit}: {len(todo)} runs to do, "
          f"{len(seeds) * len(campaign.builds) - len(todo)} already finished, {options.jobs} at a time", flush=True)
    # Runs side by side take one core each (tools/tools.mk)
    if options.jobs > 1:
        os.environ["SIM_SHARED"] = "1"
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = {pool.submit(campaign.one_run, build, seed, commit): (build, seed) for build, seed in todo}
        for done, future in enumerate(concurrent.futures.as_completed(futures), 1):
            build, seed = futures[future]
            record = future.result()
            print(f"[{done}/{len(todo)}] {build} seed {seed}: {'passed' if record['passed'] else 'FAILED'}",
                  flush=True)
        if campaign.name in FLOP_CAMPAIGNS:
            replay_differences(campaign, pool, seeds, commit)
    return summarize(campaign, options, seeds)


# A difference or stop is charged to the flip that was planted last, so every flip of such a run
# up to that one is replayed alone, with every wait of the run kept
def alone_dir(campaign, build, seed, flip):
    return os.path.join(campaign.root, build, f"alone_{seed}_{flip}")


def differing_runs(campaign, build, seeds):
    run_dir = os.path.join(campaign.root, build)
    flips, escapes, _, assertions, hangs = uc2_summary.read_runs(run_dir, seeds, "core")
    last = {}
    for item in escapes + hangs:
        last[item["seed"]] = max(last.get(item["seed"], -1), item["number"])
    # A design assertion is replayed up to the last flip planted before it fired
    for fired in assertions:
        before = [f["number"] for f in fired["flips"] if f["cycle"] <= fired["cycle"]]
        if before:
            last[fired["seed"]] = max(last.get(fired["seed"], -1), before[-1])
    return last


def alone_result(campaign, build, seed, flip):
    """What the flip did alone: a difference, a stop, a design assertion, another failure, a pass,
    or None when not replayed."""
    path = os.path.join(alone_dir(campaign, build, seed, flip), "result.json")
    if not os.path.exists(path):
        return None
    lines = log_lines_at(alone_dir(campaign, build, seed, flip))
    found = []

    # The escape line names the flip in whose window the difference showed, which in a replay
    # alone can be a later flip that was not applied, so only what was seen is kept
    for line in lines:
        if "uc2 escape" in line:
            escape = uc2_summary.ESCAPE.search(line)
            seen = escape.group(8) if escape else line.split(": ", 3)[-1]
            found.append(("difference at the end: " if escape and escape.group(1) else "difference: ") + seen)
            break
    if any("cycle watchdog" in line for line in lines):
        found.append("stop")
    fired = design_assertions(lines)
    if fired:
        found.append("assertion " + ", ".join(fired))
    if found:
        return "; ".join(found)
    record = json.load(open(path))
    if record["passed"]:
        return "passed"
    failure = next((line for line in lines if line.startswith(("ERROR:", "FATAL:"))), None)
    return "failed: " + re.sub(r"^[A-Z]+: \S+:\d+: ", "", failure) if failure else "failed with no error line"


# A sweep run stops flipping at its first difference or stop, so there every flip of the run is
# replayed alone, the later ones to flip their registers at all. The same holds for a run that
# reported fewer flips than it planned, and for a run that failed in its final checks.
def sweep_replays(campaign, build, seeds):
    flips = uc2_summary.read_runs(os.path.join(campaign.root, build), seeds, "core")[0]
    reported = Counter(flip["seed"] for flip in flips)
    differing = differing_runs(campaign, build, seeds)
    last = {}
    for seed, record in read_results(campaign, build, seeds).items():
        if seed in differing or reported[seed] < len(record["plan"]) or not record["passed"]:
            last[seed] = len(record["plan"]) - 1
    return last


def replay_differences(campaign, pool, seeds, commit):
    build = campaign.builds[0]
    last_flips = sweep_replays(campaign, build, seeds) if campaign.name == "sweep" else \
        differing_runs(campaign, build, seeds)
    todo = [(seed, flip) for seed, last in sorted(last_flips.items())
            for flip in range(last + 1)
            if not os.path.exists(os.path.join(alone_dir(campaign, build, seed, flip), "result.json"))]
    if not todo:
        return
    print(f"{len(todo)} flips of runs with a difference, stop, assertion or failure to replay alone", flush=True)
    futures = [pool.submit(campaign.one_run, build, seed, commit, flip, alone_dir(campaign, build, seed, flip))
               for seed, flip in todo]
    for future in concurrent.futures.as_completed(futures):
        future.result()


# Summaries
def commits_line(results):
    commits = Counter(r["commit"] for r in results)
    return "commits: " + ", ".join(f"{c} ({n} runs)" for c, n in sorted(commits.items()))


def summarize(campaign, options, seeds):
    lines = []
    failed = False
    if campaign.population is None:
        campaign.load_population()
    for build in campaign.builds:
        results = read_results(campaign, build, seeds)
        missing = [s for s in seeds if s not in results]
        lines.append(f"{campaign.name} {build}: {len(results)} of {len(seeds)} runs finished")
        if results:
            lines.append(commits_line(results.values()))
        if missing:
            failed = True
            lines.append(f"runs not finished: {compress(missing)}")
        done = [s for s in seeds if s in results]
        if campaign.name == "uc1":
            part, bad = summary_uc1(campaign, build, done)
        elif campaign.name == "uc6":
            part, bad = summary_uc6(campaign, build, done)
        else:
            part, bad = summary_flops(campaign, build, done, options)
        lines += part
        failed = failed or bad
    report = "\n".join(lines)
    print(report)
    with open(os.path.join(campaign.root, "summary.txt"), "w") as out:
        out.write(report + "\n")
    return 1 if failed else 0


def compress(values):
    spans = []
    for value in values:
        if spans and value == spans[-1][1] + 1:
            spans[-1][1] = value
        else:
            spans.append([value, value])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def log_lines(campaign, build, seed):
    path = os.path.join(campaign.run_dir(build, seed), "sim.log")
    return open(path, errors="replace").read().splitlines() if os.path.exists(path) else []


UC1_MEASURE = re.compile(r"^MEASURE uc1: (\d+) flips, (\d+) retried, (\d+) without a flag, (\d+) rolled back or reset")


def summary_uc1(campaign, build, seeds):
    totals = Counter()
    escapes = Counter()
    failed_runs = []
    for seed in seeds:
        lines = log_lines(campaign, build, seed)
        measured = [UC1_MEASURE.match(line) for line in lines if UC1_MEASURE.match(line)]
        if measured:
            flips, retried, masked, rolled = (int(v) for v in measured[0].groups())
            totals.update({"flips": flips, "retried": retried, "masked": masked, "rolled": rolled})
        for line in lines:
            if line.startswith("uc1 escape: "):
                words = line.split()
                escapes[(words[2], " ".join(words[-2:]))] += 1
        if not measured or "TEST PASSED" not in lines or design_assertions(lines):
            failed_runs.append(seed)
    flips = totals["flips"]
    out = [f"MEASURE campaign-uc1 {build}: {flips} flips, {totals['retried']} retried, {totals['masked']} without "
           f"a flag, {totals['rolled']} rolled back or reset, "
           f"{100.0 * (flips - totals['rolled']) / flips if flips else 0:.2f} % without rollback"]
    out += [f"  {count} {unit} {what}" for (unit, what), count in sorted(escapes.items())]
    out.append(f"{build}: {len(failed_runs)} runs failed" + (f" (seeds {compress(failed_runs)})" if failed_runs else ""))
    return out, bool(failed_runs) or not seeds


UC6_UPSETS = re.compile(r"^MEASURE uc6 upsets: (\d+) in all, (\d+) ALU, (\d+) shifter, (\d+) multiplier, (\d+) divider, "
                        r"(\d+) register file, (\d+) core flops; (\d+) retries, (\d+) rollbacks, (\d+) core resets, "
                        r"(\d+) watchdog expiries, (\d+) frames to wheel 0, safe mode (\d+), (\d+) failure exits")
UC6_DEVIATION = re.compile(r"^MEASURE uc6: end attitude ([0-9.]+) deg")
UC6_FIELDS = ("upsets", "ALU", "shifter", "multiplier", "divider", "register file", "core flops", "retries",
              "rollbacks", "core resets", "watchdog expiries", "frames", "safe mode", "failure exits")


def summary_uc6(campaign, build, seeds):
    sums = Counter()
    deviations = []
    failed_runs = []
    for seed in seeds:
        lines = log_lines(campaign, build, seed)
        upsets = [UC6_UPSETS.match(line) for line in lines if UC6_UPSETS.match(line)]
        deviation = [UC6_DEVIATION.match(line) for line in lines if UC6_DEVIATION.match(line)]
        if upsets:
            sums.update(dict(zip(UC6_FIELDS, (int(v) for v in upsets[0].groups()))))
        if deviation:
            deviations.append(float(deviation[0].group(1)))
        if not upsets or not deviation or "TEST PASSED" not in lines or any(line.startswith("ERROR") for line in lines):
            failed_runs.append(seed)
    mean = sum(deviations) / len(deviations) if deviations else 0.0
    worst = max(deviations) if deviations else 0.0
    out = [f"MEASURE campaign-uc6 {build}: {len(deviations)} of {len(seeds)} runs compared, {sums['upsets']} upsets "
           f"({sums['ALU']} ALU, {sums['shifter']} shifter, {sums['multiplier']} multiplier, {sums['divider']} divider, "
           f"{sums['register file']} register file, {sums['core flops']} core flops), {sums['retries']} retries, "
           f"{sums['rollbacks']} rollbacks, {sums['core resets']} core resets, {sums['watchdog expiries']} watchdog "
           f"expiries, {sums['safe mode']} runs in safe mode, {sums['failure exits']} failure exits, end attitude "
           f"mean {mean:.6f} worst {worst:.6f} deg from the fault-free run (target 0.01)",
           f"{build}: {len(failed_runs)} runs failed" + (f" (seeds {compress(failed_runs)})" if failed_runs else "")]
    return out, bool(failed_runs) or not seeds


# Outcomes of a flip whose window holds a core reset
RESET_KINDS = ("core reset", "core reset without an error event", "core reset after a lower class")
SCOREBOARD = re.compile(r"^scoreboard: .* (\d+) core resets, (\d+) errors$")


HEADINGS = {"escapes": "differences", "hangs": "stops"}


def by_unit_flip(flip, escaped, hung, campaign, build):
    """The table columns that one flip counts in."""
    key = (flip["seed"], flip["number"])
    column = "departs" if flip_verdict(flip) not in ("", "core reset", "safe mode") else \
        uc2_summary.column_of(flip["kind"])
    return Counter({"flips": 1, column: 1, "escapes": key in escaped, "hangs": key in hung,
                    "alone": alone_result(campaign, build, flip["seed"], flip["number"]) not in (None, "passed")})


def replayed_flips(campaign, build, seeds, flips):
    """The flips of a sweep run that the run itself never applied, as their replays alone report
    them."""
    applied = {(f["seed"], f["number"]) for f in flips}
    found = []
    for seed, record in read_results(campaign, build, seeds).items():
        for number in range(len(record["plan"])):
            if (seed, number) in applied:
                continue
            for line in log_lines_at(alone_dir(campaign, build, seed, number)):
                match = uc2_summary.FLIP.match(line)
                if match and int(match.group(1)) == number:
                    unit, register, bit, field, cycle, outcome, latency = match.groups()[1:]
                    found_class = uc2_summary.CLASS.search(outcome)
                    found.append({"seed": seed, "number": number, "unit": unit, "register": register,
                                  "bit": int(bit), "field": field, "cycle": int(cycle),
                                  "kind": uc2_summary.outcome_class(outcome) or "unparsed",
                                  "class": found_class.group(1) if found_class else None, "detail": outcome,
                                  "latency": int(latency), "replayed": True})
    return found


def summary_flops(campaign, build, seeds, options):
    run_dir = os.path.join(campaign.root, build)
    flips, escapes, problems, assertions, hangs = uc2_summary.read_runs(run_dir, seeds, "core")
    if campaign.sweep is not None:
        flips += replayed_flips(campaign, build, seeds, flips)
    population = campaign.population
    bits = population.unit_bits()
    by_unit = defaultdict(Counter)
    escaped = {(e["seed"], e["number"]) for e in escapes}
    hung = {(h["seed"], h["number"]) for h in hangs}
    columns = uc2_summary.COLUMNS + ["alone"]
    for flip in flips:
        by_unit[flip["unit"]].update(by_unit_flip(flip, escaped, hung, campaign, build))
    out = [f"flop list {campaign.flop_list_hash}: {population.total} bits in {len(bits)} units",
           "no rewind counts events whose class asks for none, departs counts responses other than the "
           "class asks for, differences are differences on the pins or from the reference model charged to "
           "the flip that the run names, stops are charged in the same way, alone counts flips that give a "
           "difference, stop or design assertion when replayed alone"]

    # The sweep also counts the registers of each unit and those that some flip reached
    registers = campaign.sweep.unit_registers() if campaign.sweep is not None else None
    reached = Counter(unit for unit, _ in {(f["unit"], f["register"]) for f in flips})

    def sweep_counts(unit):
        if registers is None:
            return ""
        return f"{registers[unit]:9d} {reached[unit]:7d} " if unit else \
            f"{sum(registers.values()):9d} {sum(reached.values()):7d} "

    if registers is not None:
        out.append("registers counts one copy of a triplicated register, reached those flipped in a run or alone")
    header = f"{'unit':16s} {'bits':>6s} " + ("registers reached " if registers is not None else "") + \
        f"{'flips':>6s} " + " ".join(f"{HEADINGS.get(c, c):>11s}" for c in columns)
    out.append(header)
    for unit in bits:
        counts = by_unit[unit]
        out.append(f"{unit:16s} {bits[unit]:6d} {sweep_counts(unit)}{counts['flips']:6d} " +
                   " ".join(f"{counts[c]:11d}" for c in columns))
    total = Counter()
    for counts in by_unit.values():
        total.update(counts)
    out.append(f"{'all':16s} {population.total:6d} {sweep_counts(None)}{total['flips']:6d} " +
               " ".join(f"{total[c]:11d}" for c in columns))

    # The cores by module, both cores together
    if campaign.name == "uc2":
        module_bits = Counter()
        for row in population.rows:
            module_bits[uc2_summary.group_of(row["unit"], row["register"], "core")[0]] += row["bits"]
        by_module = defaultdict(Counter)
        for flip in flips:
            module = uc2_summary.group_of(flip["unit"], flip["register"], "core")[0]
            for key in ["flips"] + columns:
                by_module[module][key] += by_unit_flip(flip, escaped, hung, campaign, build)[key]
        out.append("")
        out += uc2_summary.table("module", by_module, module_bits)

    latencies = sorted(f["latency"] for f in flips if f["latency"] >= 0)
    failed = False
    if latencies:
        median, worst = latencies[len(latencies) // 2], latencies[-1]
        out.append(f"MEASURE campaign-{campaign.name}: {len(flips)} flips in {len(seeds)} runs, "
                   f"{sum(1 for f in flips if f['kind'] != 'no error event')} with an error event, {len(latencies)} "
                   f"recoveries, latency median {median} worst {worst} cycles, {len(escapes)} differences, "
                   f"{len(hangs)} stops")
        if campaign.name == "uc2" and (median >= uc2_summary.MEDIAN_TARGET or worst >= uc2_summary.WORST_TARGET):
            failed = True
    else:
        out.append(f"MEASURE campaign-{campaign.name}: {len(flips)} flips in {len(seeds)} runs, no recovery measured, "
                   f"{len(escapes)} differences, {len(hangs)} stops")
        failed = campaign.name == "uc2"
    if len(flips) < options.min_flips:
        out.append(f"only {len(flips)} flips, at least {options.min_flips} wanted")
        failed = True

    # Every difference, stop, core reset, departure and design assertion with the command that
    # replays its flip alone
    def replay(seed, number):
        return replay_command(campaign, seed, number)

    def alone(seed, number):
        found = []
        for flip in range(number + 1):
            result = alone_result(campaign, build, seed, flip)
            if result is None:
                return "    not yet replayed alone"
            if result != "passed":
                name = next((f"{f['unit']} {f['register']} bit {f['bit']}" for f in flips
                             if f["seed"] == seed and f["number"] == flip), "")
                found.append(f"    flip {flip} ({name}) alone: {result}; {replay(seed, flip)}")
        return "\n".join(found) if found else f"    no flip up to {number} alone gives a difference, stop or assertion"

    bad_seeds = set()
    for e in escapes:
        late = " (after the last window, charged to the last flip)" if e["late"] else ""
        out.append(f"difference: seed {e['seed']} flip {e['number']} {e['unit']} {e['register']} bit {e['bit']} "
                   f"field {e['field']} cycle {e['cycle']}{late}: {e['seen']}")
        out.append(alone(e["seed"], e["number"]))
        bad_seeds.add(e["seed"])
    for h in hangs:
        out.append(f"stop: seed {h['seed']} flip {h['number']} {h['unit']} {h['register']} bit {h['bit']} "
                   f"cycle {h['cycle']} ({h['kind']})")
        out.append(alone(h["seed"], h["number"]))
        bad_seeds.add(h["seed"])
    for f in flips:
        verdict = flip_verdict(f)
        if verdict:
            out.append(f"{'core reset' if verdict == 'core reset' else 'departs'}: seed {f['seed']} flip {f['number']} "
                       f"{f['unit']} {f['register']} bit {f['bit']} field {f['field']} cycle {f['cycle']}: "
                       f"{f['detail']}" + ("" if verdict in ("core reset", "safe mode") else f" ({verdict})") +
                       f"; {replay(f['seed'], f['number'])}")
            bad_seeds.add(f["seed"])
    copies = tmr_copies(FLOP_TABLE)
    tmr_hits = tmr_counted = tmr_read = 0
    for seed in seeds:
        run_flips = [f for f in flips if f["seed"] == seed and not f.get("replayed")]
        hits, count, departs = tmr_verdict(log_lines(campaign, build, seed), run_flips, copies)
        tmr_hits += hits
        if count is not None:
            tmr_read += 1
            tmr_counted += count
        if departs:
            out.append(f"triplication reports: seed {seed}: {departs}")
            bad_seeds.add(seed)
    out.append(f"MEASURE campaign-{campaign.name} triplication reports: {tmr_hits} flips of triplicated copies, "
               f"TMR_CORRECTIONS read in {tmr_read} of {len(seeds)} runs, {tmr_counted} counted")
    for seed in seeds:
        resets = [int(m.group(1)) for m in map(SCOREBOARD.match, log_lines(campaign, build, seed)) if m]
        in_window = sum(1 for f in flips if f["seed"] == seed and f["kind"] in RESET_KINDS and not f.get("replayed"))
        if resets and resets[0] > in_window:
            out.append(f"core reset outside every flip's window: seed {seed} ({resets[0]} in the run)")
            bad_seeds.add(seed)

    # An assertion that keeps firing is given once, at its first cycle, with its count
    first = {}
    for a in assertions:
        key = (a["seed"], a["name"])
        if key in first:
            first[key]["count"] += 1
        else:
            first[key] = dict(a, count=1)
    for a in first.values():
        before = [f for f in a["flips"] if f["cycle"] <= a["cycle"]]
        last = before[-1] if before else None
        where = (f"{a['cycle'] - last['cycle']} cycles after flip {last['number']} {last['unit']} {last['register']} "
                 f"bit {last['bit']}") if last else "before any flip"
        times = f", {a['count']} times" if a["count"] > 1 else ""
        out.append(f"assertion {a['name']} at cycle {a['cycle']} of seed {a['seed']}{times}, {where}")
        if last:
            out.append(alone(a["seed"], last["number"]))
        bad_seeds.add(a["seed"])
    for seed, problem in problems:
        out.append(f"run {seed}: {problem}")
        bad_seeds.add(seed)
    for seed in seeds:
        path = os.path.join(campaign.run_dir(build, seed), "result.json")
        if not os.path.exists(path) or not json.load(open(path))["passed"]:
            bad_seeds.add(seed)
    failed_runs = sorted(s for s in bad_seeds if s in seeds)
    out.append(f"{len(failed_runs)} of {len(seeds)} runs failed" +
               (f" (seeds {compress(failed_runs)})" if failed_runs else ""))
    if campaign.sweep is not None:
        part, incomplete = sweep_flops(campaign, build, seeds, flips, escaped, hung, assertions)
        out += part
        failed = failed or incomplete
    return out, failed or bool(failed_runs) or not seeds


def replay_command(campaign, seed, number):
    later = f" SWEEP_PASS={campaign.sweep_pass}" if campaign.sweep_pass > 1 else ""
    return f"make campaign-replay CAMPAIGN={campaign.name}{later} SEED={seed} FLIP={number}"


def sweep_flops(campaign, build, seeds, flips, escaped, hung, assertions):
    """Each flop of the sweep that fails the pass, with what it did in its run and alone, and
    every planned register that no flip reached."""
    out = []
    cleared = []
    failing = 0

    # A design assertion of a run is charged to the last flip planted before it fired
    asserted = defaultdict(list)
    for fired in assertions:
        before = [f["number"] for f in fired["flips"] if f["cycle"] <= fired["cycle"]]
        name = fired["name"].split(".")[-1]
        if before and name not in asserted[(fired["seed"], before[-1])]:
            asserted[(fired["seed"], before[-1])].append(name)
    for flip in sorted(flips, key=lambda f: (f["unit"], f["register"], f["seed"], f["number"])):
        seen = []
        key = (flip["seed"], flip["number"])
        if key in escaped:
            seen.append("difference in the run")
        if key in hung:
            seen.append("stop in the run")
        if key in asserted:
            seen.append(f"assertion {', '.join(asserted[key])} in the run")
        verdict = flip_verdict(flip)
        if verdict:
            seen.append(verdict + (" alone" if flip.get("replayed") else " in the run"))
        alone = alone_result(campaign, build, *key)
        if alone not in (None, "passed"):
            seen.append(f"alone {alone}")
        if alone is None and (key in escaped or key in hung or key in asserted):
            seen.append("not yet replayed alone")
        if flip["kind"] == "unparsed":
            seen.append(f"unparsed outcome {flip['detail']}")
        if not seen:
            continue
        line = f"{flip['unit']} {flip['register']} bit {flip['bit']} field {flip['field']}, cycle {flip['cycle']}: " + \
            "; ".join(seen) + "; " + replay_command(campaign, flip["seed"], flip["number"])

        # A difference charged in the run that the flip does not give alone came from an earlier flip
        if alone == "passed" and not verdict and flip["kind"] != "unparsed":
            cleared.append("passes alone: " + line)
        else:
            failing += 1
            out.append("flop " + line)
    out += cleared
    reached = {(f["unit"], f["register"]) for f in flips}
    planned = [key for seed in seeds for key, _ in campaign.sweep.of_seed(seed)]
    missed = [key for key in planned if key not in reached]
    out.insert(0, f"MEASURE campaign-sweep registers: {len(planned) - len(missed)} of {len(planned)} planned "
                  f"registers flipped ({len(campaign.sweep.registers)} in the sweep), {failing} flops fail the pass")
    for unit, register in missed:
        out.append(f"not flipped: {unit} {register}")
    unparsed = any(f["kind"] == "unparsed" for f in flips)
    return out, bool(missed) or unparsed or failing > 0


def replay_seed(campaign, options):
    build = options.build or campaign.builds[0]
    campaign.load_population()
    commit = git_commit()
    campaign.make_golden(build)
    name = f"{build}_{options.seed}" + ("" if options.flip is None else f"_flip{options.flip}")
    run_dir = os.path.join(campaign.root, "replay", name)
    record = campaign.one_run(build, options.seed, commit, only=options.flip, run_dir=run_dir)

    # The campaign run of the seed, where there is one, must have planned the same flips
    earlier = os.path.join(campaign.run_dir(build, options.seed), "result.json")
    if os.path.exists(earlier):
        before = json.load(open(earlier))
        same = before["plan"] == record["plan"]
        print(f"plan of seed {options.seed}: {'the same as' if same else 'NOT the same as'} in the campaign run "
              f"on {before['commit']}")
    for line in log_lines_at(run_dir):
        if line.startswith(("MEASURE", "uc1 flip", "uc6 upset", "uc2 flip", "TEST ")) or "escape" in line:
            print(line)
    print(f"log: {os.path.join(run_dir, 'sim.log')}")
    return 0 if record["passed"] else 1


def log_lines_at(run_dir):
    path = os.path.join(run_dir, "sim.log")
    return open(path, errors="replace").read().splitlines() if os.path.exists(path) else []


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("action", choices=["run", "summary", "replay", "plan"])
    parser.add_argument("campaign", choices=["uc1", "uc2", "block", "sweep", "uc6"])
    parser.add_argument("--build-dir", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--runs", help="last seed, or first:last (default 1, every run of the sweep)")
    parser.add_argument("--builds", type=lambda text: text.split(), default=None)
    parser.add_argument("--min-flips", type=int, default=0)
    parser.add_argument("--extra", default="", help="more plusargs of the use-case-6 runs")
    parser.add_argument("--pass", dest="sweep_pass", type=int, default=1,
                        help="pass of the sweep, each drawing other bits of the same registers")
    parser.add_argument("--seed", type=int)
    parser.add_argument("--flip", type=int, help="replay this flip alone")
    parser.add_argument("--build")
    options = parser.parse_args()

    campaign = Campaign(options.campaign, options)
    if options.action == "run":
        sys.exit(run_campaign(campaign, options))
    if options.action == "summary":
        campaign.load_population()
        sys.exit(summarize(campaign, options, campaign.seeds(options.runs)))
    if options.seed is None:
        sys.exit("--seed is needed")
    if options.action == "plan":
        build = options.build or campaign.builds[0]
        if build not in campaign.builds:
            sys.exit(f"campaign {campaign.name} has no build {build}")
        campaign.load_population()
        print("\n".join(campaign.plan(build, options.seed)))
        return
    sys.exit(replay_seed(campaign, options))


if __name__ == "__main__":
    main()
