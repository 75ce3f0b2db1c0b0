#!/usr/bin/env python3
"""Stuck-at fault simulation of the ALU, shifter, multiplier and divider netlists with kyupy."""

import argparse
import multiprocessing
import re
import sys

import numpy as np
from kyupy import logic_sim, verilog
from kyupy.techlib import TechLib

W = 32
RES_W = 2
WORD_MASK = (1 << W) - 1
REQUIRED_RATIO = 0.97

# Codes of dor_core_pkg. A mismatch with the RTL shows up as a failed fault-free check.
ALU_OPS = {"add": 0b0000, "sub": 0b0011, "xor": 0b0101, "or": 0b0110, "and": 0b1001,
           "slt": 0b1010, "sltu": 0b1100, "pass_b": 0b1111}
SHIFT_OPS = {"sll": 0b000, "srl": 0b101, "sra": 0b110}
MUL_OPS = {"mul": 0b000, "mulh": 0b101, "mulhsu": 0b110, "mulhu": 0b011}
DIV_OPS = {"div": 0b000, "divu": 0b101, "rem": 0b110, "remu": 0b011}

# The divider answers 20 cycles after its start; a faulty one gets twice that
DIV_CYCLES = 40


# Liberty cells as kyupy primitives


def block_at(text, open_brace):
    depth = 0
    for pos in range(open_brace, len(text)):
        if text[pos] == "{":
            depth += 1
        elif text[pos] == "}":
            depth -= 1
            if depth == 0:
                return text[open_brace + 1 : pos]
    raise ValueError("unbalanced braces in the Liberty file")


def groups(body, kind):
    pattern = re.compile(r"\b%s\s*\(\s*\"?([\w,\s]+?)\"?\s*\)\s*\{" % kind)
    return [(m.group(1), block_at(body, m.end() - 1)) for m in pattern.finditer(body)]


def attribute(body, name):
    found = re.search(r"\b%s\s*:\s*\"?([^\";]*)\"?\s*;" % name, body)
    return found.group(1).strip() if found else None


def tokenize(expression):
    return re.findall(r"[A-Za-z_][\w]*|[01]|[!'*&+|^()]", expression)


class Expression:
    """Recursive descent over a Liberty function: ! and ' bind tightest, then ^, * and +."""

    def __init__(self, text):
        self.tokens = tokenize(text)
        self.pos = 0

    def peek(self):
        return self.tokens[self.pos] if self.pos < len(self.tokens) else None

    def take(self):
        token = self.peek()
        self.pos += 1
        return token

    def parse(self):
        tree = self.sum()
        if self.peek() is not None:
            raise ValueError("trailing token %r" % self.peek())
        return tree

    def sum(self):
        tree = self.product()
        while self.peek() in ("+", "|"):
            self.take()
            tree = ("OR2", tree, self.product())
        return tree

    def product(self):
        tree = self.xor()
        while self.peek() in ("*", "&"):
            self.take()
            tree = ("AND2", tree, self.xor())
        return tree

    def xor(self):
        tree = self.unary()
        while self.peek() == "^":
            self.take()
            tree = ("XOR2", tree, self.unary())
        return tree

    def unary(self):
        if self.peek() == "!":
            self.take()
            return ("INV1", self.unary())
        tree = self.primary()
        while self.peek() == "'":
            self.take()
            tree = ("INV1", tree)
        return tree

    def primary(self):
        token = self.take()
        if token == "(":
            tree = self.sum()
            if self.take() != ")":
                raise ValueError("missing )")
            return tree
        if token == "0":
            return ("__const0__",)
        if token == "1":
            return ("__const1__",)
        if token is None or not re.match(r"[A-Za-z_]", token):
            raise ValueError("unexpected token %r" % token)
        return token


def emit(tree, target, lines, counter):
    """Writes bench assignments for tree, the last one driving target."""
    if isinstance(tree, str):
        lines.append("%s=BUF1(%s)" % (target, tree))
        return
    operands = []
    for operand in tree[1:]:
        if isinstance(operand, str):
            operands.append(operand)
        else:
            counter[0] += 1
            name = "n%d" % counter[0]
            emit(operand, name, lines, counter)
            operands.append(name)
    lines.append("%s=%s(%s)" % (target, tree[0], ",".join(operands)))


def cell_bench(name, body):
    pins = {}
    for pin_name, pin_body in groups(body, "pin"):
        pins[pin_name.strip()] = (attribute(pin_body, "direction"), attribute(pin_body, "function"))
    inputs = [p for p, (d, _) in pins.items() if d == "input"]
    outputs = [p for p, (d, _) in pins.items() if d == "output"]
    if groups(body, "latch") or groups(body, "statetable"):
        raise ValueError("cell %s holds a latch, which the fault model does not cover" % name)
    flops = groups(body, "ff")
    lines = []
    counter = [0]
    done = set()
    if flops:
        names, ff_body = flops[0]
        state_q, state_qn = [n.strip() for n in names.split(",")]
        next_state = "(%s)" % attribute(ff_body, "next_state")
        clear = attribute(ff_body, "clear")
        preset = attribute(ff_body, "preset")
        if clear:
            next_state = "(%s*!(%s))" % (next_state, clear)
        if preset:
            next_state = "(%s+(%s))" % (next_state, preset)
        emit(Expression(next_state).parse(), "dnext", lines, counter)
        # The flop drives its Q pin itself, so that it stands for the cell in the circuit
        q_pins = [p for p in outputs if pins[p][1] == state_q]
        q_name = q_pins[0] if q_pins else state_q
        lines.append("%s=DFF(dnext,%s)" % (q_name, attribute(ff_body, "clocked_on")))
        done.add(q_name)
        for pin in outputs:
            if pins[pin][1] == state_qn:
                lines.append("%s=INV1(%s)" % (pin, q_name))
                done.add(pin)
            elif pins[pin][1] == state_q and pin != q_name:
                lines.append("%s=BUF1(%s)" % (pin, q_name))
                done.add(pin)
        outputs.sort(key=lambda p: p != q_name)
    for pin in outputs:
        if pin in done:
            continue
        function = pins[pin][1]
        if function is None:
            raise ValueError("output %s of %s has no function" % (pin, name))
        emit(Expression(function).parse(), pin, lines, counter)
    header = "%s input(%s) output(%s)" % (name, ",".join(inputs), ",".join(outputs))
    return header + " " + " ".join(lines) + " ;"


def techlib_for(liberty_path, cell_names):
    with open(liberty_path) as handle:
        text = handle.read()
    entries = []
    for cell_name, body in groups(text, "cell"):
        if cell_name in cell_names:
            entries.append(cell_bench(cell_name, body))
    missing = set(cell_names) - {entry.split()[0] for entry in entries}
    if missing:
        raise ValueError("cells not in the Liberty file: %s" % ", ".join(sorted(missing)))
    return TechLib("\n".join(entries) + "\n")


def load_netlist(path, liberty_path):
    with open(path) as handle:
        text = handle.read()
    cell_names = set(re.findall(r"^\s*(sg13g2_\w+)\s", text, re.M))
    tlib = techlib_for(liberty_path, cell_names)
    # The parser takes no $ in a plain identifier, so rename those (escaped names keep theirs)
    text = re.sub(r"(?<![\\\w$])([A-Za-z_]\w*\$[\w$]*)", lambda m: m.group(1).replace("$", "_"), text)
    circuit = verilog.parse(text, tlib=tlib)
    cells = [n for n in circuit.nodes if n.kind in tlib.cells]
    fault_lines = []
    for node in cells:
        for line in node.outs:
            if line is not None:
                fault_lines.append((node.name, line.index))
    circuit.resolve_tlib_cells(tlib)
    return circuit, fault_lines, len(cells)


# Reference models from the RISC-V definitions


def to_signed(value):
    return value - (1 << W) if value >> (W - 1) else value


def alu_reference(op, a, b):
    diff = (a - b) & WORD_MASK
    lt = int(to_signed(a) < to_signed(b))
    ltu = int(a < b)
    results = {
        ALU_OPS["add"]: (a + b) & WORD_MASK,
        ALU_OPS["sub"]: diff,
        ALU_OPS["xor"]: a ^ b,
        ALU_OPS["or"]: a | b,
        ALU_OPS["and"]: a & b,
        ALU_OPS["slt"]: lt,
        ALU_OPS["sltu"]: ltu,
        ALU_OPS["pass_b"]: b,
    }
    cmp_bits = (int(a == b) << 2) | (lt << 1) | ltu
    return results[op], cmp_bits


def shift_reference(op, a, amount):
    if op == SHIFT_OPS["sll"]:
        return (a << amount) & WORD_MASK
    if op == SHIFT_OPS["srl"]:
        return a >> amount
    return (to_signed(a) >> amount) & WORD_MASK


def mul_reference(op, a, b):
    signed_a = to_signed(a) if op in (MUL_OPS["mulh"], MUL_OPS["mulhsu"]) else a
    signed_b = to_signed(b) if op == MUL_OPS["mulh"] else b
    product = (signed_a * signed_b) & ((1 << (2 * W)) - 1)
    return product & WORD_MASK if op == MUL_OPS["mul"] else product >> W


def div_reference(op, a, b):
    signed = op in (DIV_OPS["div"], DIV_OPS["rem"])
    remainder = op in (DIV_OPS["rem"], DIV_OPS["remu"])
    n = to_signed(a) if signed else a
    d = to_signed(b) if signed else b
    if d == 0:
        return a if remainder else WORD_MASK
    if signed and n == -(1 << (W - 1)) and d == -1:
        return 0 if remainder else a
    quotient = abs(n) // abs(d)
    if (n < 0) != (d < 0):
        quotient = -quotient
    value = n - quotient * d if remainder else quotient
    return value & WORD_MASK


def word(value):
    return (value << RES_W) | (value % 3)


# Bit-parallel stimulus and response


class Harness:
    """One kyupy simulation of every trace vector at once, with a fault on one line or port."""

    def __init__(self, circuit, vectors):
        self.circuit = circuit
        self.count = len(vectors)
        self.sim = logic_sim.LogicSim(circuit, sims=self.count, m=2, strip_forks=True)
        self.ports = {}
        for position, node in enumerate(circuit.io_nodes):
            self.ports[node.name] = position
        self.state = list(range(len(circuit.io_nodes), len(circuit.s_nodes)))
        self.nbytes = self.sim.s.shape[-1]
        self.packed = {}

    def pack(self, bits):
        packed = np.packbits(np.asarray(bits, dtype=np.uint8), bitorder="little")
        out = np.zeros(self.nbytes, dtype=np.uint8)
        out[: len(packed)] = packed
        return out

    def unpack(self, packed):
        return np.unpackbits(packed, bitorder="little")[: self.count].astype(bool)

    def set_bus(self, name, width, values):
        # Stimulus is packed once per list of values, since it is applied for every fault
        cached = self.packed.get((name, id(values)))
        if cached is None:
            numbers = np.asarray([int(v) for v in values], dtype=np.uint64)
            rows = []
            for bit in range(width):
                port = "%s[%d]" % (name, bit) if width > 1 else name
                if port not in self.ports:
                    raise KeyError("netlist has no port %s" % port)
                bits = ((numbers >> np.uint64(bit)) & np.uint64(1)).astype(np.uint8)
                rows.append((self.ports[port], self.pack(bits)))
            cached = (values, rows)
            self.packed[(name, id(values))] = cached
        for position, packed in cached[1]:
            self.sim.s[0, position, 0] = packed

    def set_port(self, name, bits):
        if name not in self.ports:
            raise KeyError("netlist has no port %s" % name)
        self.sim.s[0, self.ports[name], 0] = self.pack(bits)

    def get_bus(self, name, width):
        values = np.zeros(self.count, dtype=np.uint64)
        for bit in range(width):
            port = "%s[%d]" % (name, bit) if width > 1 else name
            values |= self.unpack(self.sim.s[1, self.ports[port], 0]).astype(np.uint64) << np.uint64(bit)
        return values

    def propagate(self, fault):
        line, model = fault if fault is not None else (-1, 0)
        self.sim.s_to_c()
        if line >= 0:
            mask = np.full(self.nbytes, 255, dtype=np.uint8)
            self.sim.c_prop(fault_line=line, fault_mask=mask, fault_model=model)
        else:
            self.sim.c_prop()
        self.sim.c_to_s()


class CombRun:
    """Combinational unit: every vector in one pass. Ports are (name, width, vector field)."""

    def __init__(self, circuit, vectors, ports, has_cmp):
        self.harness = Harness(circuit, vectors)
        self.ports = ports
        self.has_cmp = has_cmp
        self.stimulus = {name: [encode(v) for v in vectors] for name, _, encode in ports}

    def apply(self, forced_port=None):
        for name, width, _ in self.ports:
            self.harness.set_bus(name, width, self.stimulus[name])
        if forced_port is not None:
            port, value = forced_port
            self.harness.set_port(port, [value] * self.harness.count)

    def run(self, fault=None, forced_port=None):
        self.apply(forced_port)
        self.harness.propagate(fault)
        count = self.harness.count
        return {
            "result": self.harness.get_bus("result_o", W + RES_W),
            "cmp": self.harness.get_bus("cmp_o", 3) if self.has_cmp else np.zeros(count, dtype=np.uint64),
            "err": self.harness.get_bus("err_o", 1),
            "valid": np.ones(count, dtype=bool),
        }


def alu_run(circuit, vectors):
    ports = (("op_i", 4, lambda v: v[0]), ("a_i", W + RES_W, lambda v: word(v[1])),
             ("b_i", W + RES_W, lambda v: word(v[2])))
    return CombRun(circuit, vectors, ports, True)


def shift_run(circuit, vectors):
    ports = (("op_i", 3, lambda v: v[0]), ("a_i", W + RES_W, lambda v: word(v[1])),
             ("shamt_i", 5, lambda v: v[2]))
    return CombRun(circuit, vectors, ports, False)


class SeqRun:
    """Clocked unit. The stage registers are pseudo inputs and outputs of the netlist, so one
    cycle is one pass that loads the state, applies the inputs and reads the next state."""

    widths = {"a_i": W + RES_W, "b_i": W + RES_W, "op_i": 3}

    def __init__(self, circuit, vectors):
        self.harness = Harness(circuit, vectors)
        self.count = len(vectors)

    def set_inputs(self, values, forced_port):
        for name, bits in values.items():
            self.harness.set_bus(name, self.widths.get(name, 1), bits)
        if forced_port is not None:
            port, value = forced_port
            self.harness.set_port(port, [value] * self.count)

    def cycle(self, values, state, fault, forced_port):
        sim = self.harness.sim
        self.set_inputs(values, forced_port)
        if state is not None:
            sim.s[0, self.harness.state, 0] = self.pack_state(state)
        self.harness.propagate(fault)
        return self.unpack_state(sim.s[1, self.harness.state, 0])

    def pack_state(self, state):
        packed = np.packbits(state.astype(np.uint8), axis=-1, bitorder="little")
        out = np.zeros((state.shape[0], self.harness.nbytes), dtype=np.uint8)
        out[:, : packed.shape[-1]] = packed
        return out

    def unpack_state(self, packed):
        return np.unpackbits(packed, axis=-1, bitorder="little")[:, : self.count].astype(bool)

    def operands(self, vectors):
        return {
            "op_i": [v[0] for v in vectors],
            "a_i": [word(v[1]) for v in vectors],
            "b_i": [word(v[2]) for v in vectors],
            "rst_ni": [1] * len(vectors),
            "clk_i": [0] * len(vectors),
        }


class MulRun(SeqRun):
    """Two cycles per vector: the first loads the stage registers from the operands on top of
    the fault-free state of the previous vector, the second reads the product stage."""

    def __init__(self, circuit, vectors):
        super().__init__(circuit, vectors)
        count = len(vectors)
        self.load = dict(self.operands(vectors), valid_i=[1] * count, hold_i=[0] * count,
                         flush_i=[0] * count)
        self.drain = dict(self.load, valid_i=[0] * count)
        self.previous_state = None
        good = self.cycle(self.load, None, None, None)
        # Shift the fault-free stage state by one vector: vector k starts from vector k-1
        self.previous_state = np.roll(good, 1, axis=-1)
        self.previous_state[:, 0] = 0

    def run(self, fault=None, forced_port=None):
        loaded = self.cycle(self.load, self.previous_state, fault, forced_port)
        self.cycle(self.drain, loaded, fault, forced_port)
        return {
            "result": self.harness.get_bus("result_o", W + RES_W),
            "cmp": np.zeros(self.count, dtype=np.uint64),
            "err": self.harness.get_bus("err_o", 1),
            "valid": self.harness.get_bus("valid_o", 1).astype(bool),
        }


class DivRun(SeqRun):
    """From the reset state, start_i in the first cycle with the operands held, as the core
    holds them, then cycles until done_o. Each vector is read in its first done cycle; a vector
    that never sees done_o within DIV_CYCLES counts as a hang."""

    def __init__(self, circuit, vectors):
        super().__init__(circuit, vectors)
        count = len(vectors)
        self.start = dict(self.operands(vectors), start_i=[1] * count, flush_i=[0] * count)
        self.step = dict(self.start, start_i=[0] * count)
        self.state_width = len(self.harness.state)

    def run(self, fault=None, forced_port=None):
        state = np.zeros((self.state_width, self.count), dtype=bool)
        result = np.zeros(self.count, dtype=np.uint64)
        err = np.zeros(self.count, dtype=np.uint64)
        done = np.zeros(self.count, dtype=bool)
        for cycle in range(DIV_CYCLES):
            state = self.cycle(self.start if cycle == 0 else self.step, state, fault, forced_port)
            now = self.harness.get_bus("done_o", 1).astype(bool) & ~done
            if now.any():
                result[now] = self.harness.get_bus("result_o", W + RES_W)[now]
                err[now] = self.harness.get_bus("err_o", 1)[now]
                done |= now
            if done.all():
                break
        return {"result": result, "cmp": np.zeros(self.count, dtype=np.uint64), "err": err,
                "valid": np.ones(self.count, dtype=bool), "hang": ~done}


RUNNERS = {"alu": alu_run, "shift": shift_run, "mul": MulRun, "div": DivRun}


# Fault classification

_worker = {}


def init_worker(unit, netlist, liberty, vectors):
    circuit, _, _ = load_netlist(netlist, liberty)
    run = RUNNERS[unit](circuit, vectors)
    _worker["run"] = run
    _worker["good"] = run.run()


def residue_off(results):
    return (results & np.uint64(3)) != ((results >> np.uint64(RES_W)) % np.uint64(3))


def classify(fault):
    """A wrong value counts as flagged before commit when the unit raises err_o on it or when
    its residue does not match it, which the writeback result check flags before the value is
    written. A hang has no value to check."""
    kind, site, value = fault
    run = _worker["run"]
    good = _worker["good"]
    if kind == "line":
        seen = run.run(fault=(site, value))
    else:
        seen = run.run(forced_port=(site, value))
    observed = good["valid"]
    hang = seen.get("hang", np.zeros(len(observed), dtype=bool)) & observed
    shift = np.uint64(RES_W)
    value_diff = ((seen["result"] >> shift) != (good["result"] >> shift)) & observed & ~hang
    other_diff = ((seen["result"] != good["result"]) | (seen["cmp"] != good["cmp"])) & observed
    own = value_diff & (seen["err"] == 1)
    flagged = value_diff & ((seen["err"] == 1) | residue_off(seen["result"]))
    return {
        "visible": bool(value_diff.any() or hang.any()),
        "own": bool(own.any()),
        "flagged": bool(flagged.any()),
        "every": bool(value_diff.any() and (flagged == value_diff).all() and not hang.any()),
        "hang": bool(hang.any()),
        "other_only": bool(other_diff.any() and not value_diff.any() and not hang.any()),
        "false_alarm": bool(((seen["err"] == 1) & ~value_diff & observed & ~hang).any()),
    }


def fault_list(circuit, fault_lines):
    faults = []
    for _, line in fault_lines:
        faults += [("line", line, 0), ("line", line, 1)]
    for node in circuit.io_nodes:
        if len(node.ins) == 0 and node.name not in ("clk_i",):
            faults += [("port", node.name, 0), ("port", node.name, 1)]
    return faults


def expected_result(unit, vector):
    op, a, b = vector
    if unit == "alu":
        return alu_reference(op, a, b)
    if unit == "shift":
        return shift_reference(op, a, b), 0
    if unit == "mul":
        return mul_reference(op, a, b), 0
    return div_reference(op, a, b), 0


def check_fault_free(unit, run, vectors):
    good = run.run()
    errors = 0
    for index, vector in enumerate(vectors):
        value, cmp_bits = expected_result(unit, vector)
        expected = word(value)
        ok = good["result"][index] == expected and good["cmp"][index] == cmp_bits
        ok = ok and good["valid"][index] and good["err"][index] == 0
        ok = ok and not good.get("hang", np.zeros(len(vectors), dtype=bool))[index]
        if not ok:
            errors += 1
            if errors <= 5:
                print(
                    "ERROR: %s fault-free op %d a %08x b %08x: result %09x err %d, expected %09x"
                    % (unit, vector[0], vector[1], vector[2], int(good["result"][index]),
                       int(good["err"][index]), expected)
                )
    return errors


def simulate(unit, netlist, liberty, vectors, jobs):
    circuit, fault_lines, cell_count = load_netlist(netlist, liberty)
    run = RUNNERS[unit](circuit, vectors)
    if check_fault_free(unit, run, vectors):
        raise SystemExit("FAILED: the fault-free %s netlist does not match the reference" % unit)
    faults = fault_list(circuit, fault_lines)
    with multiprocessing.Pool(
        jobs, initializer=init_worker, initargs=(unit, netlist, liberty, vectors)
    ) as pool:
        outcomes = pool.map(classify, faults, chunksize=16)
    summary = {"cells": cell_count, "faults": len(faults)}
    for key in ("visible", "own", "flagged", "every", "hang", "other_only", "false_alarm"):
        summary[key] = sum(o[key] for o in outcomes)
    summary["unflagged"] = [
        "%s %s sa%d%s" % (kind, describe(fault_lines, kind, site), value,
                          " (hang)" if o["hang"] else "")
        for (kind, site, value), o in zip(faults, outcomes)
        if o["visible"] and not o["flagged"]
    ]
    return summary


def describe(fault_lines, kind, site):
    if kind == "port":
        return site
    for name, line in fault_lines:
        if line == site:
            return name
    return str(site)


# Trace


def read_trace(path):
    units = {"alu": [], "mul": [], "shift": [], "div": []}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 4 or fields[0] not in units:
                raise ValueError("bad trace line: %r" % line)
            units[fields[0]].append((int(fields[1]), int(fields[2], 16), int(fields[3], 16)))
    return units


def unique(vectors):
    return list(dict.fromkeys(vectors))


def every_form(vectors, forms):
    """Every form of a unit over the distinct operand pairs that the trace gave it, so forms
    that the program never uses are simulated on its operands too."""
    pairs = unique((a, b) for _, a, b in vectors)
    return [(op, a, b) for op in sorted(forms.values()) for a, b in pairs]


UNITS = (
    ("alu", "ALU", None),
    ("shift", "shifter", SHIFT_OPS),
    ("mul", "multiplier", MUL_OPS),
    ("div", "divider", DIV_OPS),
)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--liberty", required=True)
    parser.add_argument("--alu", required=True)
    parser.add_argument("--shift", required=True)
    parser.add_argument("--mul", required=True)
    parser.add_argument("--div", required=True)
    parser.add_argument("--trace", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--report", required=True)
    parser.add_argument("--units", default="alu,shift,mul,div",
                        help="comma-separated subset of alu, shift, mul and div")
    args = parser.parse_args()

    trace = read_trace(args.trace)
    netlists = {"alu": args.alu, "shift": args.shift, "mul": args.mul, "div": args.div}
    failed = False
    report = []
    chosen = args.units.split(",")
    for unit, title, forms in UNITS:
        if unit not in chosen:
            continue
        if not trace[unit]:
            raise SystemExit("FAILED: the trace holds no %s operations" % title)
        vectors = unique(trace[unit]) if forms is None else every_form(trace[unit], forms)
        summary = simulate(unit, netlists[unit], args.liberty, vectors, args.jobs)
        visible = summary["visible"]
        ratio = summary["flagged"] / visible if visible else 0.0
        own = summary["own"] / visible if visible else 0.0
        every = summary["every"] / visible if visible else 0.0
        print(
            "MEASURE uc7: %s %d cells, %d trace operations, %d vectors, %d stuck-at faults, "
            "%d output-visible, %d flagged before commit, ratio %.2f%% (required %.0f%%)"
            % (title, summary["cells"], len(trace[unit]), len(vectors), summary["faults"],
               visible, summary["flagged"], 100 * ratio, 100 * REQUIRED_RATIO)
        )
        print(
            "MEASURE uc7: %s by its own err_o alone %.2f%%, every wrong value flagged %.2f%%, "
            "%d hang, %d change only the residue bits or compares, %d raise err_o on a correct value"
            % (title, 100 * own, 100 * every, summary["hang"], summary["other_only"],
               summary["false_alarm"])
        )
        report.append("%s: %r" % (title, {k: v for k, v in summary.items() if k != "unflagged"}))
        report += ["  unflagged %s" % name for name in summary["unflagged"]]
        if visible == 0 or ratio < REQUIRED_RATIO:
            failed = True
    with open(args.report, "w") as handle:
        handle.write("\n".join(report) + "\n")
    if failed:
        print("FAILED: use case 7, flagged ratio below %.0f%%" % (100 * REQUIRED_RATIO))
        return 1
    print("use case 7 passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
