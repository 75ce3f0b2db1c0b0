#!/usr/bin/env python3
"""Checks a flat netlist for every copy of the triplicated registers and every reset voter term."""

import argparse
import collections
import json
import re
import sys

TMR_MODULE = "dor_tmr_reg"
VOTE_MODULE = "dor_rst_vote"
COPIES = ("copy_a_q", "copy_b_q", "copy_c_q")
PAIRS = ("pair_ab_n", "pair_ac_n", "pair_bc_n")


class CheckError(Exception):
    pass


# Expected instances from the elaborated RTL

def parse_value(text):
    match = re.fullmatch(r"(?:\d+)?'[sS]?[dD](\d+)|(\d+)", text.strip())
    if not match:
        raise CheckError(f"cannot read the parameter value {text!r}")
    return int(match.group(1) or match.group(2))


def rtl_instances(ast_path):
    with open(ast_path) as handle:
        design = json.load(handle)["design"]

    # Instances with equal parameters share one body, written once and then named by address
    bodies = {}
    pending = [design]
    while pending:
        node = pending.pop()
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody":
                bodies[node["addr"]] = node
            pending.extend(node.values())
        elif isinstance(node, list):
            pending.extend(node)

    def body_of(instance):
        body = instance["body"]
        if isinstance(body, str):
            body = bodies[int(body.split()[0])]
        return body

    tmr = {}
    votes = []

    def walk(members, path, unnamed):
        for member in members:
            kind = member.get("kind")
            if kind == "Instance":
                body = body_of(member)
                name = ".".join(path + [member["name"]])
                if body["name"] in (TMR_MODULE, VOTE_MODULE) and unnamed:
                    raise CheckError(f"{name} lies in an unnamed generate block")
                if body["name"] == TMR_MODULE:
                    widths = [m["value"] for m in body["members"] if m.get("name") == "Width"]
                    tmr[name] = parse_value(widths[0])
                elif body["name"] == VOTE_MODULE:
                    votes.append(name)
                else:
                    walk(body.get("members", []), path + [member["name"]], unnamed)
            elif kind == "GenerateBlock" and not member.get("isUninstantiated"):
                if member.get("name"):
                    walk(member.get("members", []), path + [member["name"]], unnamed)
                else:
                    walk(member.get("members", []), path, True)
            elif kind == "GenerateBlockArray":
                blocks = member.get("members", [])
                genvars = [m["name"] for m in blocks if m.get("kind") == "Genvar"]
                for block in blocks:
                    if block.get("kind") != "GenerateBlock" or block.get("isUninstantiated"):
                        continue
                    index = [m["value"] for m in block.get("members", [])
                             if m.get("kind") == "Parameter" and m.get("name") in genvars]
                    if len(index) != 1:
                        raise CheckError(f"no loop index in {'.'.join(path + [member['name']])}")
                    step = f"{member['name']}[{parse_value(index[0])}]"
                    walk(block.get("members", []), path + [step], unnamed)
            elif kind == "InstanceArray":
                name = ".".join(path + [member["name"]])
                raise CheckError(f"instance arrays are not handled ({name})")

    tops = [m for m in design.get("members", []) if m.get("kind") == "Instance"]
    if len(tops) != 1:
        raise CheckError(f"expected one top instance, found {len(tops)}")
    walk(body_of(tops[0]).get("members", []), [], False)
    return tmr, votes


# Netlist

def read_liberty(paths):
    """Pin directions of every cell, and which cells hold state."""
    directions = {}
    sequential = set()
    item = re.compile(r'\bcell\s*\(\s*"?([^")\s]+)"?\s*\)|\b(?:pin|bus)\s*\(\s*"?([^")\s]+)"?\s*\)'
                      r'|\bdirection\s*:\s*"?(\w+)|\b(ff|latch)\s*\(')
    for path in paths:
        with open(path) as handle:
            text = handle.read()
        cell = pin = None
        for match in item.finditer(text):
            if match.group(1):
                cell, pin = match.group(1), None
                directions[cell] = {}
            elif match.group(2):
                pin = match.group(2)
            elif match.group(3) and cell and pin and pin not in directions[cell]:
                directions[cell][pin] = match.group(3)
            elif match.group(4) and cell:
                sequential.add(cell)
    return directions, sequential


CONSTANT = re.compile(r"\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_]+")
NET = re.compile(r"\\(\S+)|([A-Za-z_][\w$]*(?:\[\d+\])?)")
PIN = re.compile(r"\.(\w+)\s*\(((?:\\\S+\s+|[^()\\])*)\)")
HEADER = re.compile(r"\s*([A-Za-z_]\w*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\((.*)\)\s*", re.S)


def nets_of(expression):
    return [escaped or plain for escaped, plain in NET.findall(CONSTANT.sub(" ", expression))]


def read_netlist(path, directions):
    """Cells with their pins, and the drivers and loads of every net."""
    with open(path) as handle:
        text = re.sub(r"/\*.*?\*/|//[^\n]*", " ", handle.read(), flags=re.S)
    cells = {}
    drivers = collections.defaultdict(list)
    loads = collections.defaultdict(list)
    for statement in text.split(";"):
        words = statement.split(None, 1)
        if not words or words[0] in ("module", "endmodule", "input", "output", "wire", "inout"):
            continue
        if words[0] == "assign":
            left, _, right = words[1].partition("=")
            for net in nets_of(right):
                loads[net].append(("assign", None))
            for net in nets_of(left):
                drivers[net].append(("assign", None))
            continue
        header = HEADER.fullmatch(statement)
        if not header:
            raise CheckError(f"cannot read the netlist statement {statement.strip()[:80]!r}")
        kind, name, body = header.groups()
        name = name.lstrip("\\")
        if kind not in directions:
            raise CheckError(f"cell {kind} of {name} is in no library")
        pins = {}
        for pin, expression in PIN.findall(body):
            nets = nets_of(expression)
            pins[pin] = nets
            direction = directions[kind].get(pin)
            if direction is None:
                raise CheckError(f"pin {pin} of cell {kind} has no direction in the libraries")
            for net in nets:
                (drivers if direction == "output" else loads)[net].append((name, pin))
        cells[name] = (kind, pins)
    outputs = {kind: {pin for pin, direction in pins.items() if direction == "output"}
               for kind, pins in directions.items()}
    return cells, drivers, loads, outputs


# Comparison

def check(tmr, votes, netlist, sequential, out):
    cells, drivers, loads, outputs = netlist
    faults = []
    copy_name = re.compile(r"(.+)\.(copy_[abc]_q)(?:\[(\d+)\])?(?:\$.*)?")
    found = {}
    for name, (kind, pins) in cells.items():
        match = copy_name.fullmatch(name)
        if not match or kind not in sequential:
            continue
        path, copy, bit = match.group(1), match.group(2), int(match.group(3) or 0)
        if path not in tmr:
            faults.append(f"{name}: copy of no triplicated register in the RTL")
        elif bit >= tmr[path] or (path, copy, bit) in found:
            faults.append(f"{name}: bit outside the width {tmr[path]} or named twice")
        else:
            found[path, copy, bit] = any(loads.get(net) for pin in outputs[kind]
                                         for net in pins.get(pin, []))

    # A copy that no cell reads while the others are read has been dropped from the vote. Where
    # no cell reads any of the three, nothing reads the voted bit either, which is only listed.
    totals = {copy: 0 for copy in COPIES}
    unread = []
    for path, width in sorted(tmr.items()):
        for copy in COPIES:
            count = sum(1 for bit in range(width) if (path, copy, bit) in found)
            totals[copy] += count
            if count != width:
                faults.append(f"{path}.{copy}: {count} of {width} flops")
        for bit in range(width):
            read = {copy: found[path, copy, bit] for copy in COPIES if (path, copy, bit) in found}
            if len(read) == len(COPIES) and not any(read.values()):
                unread.append(f"{path}[{bit}]")
            elif any(read.values()) and not all(read.values()):
                dropped = " ".join(copy for copy, used in read.items() if not used)
                faults.append(f"{path}[{bit}]: {dropped} read by no cell, the other copies are")

    terms = 0
    for path in votes:
        inputs = []
        for pair in PAIRS:
            net = f"{path}.{pair}"
            sources = drivers.get(net, [])
            if len(sources) != 1 or sources[0][0] == "assign" or not loads.get(net):
                faults.append(f"{net}: {len(sources)} drivers and {len(loads.get(net, []))} loads")
                continue
            kind, pins = cells[sources[0][0]]
            read = frozenset(n for pin, nets in pins.items()
                             if pin not in outputs[kind] for n in nets)
            if len(read) < 2 or read in inputs:
                faults.append(f"{net}: its gate does not read a pair of its own")
                continue
            inputs.append(read)
            terms += 1

    bits = sum(tmr.values())
    print(f"triplicated registers: {len(tmr)} instances, {bits} bits; flops of copies a, b and c "
          f"expected {bits} each, found {', '.join(str(totals[c]) for c in COPIES)}", file=out)
    print(f"reset voters: {len(votes)} instances; pair terms expected {3 * len(votes)}, "
          f"found {terms}", file=out)
    print(f"bits whose three copies no cell reads: {len(unread)}", file=out)
    for bit in unread:
        print(f"  {bit}", file=out)
    if faults:
        print(f"faults: {len(faults)}", file=out)
    for fault in faults:
        print(f"  {fault}", file=out)
    return faults


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ast", required=True, help="elaborated RTL as JSON")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--lib", action="append", required=True, help="Liberty file")
    args = parser.parse_args()

    try:
        tmr, votes = rtl_instances(args.ast)
        if not tmr or not votes:
            raise CheckError(f"the RTL gives {len(tmr)} triplicated registers, {len(votes)} voters")
        directions, sequential = read_liberty(args.lib)
        netlist = read_netlist(args.netlist, directions)
        faults = check(tmr, votes, netlist, sequential, sys.stdout)
    except (CheckError, OSError, ValueError, KeyError) as error:
        print(f"FAILED: the check could not run: {error}")
        return 2
    if faults:
        print(f"FAILED: {len(faults)} faults in the triplicated registers and reset voters")
        return 1
    print("triplicated registers and reset voters: complete")
    return 0


if __name__ == "__main__":
    sys.exit(main())
