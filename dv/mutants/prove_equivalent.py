#!/usr/bin/env python3
"""Prove a mutant sequentially equivalent to the original module from reset.

The row's fault is applied to a copy of the RTL tree, as run_mutants.py does, and the mutated
module is renamed. A generated miter drives the original and the mutated module from the same
inputs, assumes rst_n low in the first cycle and asserts every output equal in every cycle.
SymbiYosys proves the miter with an unbounded engine (abc pdr by default).

Exit status: 0 when the proof passes, 1 when it finds a counterexample, 2 when it is undecided
or could not run. Only a pass means equivalent.
"""

import argparse
import glob
import json
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.dont_write_bytecode = True
sys.path.insert(0, HERE)

from run_mutants import COLUMNS, MOVED_COLUMNS, apply_fault, read_rows  # noqa: E402

MITER = "kn_equiv_miter"
ENGINES = {"pdr": "abc pdr", "kind": "smtbmc yices"}


def log(text):
    print(f"equiv: {text}", flush=True)


def find_file_list(rtl_dir, relative):
    """Return the .f list in the file's own folder that names it."""
    folder = os.path.dirname(os.path.join(rtl_dir, relative))
    name = os.path.basename(relative)
    for path in sorted(glob.glob(os.path.join(folder, "*.f"))):
        with open(path) as listing:
            if any(line.split("//")[0].strip() == name for line in listing):
                return path
    return None


def rename_module(path):
    """Rename the one module in path to <name>_mutant; return the original name."""
    with open(path) as source:
        text = source.read()
    found = re.findall(r"^\s*module\s+(\w+)", text, flags=re.M)
    if len(found) != 1:
        raise RuntimeError(f"{path} holds {len(found)} modules, expected one")
    name = found[0]
    text = re.sub(r"^(\s*module\s+)" + name + r"\b", r"\g<1>" + name + "_mutant", text, count=1, flags=re.M)
    with open(path, "w") as source:
        source.write(text)
    return name


def read_ports(module, file_list, work):
    """Return [(name, direction, width)] of the module at its default parameters."""
    json_path = os.path.join(work, "ports.json")
    script = f"read_slang --top {module} -F {file_list}; hierarchy -top {module}; write_json {json_path}"
    result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True,
                            env=dict(os.environ, TMPDIR="/tmp"))
    if result.returncode != 0:
        raise RuntimeError("yosys could not read the original module:\n" + result.stdout + result.stderr)
    with open(json_path) as handle:
        design = json.load(handle)
    ports = design["modules"][module]["ports"]
    return [(name, port["direction"], len(port["bits"])) for name, port in ports.items()]


def write_miter(path, module, ports):
    names = [name for name, _, _ in ports]
    if "clk" not in names or "rst_n" not in names:
        raise RuntimeError(f"{module} must have clk and rst_n ports")
    if any(direction == "inout" for _, direction, _ in ports):
        raise RuntimeError(f"{module} has an inout port, which the miter does not handle")

    def width(bits):
        return f"[{bits - 1}:0] " if bits > 1 else ""

    inputs = [(name, bits) for name, direction, bits in ports if direction == "input"]
    outputs = [(name, bits) for name, direction, bits in ports if direction == "output"]
    lines = [f"// Equivalence miter for {module}", f"module {MITER} ("]
    lines += [f"    input wire {width(bits)}{name}," for name, bits in inputs]
    lines[-1] = lines[-1].rstrip(",")
    lines += [");", ""]
    for name, bits in outputs:
        lines.append(f"  wire {width(bits)}gold_{name};")
        lines.append(f"  wire {width(bits)}mutant_{name};")
    lines.append("")
    for instance, prefix, target in (("gold", "gold_", module), ("mutant", "mutant_", module + "_mutant")):
        connections = [f"      .{name}({name})" for name, _ in inputs]
        connections += [f"      .{name}({prefix}{name})" for name, _ in outputs]
        lines.append(f"  {target} {instance} (")
        lines.append(",\n".join(connections))
        lines.append("  );")
        lines.append("")

    # Reset in the first cycle only, every later input sequence is free
    lines += [
        "  reg first = 1'b1;",
        "",
        "  always @(posedge clk) begin",
        "    first <= 1'b0;",
        "  end",
        "",
        "  always @(*) begin",
        "    if (first) assume (!rst_n);",
    ]
    for name, _ in outputs:
        lines.append(f"    same_{name}: assert (gold_{name} == mutant_{name});")
    lines += ["  end", "", "endmodule", ""]
    with open(path, "w") as miter:
        miter.write("\n".join(lines))
    return outputs


def write_sby(path, file_list, mutant_file, miter_file, engine, timeout):
    text = f"""[options]
mode prove
timeout {timeout}

[engines]
{ENGINES[engine]}

[script]
read_slang --top {MITER} -F {file_list} {mutant_file} {miter_file}
prep -top {MITER}
flatten
techmap t:$shiftx
opt -fast
setundef -anyseq
"""
    with open(path, "w") as handle:
        handle.write(text)


def read_vcd(path):
    """Return {signal name: [value per step]} for the miter's own signals."""
    names = {}
    changes = {}
    scope = []
    time_index = -1
    with open(path) as vcd:
        for line in vcd:
            words = line.split()
            if not words:
                continue
            if words[0] == "$scope":
                scope.append(words[2])
            elif words[0] == "$upscope":
                scope.pop()
            elif words[0] == "$var" and len(scope) == 1:
                names.setdefault(words[3], words[4])
            elif words[0].startswith("#"):
                time_index += 1
            elif words[0][0] in "bB" and len(words) == 2:
                changes.setdefault(words[1], []).append((time_index, words[0][1:]))
            elif words[0][0] in "01xz":
                changes.setdefault(words[0][1:], []).append((time_index, words[0][0]))
    steps = max(time_index, 0)
    values = {}
    for code, name in names.items():
        current = "x"
        series = []
        events = dict(changes.get(code, []))
        for step in range(steps):
            current = events.get(step, current)
            series.append(current)
        values[name] = series
    return values


def show(value):
    return f"{int(value, 2):#x}" if set(value) <= set("01") else value


def explain_failure(work_dir, outputs):
    """Print the outputs that differ and their values up to the failing step."""
    traces = sorted(glob.glob(os.path.join(work_dir, "engine_*", "*.vcd")))
    if not traces:
        log("no counterexample trace was written")
        return
    values = read_vcd(traces[0])
    log(f"counterexample {os.path.relpath(traces[0], ROOT)}")
    for name, _ in outputs:
        gold = values.get(f"gold_{name}")
        mutant = values.get(f"mutant_{name}")
        if not gold or not mutant or gold == mutant:
            continue
        first = next(step for step in range(len(gold)) if gold[step] != mutant[step])
        resets = values.get("rst_n", ["?"] * len(gold))
        log(f"output {name} differs from cycle {first}")
        for step in range(first + 1):
            log(f"  cycle {step}: rst_n={resets[step]} original={show(gold[step])} mutant={show(mutant[step])}")


def prove(row, build_dir, engine, timeout):
    """Return PROVEN, COUNTEREXAMPLE or UNDECIDED with a note."""
    work = os.path.join(build_dir, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    rtl_copy = os.path.join(work, "rtl")
    shutil.copytree(os.path.join(ROOT, "rtl"), rtl_copy)
    log(f"{row['id']} applying {row['file']}:{row['line']} in {os.path.relpath(rtl_copy, ROOT)}")
    if apply_fault(row, rtl_copy) is None:
        return "UNDECIDED", "line gone"

    # Rename the mutated module so both versions elaborate together
    mutant_file = os.path.join(rtl_copy, row["file"])
    module = rename_module(mutant_file)
    file_list = find_file_list(os.path.join(ROOT, "rtl"), row["file"])
    if file_list is None:
        return "UNDECIDED", f"no file list in rtl/{os.path.dirname(row['file'])} names {row['file']}"

    # Build the miter from the original ports
    ports = read_ports(module, file_list, work)
    miter_file = os.path.join(work, "miter.sv")
    outputs = write_miter(miter_file, module, ports)
    log(f"{row['id']} miter of {module}: {len(ports) - len(outputs)} inputs, {len(outputs)} outputs compared")

    sby_file = os.path.join(work, "equiv.sby")
    write_sby(sby_file, file_list, mutant_file, miter_file, engine, timeout)
    log(f"{row['id']} proving with {ENGINES[engine]}, timeout {timeout} s")
    result = subprocess.run(["sby", "-f", sby_file], cwd=work, capture_output=True, text=True,
                            env=dict(os.environ, TMPDIR="/tmp"))
    with open(os.path.join(work, "sby.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    sby_dir = os.path.join(work, "equiv")
    status_path = os.path.join(sby_dir, "status")
    status = open(status_path).read().split()[0] if os.path.exists(status_path) else "ERROR"

    if status == "PASS":
        return "PROVEN", f"{ENGINES[engine]} passed"
    if status == "FAIL":
        for line in result.stdout.splitlines():
            if "Assert failed" in line or "failed assertion" in line:
                log(line.split("]", 1)[-1].strip() if "]" in line else line.strip())
        explain_failure(sby_dir, outputs)
        return "COUNTEREXAMPLE", "outputs differ"
    return "UNDECIDED", f"sby status {status}, see {os.path.relpath(os.path.join(work, 'sby.log'), ROOT)}"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("id", help="mutant row id, e.g. M007")
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "equiv"))
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--moved", default=os.path.join(HERE, "moved.tsv"))
    parser.add_argument("--engine", choices=sorted(ENGINES), default="pdr")
    parser.add_argument("--timeout", type=int, default=300, help="seconds for the proof")
    args = parser.parse_args()

    rows = [row for row in read_rows(args.table, COLUMNS) if row["id"] == args.id]
    if len(rows) != 1:
        log(f"{args.id} is not in {args.table}")
        return 2

    # Plant the row where its line moved to, as the mutant runner does
    if os.path.exists(args.moved):
        moved = [entry for entry in read_rows(args.moved, MOVED_COLUMNS) if entry["id"] == args.id]
        if len(moved) > 1:
            log(f"{args.id} has {len(moved)} rows in {args.moved}, expected at most one")
            return 2
        if moved:
            rows[0] = dict(rows[0], file=moved[0]["file"], line=moved[0]["line"])
            log(f"{args.id} moved to {moved[0]['file']}:{moved[0]['line']} ({os.path.relpath(args.moved, ROOT)})")
    started = time.time()
    try:
        outcome, note = prove(rows[0], os.path.abspath(args.build_dir), args.engine, args.timeout)
    except (RuntimeError, OSError, KeyError) as error:
        outcome, note = "UNDECIDED", str(error)
    log(f"{args.id} {outcome} ({note}, {time.time() - started:.0f} s)")
    return {"PROVEN": 0, "COUNTEREXAMPLE": 1}.get(outcome, 2)


if __name__ == "__main__":
    sys.exit(main())
