#!/usr/bin/env python3
"""Stuck-at fault simulation of the ALU and multiplier netlists with kyupy."""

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

ALU_OPS = {"add": 0, "sub": 1, "xor": 2, "or": 3, "and": 4, "slt": 5, "sltu": 6, "pass_b": 7}
MUL_OPS = {"mul": 0, "mulh": 1, "mulhsu": 2, "mulhu": 3}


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
    results = [
        (a + b) & WORD_MASK,
        diff,
        a ^ b,
        a | b,
        a & b,
        lt,
        ltu,
        b,
    ]
    cmp_bits = (int(a == b) << 2) | (lt << 1) | ltu
    return results[op], cmp_bits


def mul_reference(op, a, b):
    signed_a = to_signed(a) if op in (MUL_OPS["mulh"], MUL_OPS["mulhsu"]) else a
    signed_b = to_signed(b) if op == MUL_OPS["mulh"] else b
    product = (signed_a * signed_b) & ((1 << (2 * W)) - 1)
    return product & WORD_MASK if op == MUL_OPS["mul"] else product >> W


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

    def pack(self, bits):
        packed = np.packbits(np.asarray(bits, dtype=np.uint8), bitorder="little")
        out = np.zeros(self.nbytes, dtype=np.uint8)
        out[: len(packed)] = packed
        return out

    def unpack(self, packed):
        return np.unpackbits(packed, bitorder="little")[: self.count].astype(bool)

    def set_bus(self, name, width, values):
        values = np.asarray(values, dtype=object)
        for bit in range(width):
            bits = [(int(v) >> bit) & 1 for v in values]
            self.set_port("%s[%d]" % (name, bit) if width > 1 else name, bits)

    def set_port(self, name, bits):
        if name not in self.ports:
            raise KeyError("netlist has no port %s" % name)
        self.sim.s[0, self.ports[name], 0] = self.pack(bits)

    def get_bus(self, name, width):
        values = np.zeros(self.count, dtype=object)
        for bit in range(width):
            port = "%s[%d]" % (name, bit) if width > 1 else name
            values += self.unpack(self.sim.s[1, self.ports[port], 0]).astype(object) << bit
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


class AluRun:
    inputs = (("op_i", 4), ("a_i", W + RES_W), ("b_i", W + RES_W))

    def __init__(self, circuit, vectors):
        self.harness = Harness(circuit, vectors)
        self.stimulus = {
            "op_i": [v[0] for v in vectors],
            "a_i": [word(v[1]) for v in vectors],
            "b_i": [word(v[2]) for v in vectors],
        }

    def apply(self, forced_port=None):
        for name, width in self.inputs:
            self.harness.set_bus(name, width, self.stimulus[name])
        if forced_port is not None:
            port, value = forced_port
            self.harness.set_port(port, [value] * self.harness.count)

    def run(self, fault=None, forced_port=None):
        self.apply(forced_port)
        self.harness.propagate(fault)
        result = self.harness.get_bus("result_o", W + RES_W)
        return {
            "result": result,
            "cmp": self.harness.get_bus("cmp_o", 3),
            "err": self.harness.get_bus("err_o", 1),
            "valid": np.ones(self.harness.count, dtype=bool),
        }


class MulRun:
    """Two cycles per vector: the first loads the stage registers from the operands on top of
    the fault-free state of the previous vector, the second reads the product stage."""

    def __init__(self, circuit, vectors):
        self.harness = Harness(circuit, vectors)
        self.vectors = vectors
        count = len(vectors)
        self.load = {
            "op_i": [v[0] for v in vectors],
            "a_i": [word(v[1]) for v in vectors],
            "b_i": [word(v[2]) for v in vectors],
            "valid_i": [1] * count,
            "hold_i": [0] * count,
            "flush_i": [0] * count,
            "rst_ni": [1] * count,
            "clk_i": [0] * count,
        }
        self.drain = dict(self.load, valid_i=[0] * count)
        self.previous_state = None
        good = self.cycle(self.load, None, None, None)
        # Shift the fault-free stage state by one vector: vector k starts from vector k-1
        self.previous_state = np.roll(good, 1, axis=-1)
        self.previous_state[:, 0] = 0

    def set_inputs(self, values, forced_port):
        for name, bits in values.items():
            width = W + RES_W if name in ("a_i", "b_i") else (2 if name == "op_i" else 1)
            self.harness.set_bus(name, width, bits)
        if forced_port is not None:
            port, value = forced_port
            self.harness.set_port(port, [value] * self.harness.count)

    def cycle(self, values, state, fault, forced_port):
        sim = self.harness.sim
        self.set_inputs(values, forced_port)
        if state is not None:
            sim.s[0, self.harness.state, 0] = self.pack_state(state)
        self.harness.propagate(fault)
        return self.unpack_state(sim.s[1, self.harness.state, 0])

    def pack_state(self, state):
        return np.stack([self.harness.pack(row) for row in state])

    def unpack_state(self, packed):
        return np.stack([self.harness.unpack(row) for row in packed])

    def run(self, fault=None, forced_port=None):
        loaded = self.cycle(self.load, self.previous_state, fault, forced_port)
        self.cycle(self.drain, loaded, fault, forced_port)
        return {
            "result": self.harness.get_bus("result_o", W + RES_W),
            "cmp": np.zeros(self.harness.count, dtype=object),
            "err": self.harness.get_bus("err_o", 1),
            "valid": self.harness.get_bus("valid_o", 1).astype(bool),
        }


# Fault classification

_worker = {}


def init_worker(unit, netlist, liberty, vectors):
    circuit, _, _ = load_netlist(netlist, liberty)
    run = AluRun(circuit, vectors) if unit == "alu" else MulRun(circuit, vectors)
    _worker["run"] = run
    _worker["good"] = run.run()


def classify(fault):
    kind, site, value = fault
    run = _worker["run"]
    good = _worker["good"]
    if kind == "line":
        seen = run.run(fault=(site, value))
    else:
        seen = run.run(forced_port=(site, value))
    observed = good["valid"]
    value_diff = ((seen["result"] >> RES_W) != (good["result"] >> RES_W)) & observed
    other_diff = ((seen["result"] != good["result"]) | (seen["cmp"] != good["cmp"])) & observed
    flagged = value_diff & (seen["err"] == 1)
    # A wrong value whose outgoing residue does not match it fails the next operand check
    residue_off = np.array(
        [int(r) & 3 != (int(r) >> RES_W) % 3 for r in seen["result"]], dtype=bool
    )
    caught_later = value_diff & ((seen["err"] == 1) | residue_off)
    return {
        "visible": bool(value_diff.any()),
        "flagged": bool(flagged.any()),
        "caught_later": bool(caught_later.any()),
        "other_only": bool(other_diff.any() and not value_diff.any()),
        "false_alarm": bool(((seen["err"] == 1) & ~value_diff & observed).any()),
    }


def fault_list(circuit, fault_lines):
    faults = []
    for _, line in fault_lines:
        faults += [("line", line, 0), ("line", line, 1)]
    for node in circuit.io_nodes:
        if len(node.ins) == 0 and node.name not in ("clk_i",):
            faults += [("port", node.name, 0), ("port", node.name, 1)]
    return faults


def check_fault_free(unit, run, vectors):
    good = run.run()
    errors = 0
    for index, (op, a, b) in enumerate(vectors):
        if unit == "alu":
            value, cmp_bits = alu_reference(op, a, b)
            expected = word(value) if op != ALU_OPS["pass_b"] else word(b)
            ok = good["result"][index] == expected and good["cmp"][index] == cmp_bits
        else:
            expected = word(mul_reference(op, a, b))
            ok = good["result"][index] == expected and good["valid"][index]
        ok = ok and good["err"][index] == 0
        if not ok:
            errors += 1
            if errors <= 5:
                print(
                    "ERROR: %s fault-free op %d a %08x b %08x: result %09x err %d, expected %09x"
                    % (unit, op, a, b, good["result"][index], good["err"][index], expected)
                )
    return errors


def simulate(unit, netlist, liberty, vectors, jobs):
    circuit, fault_lines, cell_count = load_netlist(netlist, liberty)
    run = AluRun(circuit, vectors) if unit == "alu" else MulRun(circuit, vectors)
    if check_fault_free(unit, run, vectors):
        raise SystemExit("FAILED: the fault-free %s netlist does not match the reference" % unit)
    faults = fault_list(circuit, fault_lines)
    with multiprocessing.Pool(
        jobs, initializer=init_worker, initargs=(unit, netlist, liberty, vectors)
    ) as pool:
        outcomes = pool.map(classify, faults, chunksize=16)
    summary = {"cells": cell_count, "faults": len(faults)}
    for key in ("visible", "flagged", "caught_later", "other_only", "false_alarm"):
        summary[key] = sum(o[key] for o in outcomes)
    summary["unflagged"] = [
        "%s %s sa%d" % (kind, describe(fault_lines, kind, site), value)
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
    units = {"alu": [], "mul": []}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 4 or fields[0] not in units:
                raise ValueError("bad trace line: %r" % line)
            units[fields[0]].append((int(fields[1]), int(fields[2], 16), int(fields[3], 16)))
    return units


def unique(vectors):
    return list(dict.fromkeys(vectors))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--liberty", required=True)
    parser.add_argument("--alu", required=True)
    parser.add_argument("--mul", required=True)
    parser.add_argument("--trace", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--report", required=True)
    args = parser.parse_args()

    trace = read_trace(args.trace)
    failed = False
    report = []
    for unit, netlist in (("alu", args.alu), ("mul", args.mul)):
        vectors = unique(trace[unit])
        if not vectors:
            raise SystemExit("FAILED: the trace holds no %s operations" % unit)
        summary = simulate(unit, netlist, args.liberty, vectors, args.jobs)
        visible = summary["visible"]
        ratio = summary["flagged"] / visible if visible else 0.0
        later = summary["caught_later"] / visible if visible else 0.0
        print(
            "MEASURE uc7: %s %d cells, %d trace operations (%d distinct), %d stuck-at faults, "
            "%d output-visible, %d flagged by err_o, ratio %.2f%% (required %.0f%%)"
            % (unit, summary["cells"], len(trace[unit]), len(vectors), summary["faults"],
               visible, summary["flagged"], 100 * ratio, 100 * REQUIRED_RATIO)
        )
        print(
            "MEASURE uc7: %s flagged by err_o or at the next operand check %.2f%%, "
            "%d faults change only the residue bits or compares, %d raise err_o on a correct value"
            % (unit, 100 * later, summary["other_only"], summary["false_alarm"])
        )
        report.append("%s: %r" % (unit, {k: v for k, v in summary.items() if k != "unflagged"}))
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
