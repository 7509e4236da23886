#!/usr/bin/env python3
"""Check the C register header against the RTL localparams."""

import argparse
import pathlib
import re
import subprocess
import sys

# Files whose every localparam software must see
SHARED_FILES = ("kn_regs.vh", "kn_codes.vh", "kn_fields.vh")

# Receive descriptor layout stays inside the RTL
RTL_ONLY_PREFIXES = ("KN_DESC_",)

# Sizes from kn_params.vh that software uses
SHARED_PARAMS = (
    "KN_PORT_HOST",
    "KN_ENGINES",
    "KN_THREADS_PER_ENG",
    "KN_THREADS",
    "KN_BANK_WORDS",
    "KN_IMEM_WORDS",
    "KN_DMEM_WORDS",
    "KN_WATCHDOG_RESET",
    "KN_SEQ_SLOTS",
    "KN_KEY_BYTES",
    "KN_LINE_BYTES",
    "KN_BUCKET_SLOTS",
    "KN_BUCKET_LOG2_MAX",
    "KN_STAMP_SHIFT",
    "KN_AGE_CLASSES",
    "KN_METERS",
    "KN_RATE_FRAC",
    "KN_TOKEN_FRAC",
    "KN_UCODE_WORDS",
    "KN_CLASSES",
    "KN_MAL_CODES",
    "KN_CNT_NUM",
)

# Header names that the control path's own definitions give under another name
CTL_NAMES = {
    "KN_LOG_UNIT_LSB": "KN_CTL_LOG_UNIT_LSB",
    "KN_LOG_ENGINE_LSB": "KN_CTL_LOG_ENGINE_LSB",
    "KN_LOG_THREAD_LSB": "KN_CTL_LOG_THREAD_LSB",
}

# Header names with no localparam, with the value the specification gives them
HEADER_ONLY = {
    "KN_QUARANTINE_RESET": 0xFFFF,
    "KN_LOG_CODE_LSB": 0,
    "KN_WIN_ENGINE_STRIDE": 0x2000,
    "KN_WIN_THREAD_STRIDE": 0x800,
}

LOCALPARAM = re.compile(r"^\s*localparam\s+(?:integer\s+|\[[^\]]*\]\s*)?(KN_\w+)\s*=", re.M)
DEFINE = re.compile(r"^\s*#\s*define\s+(KN_\w+)(\(?)", re.M)


def run(command, cwd=None):
    result = subprocess.run(command, cwd=cwd, capture_output=True, text=True)
    if result.returncode != 0:
        sys.stdout.write(result.stdout)
        sys.stdout.write(result.stderr)
        raise SystemExit(f"command failed: {' '.join(command)}")
    return result.stdout


def parse_values(text):
    values = {}
    for line in text.splitlines():
        parts = line.split()
        if len(parts) == 2 and parts[0].startswith("KN_"):
            values[parts[0]] = int(parts[1])
    return values


def rtl_values(include_dir, ctl_defs, build_dir):
    names_by_file = {}
    for path in sorted(include_dir.glob("kn_*.vh")) + [ctl_defs]:
        names_by_file[path.name] = LOCALPARAM.findall(path.read_text())
    names = [name for file_names in names_by_file.values() for name in file_names]

    # Print every localparam from a module that includes the definitions
    lines = ["module kn_regs_dump;", '  `include "kn_defs.vh"', f'  `include "{ctl_defs.name}"',
             "  initial begin"]
    lines += [f'    $display("{name} %0d", {name});' for name in names]
    lines += ["    $finish;", "  end", "endmodule", ""]
    source = build_dir / "kn_regs_dump.sv"
    source.write_text("\n".join(lines))

    print(f"building the localparam dump ({len(names)} names)", flush=True)
    run([
        "verilator", "--binary", "-Wno-fatal", "-Wno-UNUSEDPARAM", f"+incdir+{include_dir}",
        f"+incdir+{ctl_defs.parent}",
        "--Mdir", str(build_dir / "dump_obj"), "-o", "kn_regs_dump", "--top-module",
        "kn_regs_dump", str(source)
    ])
    values = parse_values(run([str(build_dir / "dump_obj" / "kn_regs_dump")]))

    shared = set(SHARED_PARAMS)
    for file_name in SHARED_FILES:
        for name in names_by_file.get(file_name, []):
            if not name.startswith(RTL_ONLY_PREFIXES):
                shared.add(name)
    return values, shared


def header_values(header, build_dir):
    names = [name for name, paren in DEFINE.findall(header.read_text())
             if not paren and name != "KN_REGS_H"]
    lines = ["#include <stdio.h>", f'#include "{header.name}"', "int main(void) {"]
    lines += [f'  printf("{name} %llu\\n", (unsigned long long)({name}));' for name in names]
    lines += ["  return 0;", "}", ""]
    source = build_dir / "kn_regs_print.c"
    source.write_text("\n".join(lines))

    print(f"building the header dump ({len(names)} names)", flush=True)
    binary = build_dir / "kn_regs_print"
    run(["gcc", "-std=c99", "-Wall", "-Werror", "-O1", f"-I{header.parent}", "-o", str(binary),
         str(source)])
    return parse_values(run([str(binary)]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl-dir", default="rtl")
    parser.add_argument("--header", default="sw/include/kn_regs.h")
    parser.add_argument("--build-dir", default="build/ctl/regs")
    parser.add_argument("--build-only", action="store_true")
    args = parser.parse_args()

    build_dir = pathlib.Path(args.build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    include_dir = pathlib.Path(args.rtl_dir).resolve() / "include"
    ctl_defs = pathlib.Path(args.rtl_dir).resolve() / "ctl" / "kn_ctl_defs.vh"

    rtl, shared = rtl_values(include_dir, ctl_defs, build_dir)
    header = header_values(pathlib.Path(args.header).resolve(), build_dir)
    if args.build_only:
        return 0

    passed = 0
    failed = 0

    def check(ok, message):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
            print(f"FAIL {message}", flush=True)

    # Every shared localparam is in the header with its value
    print(f"checking {len(shared)} shared localparams", flush=True)
    for name in sorted(shared):
        if name not in rtl:
            check(False, f"{name}: no value printed by the RTL dump")
        elif name not in header:
            check(False, f"{name}: missing from the header")
        else:
            check(header[name] == rtl[name],
                  f"{name}: header {header[name]:#x}, RTL {rtl[name]:#x}")

    # Every other header name is a known header-only value
    extra = sorted(name for name in header if name not in shared)
    print(f"checking {len(extra)} header names outside the shared set", flush=True)
    for name in extra:
        if name in CTL_NAMES:
            rtl_name = CTL_NAMES[name]
            check(rtl_name in rtl and header[name] == rtl[rtl_name],
                  f"{name}: header {header[name]:#x}, RTL {rtl_name} {rtl.get(rtl_name, -1):#x}")
        elif name in HEADER_ONLY:
            check(header[name] == HEADER_ONLY[name],
                  f"{name}: header {header[name]:#x}, expected {HEADER_ONLY[name]:#x}")
        elif name in rtl:
            check(False, f"{name}: in the header but not in the shared set of the test")
        else:
            check(False, f"{name}: in the header but not in the RTL")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
