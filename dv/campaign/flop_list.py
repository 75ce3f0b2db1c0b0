#!/usr/bin/env python3
"""Flip populations of the flop campaigns, read from the elaborated large build: both cores and every
unit outside them."""

import argparse
import json
import os
import re
import subprocess
import sys
import tempfile

# Both cores, every flop bit
CORES = [
    ("main", "u_core_main"),
    ("checker", "gen_checker.u_core_checker"),
]

# Every unit outside the cores, each at one instance. The first eight are the ones that the
# directed tests name; every flop of the top outside the cores must fall in exactly one unit.
BLOCK_UNITS = [
    ("epoch_ctrl", "u_epoch_unit.u_epoch_ctrl"),
    ("store_buffer", "u_epoch_unit.u_store_buffer"),
    ("lockstep", "u_lockstep"),
    ("retry", "u_recovery_unit.u_retry"),
    ("rollback", "u_recovery_unit.u_rollback"),
    ("checkpoint", "u_recovery_unit.u_checkpoint"),
    ("data_router", "u_epoch_unit.u_data_router"),
    ("epoch_entry", "u_epoch_unit.u_entry_open"),
    ("actuator", "u_periph.u_actuator_unit"),
    ("replay_log", "u_epoch_unit.u_io_log"),
    ("itcm", "u_itcm"),
    ("dtcm", "u_dtcm"),
    ("ahb_manager", "u_ahb_mgr"),
    ("apb", "u_periph.u_apb_sub"),
    ("regbus", "u_periph.u_regbus"),
    ("sys_regs", "u_periph.u_sys_regs"),
    ("vic", "u_periph.u_vic"),
    ("irq_sync", "u_periph.u_irq_sync"),
    ("timer", "u_periph.u_cycle_timer"),
    ("safety", "u_periph.u_safety_unit"),
    ("merge_ce", "u_merge_ce"),
    ("merge_scrub_ue", "u_merge_scrub_ue"),
    ("merge_ue_load", "u_merge_ue_load"),
    ("sensor", "u_periph.u_sensor_unit"),
    ("reset_gen", "u_rst_gen"),
    ("tmr_report", "u_tmr_report"),
    ("periph_tmr_report", "u_periph.u_tmr_report"),
]

# The SRAM macros hold no flops of interest, so synthesis reads empty boxes with their ports
MACRO_STUBS = """
module RM_IHPSG13_1P_8192x32_c4 (
  input logic A_CLK, A_MEN, A_WEN, A_REN, A_DLY,
  input logic [12:0] A_ADDR,
  input logic [31:0] A_DIN,
  output logic [31:0] A_DOUT
);
endmodule

module RM_IHPSG13_1P_4096x8_c3_bm_bist (
  input logic A_CLK, A_MEN, A_WEN, A_REN, A_DLY,
  input logic [11:0] A_ADDR,
  input logic [7:0] A_DIN, A_BM,
  output logic [7:0] A_DOUT,
  input logic A_BIST_CLK, A_BIST_EN, A_BIST_MEN, A_BIST_WEN, A_BIST_REN,
  input logic [11:0] A_BIST_ADDR,
  input logic [7:0] A_BIST_DIN, A_BIST_BM
);
endmodule
"""

FLOP_CELLS = re.compile(r"^\$(a|s|al|)dff(e|sr|sre)?$")
PLAIN_PATH = re.compile(r"^[A-Za-z_][A-Za-z0-9_]*(\[[0-9]+\])?(\.[A-Za-z_][A-Za-z0-9_]*(\[[0-9]+\])?)*$")


def elaborate(filelist, top, json_path, log_path):
    with tempfile.NamedTemporaryFile("w", suffix=".sv", delete=False) as stub:
        stub.write(MACRO_STUBS)
    script = (
        f"read_slang --empty-blackboxes --ignore-assertions -f {filelist} {stub.name} --top {top}; "
        f"proc; opt_clean; write_json {json_path}"
    )
    with open(log_path, "w") as log:
        result = subprocess.run(["yosys", "-m", "slang", "-p", script], stdout=log, stderr=subprocess.STDOUT)
    os.unlink(stub.name)
    if result.returncode != 0:
        sys.exit(f"elaboration failed, see {log_path}")


def enum_names(filelist):
    """Names of the enum typedefs declared in the design's sources."""
    names = set()
    for line in open(filelist):
        source = line.strip()
        if source.endswith(".sv"):
            text = open(source).read()
            names.update(re.findall(r"typedef\s+enum\b[^;]*?\}\s*(\w+)\s*;", text, re.S))
    return names


def enum_registers(filelist, top, work):
    """Every variable of the compiled design, and whether its type is an enum."""
    ast_path = os.path.join(work, "ast.json")
    result = subprocess.run(["slang", "-q", "-f", filelist, "--top", top, "--ast-json", ast_path],
                            stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    if result.returncode != 0:
        sys.exit("slang could not compile the design")
    with open(ast_path) as source:
        ast = json.load(source)
    enums = enum_names(filelist)

    # Identical instance bodies are written once and referenced by address afterwards
    bodies = {}

    def collect(node):
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody":
                bodies[str(node["addr"])] = node
            for value in node.values():
                collect(value)
        elif isinstance(node, list):
            for value in node:
                collect(value)

    # A declared type is written as its address and its scoped name
    def is_enum(type_name):
        words = str(type_name).split(" ")
        if len(words) != 2 or not words[0].isdigit():
            return False
        return re.split(r"::|\.", words[1])[-1] in enums

    variables = {}

    def walk(node, path):
        if isinstance(node, list):
            for value in node:
                walk(value, path)
            return
        if not isinstance(node, dict):
            return
        kind = node.get("kind")
        if kind == "Instance":
            body = node.get("body", {})
            if isinstance(body, str):
                body = bodies[body.split(" ")[0]]
            walk(body.get("members", []), path + [node["name"]])
        elif kind == "GenerateBlockArray":
            blocks = [m for m in node.get("members", []) if m.get("kind") == "GenerateBlock"]
            for index, block in enumerate(blocks):
                walk(block.get("members", []), path + [f"{node['name']}[{index}]"])
        elif kind == "GenerateBlock":
            if not node.get("isUninstantiated"):
                walk(node.get("members", []), path + [node["name"]])
        elif kind == "Variable":
            variables[".".join(path[1:] + [node["name"]])] = is_enum(node.get("type"))
        else:
            for key in ("members", "body"):
                if key in node and not isinstance(node[key], str):
                    walk(node[key], path)

    collect(ast)
    walk(ast["design"], [])
    return variables


def flop_runs(design, top):
    """Contiguous runs of flop bits as (register, field, first bit, bits, register width)."""
    module = design["modules"][top]
    nets = module["netnames"]
    runs = []
    for cell_name, cell in module["cells"].items():
        if not FLOP_CELLS.match(cell["type"]):
            continue
        if not cell_name.startswith("$driver$"):
            sys.exit(f"flop cell without a driver name: {cell_name}")
        name = cell_name[len("$driver$"):]
        q_bits = cell["connections"]["Q"]

        # The register is the shortest prefix of the cell's name that holds every Q bit, so a
        # field of a struct is flipped through its whole variable
        register = None
        for cut in [i for i, c in enumerate(name) if c in ".["] + [len(name)]:
            prefix = name[:cut]
            if prefix in nets and all(b in nets[prefix]["bits"] for b in q_bits):
                register = prefix
                break
        if register is None:
            sys.exit(f"no register holds the flop bits of {name}")
        if not PLAIN_PATH.match(register):
            sys.exit(f"register {register} cannot be named from the testbench")
        field = name[len(register):].lstrip(".") or register.split(".")[-1]
        position = {b: i for i, b in enumerate(nets[register]["bits"])}
        width = len(nets[register]["bits"])
        bits = sorted(position[b] for b in q_bits)
        start = bits[0]
        for previous, current in zip(bits, bits[1:] + [None]):
            if current != previous + 1:
                runs.append((register, field, start, previous - start + 1, width))
                start = current
    return runs


def population(runs, prefix):
    chosen = []
    for register, field, first, count, width in runs:
        if not register.startswith(prefix + "."):
            continue
        chosen.append((register[len(prefix) + 1:], field, first, count, width))
    return sorted(chosen)


def unclaimed(runs, prefixes):
    """Registers that no unit of the list holds."""
    return sorted({r[0] for r in runs if not any(r[0].startswith(p + ".") for p in prefixes)})


def write_table(path, units, generator_command):
    """The same list as plain text, for the campaign scripts."""
    with open(path, "w") as out:
        out.write(f"# Generated by dv/campaign/flop_list.py ({generator_command}); do not edit\n")
        out.write("# unit\tinstance\tregister\tfield\tfirst bit\tbits\tregister width\n")
        for unit, prefix, entries in units:
            for local, field, first, count, width in entries:
                out.write(f"{unit}\t{prefix}\t{local}\t{field}\t{first}\t{count}\t{width}\n")


def write_svh(path, units, enums, generator_command):
    registers = []
    register_index = {}
    rows = []
    unit_base = []
    total = 0
    for unit, prefix, entries in units:
        unit_base.append((unit, total, sum(e[3] for e in entries)))
        for local, field, first, count, width in entries:
            key = (prefix, local)
            if key not in register_index:
                register_index[key] = len(registers)
                registers.append((unit, prefix, local, width))
            rows.append((total, register_index[key], first, field))
            total += count

    def array(values, per_line=12):
        lines = []
        for i in range(0, len(values), per_line):
            lines.append("    " + ", ".join(str(v) for v in values[i:i + per_line]))
        return "'{\n" + ",\n".join(lines) + "\n  }"

    def strings(values):
        return array([f'"{v}"' for v in values], 6)

    unit_names = [u for u, _, _ in unit_base]

    # Lookups are tables rather than case statements, because Verilator inlines a function at every
    # caller and a case of a few thousand arms then costs minutes of compile time at each
    with open(path, "w") as out:
        out.write(f"// Generated by dv/campaign/flop_list.py ({generator_command}); do not edit\n\n")
        out.write(f"  localparam int unsigned FlopUnits = {len(unit_base)};\n")
        out.write(f"  localparam int unsigned FlopRuns = {len(rows)};\n")
        out.write(f"  localparam int unsigned FlopRegisters = {len(registers)};\n")
        out.write(f"  localparam int unsigned FlopBits = {total};\n")
        out.write(f"  localparam int unsigned FlopUnitBase[FlopUnits] = {array([b for _, b, _ in unit_base])};\n")
        out.write(f"  localparam int unsigned FlopUnitBits[FlopUnits] = {array([n for _, _, n in unit_base])};\n")
        out.write(f"  localparam string FlopUnitName[FlopUnits] = {strings(unit_names)};\n")
        out.write(f"  localparam int unsigned FlopRunStart[FlopRuns] = {array([r[0] for r in rows])};\n")
        out.write(f"  localparam int unsigned FlopRunRegister[FlopRuns] = {array([r[1] for r in rows])};\n")
        out.write(f"  localparam int unsigned FlopRunFirst[FlopRuns] = {array([r[2] for r in rows])};\n")
        out.write(f"  localparam string FlopRunField[FlopRuns] = {strings([r[3] for r in rows])};\n")
        out.write("  localparam string FlopRegisterName[FlopRegisters] = "
                  f"{strings([f'{unit} {local}' for unit, _, local, _ in registers])};\n")
        out.write("  localparam int unsigned FlopRegisterUnit[FlopRegisters] = "
                  f"{array([unit_names.index(unit) for unit, _, _, _ in registers])};\n\n")

        out.write("  function automatic string flop_unit_name(int unsigned unit);\n")
        out.write('    return (unit < FlopUnits) ? FlopUnitName[unit] : "";\n')
        out.write("  endfunction\n\n")

        out.write("  function automatic string flop_run_field(int unsigned run);\n")
        out.write('    return (run < FlopRuns) ? FlopRunField[run] : "";\n')
        out.write("  endfunction\n\n")

        # Register by unit and name, as a campaign plan gives it, or -1
        out.write("  function automatic int flop_register_find(string unit, string register);\n")
        out.write("    for (int i = 0; i < FlopRegisters; i++) begin\n")
        out.write('      if (FlopRegisterName[i] == {unit, " ", register}) return i;\n')
        out.write("    end\n")
        out.write("    return -1;\n")
        out.write("  endfunction\n\n")

        out.write("  function automatic int unsigned flop_register_unit(int unsigned register);\n")
        out.write("    return (register < FlopRegisters) ? FlopRegisterUnit[register] : FlopUnits;\n")
        out.write("  endfunction\n\n")

        # Only the large build holds every register of the list. The function takes no time, so
        # the testbench decides where it is called from and when the flip settles.
        out.write("  function automatic void flop_flip(int unsigned register, int unsigned bit_index, output string name);\n")
        out.write('    name = "";\n')
        out.write("`ifndef DOR_BUILD_SMALL\n")
        out.write("    case (register)\n")
        for i, (_, prefix, local, width) in enumerate(registers):
            macro = "FLOP_FLIP_ENUM" if enums[f"{prefix}.{local}"] else "FLOP_FLIP"
            out.write(f'      {i}: `{macro}(dut.{prefix}.{local}, "{local}", {width})\n')
        out.write("      default: ;\n    endcase\n`endif\n  endfunction\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--filelist", default="rtl/dor_large.f")
    parser.add_argument("--top", default="dor_dcls_top")
    parser.add_argument("--work", required=True, help="folder for the netlist and the log")
    parser.add_argument("--out", required=True, help="register table for the testbench")
    parser.add_argument("--table", help="the same list as text, for the campaign scripts")
    args = parser.parse_args()

    os.makedirs(args.work, exist_ok=True)
    json_path = os.path.join(args.work, "flops.json")
    elaborate(args.filelist, args.top, json_path, os.path.join(args.work, "flops.log"))
    with open(json_path) as source:
        design = json.load(source)
    runs = flop_runs(design, args.top)

    prefixes = [prefix for _, prefix in CORES + BLOCK_UNITS]
    left = unclaimed(runs, prefixes)
    if left:
        sys.exit("flops outside every unit of the list, add their instance to BLOCK_UNITS: " + ", ".join(left))
    units = [(unit, prefix, population(runs, prefix)) for unit, prefix in CORES + BLOCK_UNITS]

    # Enum registers need a cast to take the flipped word
    variables = enum_registers(args.filelist, args.top, args.work)
    enums = {}
    for unit, prefix, entries in units:
        if not entries:
            sys.exit(f"no flops found in {unit} ({prefix})")
        for local, _, _, _, _ in entries:
            name = f"{prefix}.{local}"
            if name not in variables:
                sys.exit(f"{name} is not a variable of the compiled design")
            enums[name] = variables[name]
        print(f"{unit:14s} {sum(e[3] for e in entries):6d} bits in {len({e[0] for e in entries}):4d} registers")
    command = f"{os.path.basename(args.filelist)}, top {args.top}"
    write_svh(args.out, units, enums, command)
    if args.table:
        write_table(args.table, units, command)


if __name__ == "__main__":
    main()
