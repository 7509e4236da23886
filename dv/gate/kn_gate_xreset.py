#!/usr/bin/env python3
# Gate-level reset check from X

import argparse
import re
import subprocess
import sys
from pathlib import Path

# Outputs that start, accept or report something, and so must never be X once reset is asserted
CONTROL = re.compile(r"(valid|ready|irq|idle|busy|done|release|_we|_re|_pop|_clear|_set|_start|_enable|"
                     r"quarantine|cnt_event)$")
PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;")
RESET_CYCLES = 8
RUN_CYCLES = 2000


def read_ports(netlist, top):
    # Take the port declarations of the top module from the netlist
    ports = []
    inside = False
    with open(netlist, errors="replace") as text:
        for line in text:
            if line.startswith(f"module {top}("):
                inside = True
            elif inside and line.startswith("endmodule"):
                break
            elif inside:
                match = PORT.match(line)
                if match:
                    width = 1 if match.group(2) is None else int(match.group(2)) - int(match.group(3)) + 1
                    ports.append((match.group(1), match.group(4), width))
    if not ports:
        raise SystemExit(f"error: no ports of module {top} in {netlist}")
    return ports


def write_bench(path, top, ports, controls):
    lines = ["`timescale 1ns/10ps", "module kn_gate_xreset_tb;", "  reg clk = 1'b0;", "  reg rst_n = 1'b0;"]
    for direction, name, width in ports:
        if name in ("clk", "rst_n"):
            continue
        kind = "reg" if direction == "input" else "wire"
        value = f" = {width}'d0" if direction == "input" else ""
        lines.append(f"  {kind} [{width - 1}:0] {name}{value};")
    lines.append("  integer cycle;")
    lines.append("  integer unknown;")
    lines.append("")
    lines.append(f"  {top} dut (")
    lines.append(",\n".join(f"      .{name}({name})" for _, name, _ in ports))
    lines.append("  );")
    lines.append("")
    lines.append("  always #0.8695 clk = ~clk;")
    lines.append("")
    lines.append("  initial begin")
    lines.append("    unknown = 0;")
    lines.append(f"    for (cycle = -{RESET_CYCLES}; cycle < {RUN_CYCLES}; cycle = cycle + 1) begin")
    lines.append("      @(negedge clk);")
    lines.append("      if (cycle == 0) rst_n = 1'b1;")
    lines.append(f"      if (cycle > -{RESET_CYCLES} + 1) begin")
    for name in controls:
        lines.append(f"        if (^{name} === 1'bx) begin")
        lines.append(f"          if (unknown < 50) $display(\"X on {name} at cycle %0d\", cycle);")
        lines.append("          unknown = unknown + 1;")
        lines.append("        end")
    lines.append("      end")
    lines.append("    end")
    lines.append("    $display(\"unknown control samples: %0d\", unknown);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--iverilog", default="iverilog")
    parser.add_argument("models", nargs="+")
    args = parser.parse_args()

    # Pick the control outputs
    ports = read_ports(args.netlist, args.top)
    names = [name for _, name, _ in ports]
    if "clk" not in names or "rst_n" not in names:
        raise SystemExit(f"error: {args.top} has no clk or rst_n port")
    outputs = [name for direction, name, _ in ports if direction == "output"]
    controls = [name for name in outputs if CONTROL.search(name)]
    if not controls:
        raise SystemExit(f"error: no control outputs among the ports of {args.top}")
    print(f"{args.top}: {len(controls)} control outputs of {len(outputs)}: {' '.join(controls)}")

    # Build and run the bench
    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    bench = build / "kn_gate_xreset_tb.v"
    write_bench(bench, args.top, ports, controls)
    image = build / "kn_gate_xreset_tb.vvp"
    print(f"{args.top}: compiling the netlist with the cell models")
    compile_run = subprocess.run([args.iverilog, "-g2012", "-s", "kn_gate_xreset_tb", "-o", str(image), str(bench), args.netlist] + args.models,
                                 capture_output=True, text=True)
    messages = [line for line in (compile_run.stdout + compile_run.stderr).splitlines()
                if "sorry: ifnone with an edge-sensitive path" not in line]
    print("\n".join(messages[:40]))
    if compile_run.returncode != 0:
        print(f"{args.top}: FAIL, iverilog exited with {compile_run.returncode}")
        return 1
    print(f"{args.top}: {RESET_CYCLES} cycles in reset, {RUN_CYCLES} after it, every flop and RAM row starting at X")
    run = subprocess.run(["vvp", "-n", str(image)], capture_output=True, text=True)
    print(run.stdout.rstrip())
    summary = re.search(r"^unknown control samples: (\d+)$", run.stdout, re.MULTILINE)
    if run.returncode != 0 or summary is None:
        print(run.stderr.rstrip())
        print(f"{args.top}: FAIL, the simulation did not finish")
        return 1
    if int(summary.group(1)) != 0:
        print(f"{args.top}: FAIL, control outputs are X after reset")
        return 1
    print(f"{args.top}: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
