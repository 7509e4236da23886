#!/usr/bin/env python3
"""Coverage report of the RTL over the tests of make test"""

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

THRESHOLD = 90.0
RTL_TYPES = ("line", "branch")

# Exclusion texts that stand for every point of a file, and for a file without points
WHOLE_FILE = "(whole file)"
NO_POINTS = "(no points)"

# Line points that Verilator gives to the arms of a decision, counted as branches as well
ARM_COMMENTS = ("case", "elsif", "if", "else")
NO_POINT = "none yet"

# Sources of the model's own points. A user point of any other file is a testbench cover point.
HDL_SUFFIXES = (".v", ".sv", ".vh", ".svh")


def fail_now(message):
    print(f"coverage: FAIL, {message}")
    sys.exit(1)


def read_file_list(path, files):
    """Append the source files of a Verilator file list, following -F and -f lists."""
    base = os.path.dirname(path)
    with open(path) as handle:
        words = handle.read().split()
    index = 0
    while index < len(words):
        word = words[index]
        index += 1
        if word in ("-F", "-f"):
            nested = words[index]
            index += 1
            read_file_list(os.path.normpath(os.path.join(base, nested)), files)
        elif word.startswith(("+", "-")):
            continue
        else:
            files.append(os.path.normpath(os.path.join(base, word)))


def unit_of(path, rtl_dir, prefixes):
    """Name the unit row of an RTL file by its folder and its module prefix."""
    relative = os.path.relpath(path, rtl_dir)
    folder = os.path.dirname(relative)
    if not folder:
        return "top"
    if folder in ("common", "include"):
        return folder
    stem = os.path.splitext(os.path.basename(relative))[0]
    parts = stem.split("_")
    prefix = parts[1] if len(parts) > 1 and parts[0] == "kn" else stem
    return prefix if prefix in prefixes else folder


def has_statements(path):
    """Tell whether a file has an always block, a function or a task outside its comments, any
    of which gives Verilator coverage points."""
    with open(path) as handle:
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", handle.read(), flags=re.S)
    return re.search(r"\b(always|always_ff|always_comb|function|task)\b", text) is not None


def read_points(merged):
    """Parse the points of a data file that verilator_coverage wrote."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(merged, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = pattern.match(line)
            if not match:
                fail_now(f"{merged} line {number} does not parse: {line[:120]}")
            keys = {}
            for field in match.group(1).split("\001")[1:]:
                key, _, value = field.partition("\002")
                keys[key] = value
            keys["count"] = int(match.group(2))
            points.append(keys)
    return points


def read_tsv(path, columns):
    """Read the rows of a tab-separated list, skipping comments and blank lines."""
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != columns or not all(field.strip() for field in fields):
                fail_now(f"{path} line {number} needs {columns} tab-separated fields: {line}")
            rows.append([field.strip() for field in fields] + [number])
    return rows


def read_plan_rows(path):
    """Return (case, cover points) for every row of each table with a Cover point column. A case
    is prefixed with the test target that the table's title names, if any."""
    rows = []
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = 0
    while index < len(lines):
        if not lines[index].startswith(".. list-table::"):
            index += 1
            continue
        target = re.search(r"``(test-[a-z0-9-]+)``", lines[index])
        index += 1
        table = []
        while index < len(lines) and (not lines[index].strip() or lines[index].startswith(" ")):
            text = lines[index]
            if text.startswith("   * - "):
                table.append([text[len("   * - "):].strip()])
            elif text.startswith("     - ") and table:
                table[-1].append(text[len("     - "):].strip())
            elif text.startswith("       ") and table:
                table[-1][-1] += " " + text.strip()
            index += 1
        if not table or "Cover point" not in table[0]:
            continue
        column = table[0].index("Cover point")
        for row in table[1:]:
            if len(row) <= column:
                fail_now(f"{path}: the row of {row[0]} has no Cover point cell")
            case = row[0].replace("``", "").strip()
            cell = row[column]
            if cell.strip() == NO_POINT:
                names = []
            else:
                names = re.findall(r"``([^`]+)``", cell)
                if not names:
                    fail_now(f"{path}: the cover point of {case} is neither a name nor '{NO_POINT}': {cell}")
            rows.append((f"{target.group(1)}:{case}" if target else case, names))
    return rows


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top-list", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known-gaps", required=True)
    parser.add_argument("--plan", action="append", default=[])
    args = parser.parse_args()
    errors = []

    # Collect the RTL files and their units
    rtl_dir = os.path.dirname(os.path.normpath(args.top_list))
    if not os.path.isfile(args.top_list):
        fail_now(f"{args.top_list} does not exist")
    listed = []
    read_file_list(args.top_list, listed)
    listed = [path for path in dict.fromkeys(listed) if path.endswith(".v")]
    prefixes = set()
    for path in listed:
        stem = os.path.splitext(os.path.basename(path))[0].split("_")
        if len(stem) > 1 and stem[0] == "kn":
            prefixes.add(stem[1])
    print(f"coverage: {len(listed)} RTL files in {args.top_list}")

    # Merge every run's data and annotate the sources with verilator_coverage
    runs = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    if not runs:
        fail_now(f"no coverage data in {args.data}")
    merged = os.path.join(args.out, "merged.dat")
    print(f"coverage: merging {len(runs)} data files into {merged}")
    command = ["verilator_coverage", "--write", merged] + runs
    if subprocess.run(command).returncode != 0:
        fail_now("verilator_coverage could not merge the data")
    # Annotate the HDL points only, because a testbench point names a C++ source by the path
    # that its compiler saw, which need not be readable from here
    hdl_only = os.path.join(args.out, "merged_hdl.dat")
    with open(merged, errors="replace") as source, open(hdl_only, "w") as target:
        for line in source:
            match = re.search(r"\001f\002([^\001']*)", line)
            if match and not match.group(1).endswith(HDL_SUFFIXES):
                continue
            target.write(line)
    annotate = os.path.join(args.out, "annotate")
    command = ["verilator_coverage", "--annotate", annotate, "--annotate-points", hdl_only]
    if subprocess.run(command, stdout=subprocess.DEVNULL).returncode != 0:
        fail_now("verilator_coverage could not annotate the sources")
    print(f"coverage: annotated sources in {annotate}")

    # Take the union over instances, parameter sets and tests of each point of the RTL
    rtl_points = {}
    cover_points = collections.Counter()
    cover_units = {}
    bench_points = set()
    for point in read_points(merged):
        kind = point.get("t", "")
        if kind == "user":
            module = point.get("page", "").split("/", 1)[-1].split("__")[0]
            name = f"{module}.{point.get('o', '')}"
            cover_points[name] += point["count"]
            cover_units[name] = module
            if not point.get("f", "").endswith(HDL_SUFFIXES):
                bench_points.add(name)
            continue
        if kind not in RTL_TYPES:
            continue
        path = os.path.normpath(point.get("f", ""))
        key = (path, int(point.get("l", 0)), point.get("n", ""), kind, point.get("o", ""))
        rtl_points[key] = max(rtl_points.get(key, 0), point["count"])

    # Drop excluded points, each exclusion naming a file and the text of its line, the whole
    # file, or a file that carries no point at all
    sources = {}
    excluded = set()
    pointless = set()
    for path, text, reason, number in read_tsv(args.exclusions, 3):
        path = os.path.normpath(path)
        if text in (WHOLE_FILE, NO_POINTS):
            keys = [key for key in rtl_points if key[0] == path]
            if text == NO_POINTS and keys:
                errors.append(f"exclusion line {number}: {path} has {len(keys)} points")
            elif text == NO_POINTS and has_statements(path):
                errors.append(f"exclusion line {number}: {path} has procedural code, so it must "
                              "have points")
            elif text == NO_POINTS:
                pointless.add(path)
            elif not keys:
                errors.append(f"exclusion line {number}: {path} has no point to exclude")
            excluded.update(keys)
            continue
        if path not in sources:
            if not os.path.isfile(path):
                errors.append(f"exclusion line {number}: {path} does not exist")
                continue
            with open(path) as handle:
                sources[path] = handle.read().split("\n")
        lines = {index + 1 for index, line in enumerate(sources[path]) if text in line}
        keys = [key for key in rtl_points if key[0] == path and key[1] in lines]
        if not keys:
            errors.append(f"exclusion line {number}: no point of {path} is on a line with '{text}'")
        excluded.update(keys)
    print(f"coverage: {len(excluded)} points excluded by {args.exclusions}")

    # Count lines and branches per unit and file
    per_file = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = collections.defaultdict(list)
    outside = collections.defaultdict(lambda: [0, 0])
    listed_set = set(listed)
    for key, count in rtl_points.items():
        path, line, _, kind, comment = key
        if not path.startswith(rtl_dir + os.sep) or key in excluded:
            continue
        if path not in listed_set and not path.endswith(".vh"):
            outside[path][1] += 1
            outside[path][0] += 1 if count else 0
            continue
        figures = []
        if kind == "line":
            figures.append("line")
        if kind == "branch" or comment in ARM_COMMENTS:
            figures.append("branch")
        for figure in figures:
            per_file[path][figure][1] += 1
            if count:
                per_file[path][figure][0] += 1
        if not count:
            missed[path].append((line, kind, comment))
    for path in listed:
        if path not in per_file and path not in pointless:
            errors.append(f"{path} is in {args.top_list} but has no coverage data")
    per_unit = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "files": 0,
                                                "files_listed": []})
    for path in listed:
        per_unit[unit_of(path, rtl_dir, prefixes)]["files_listed"].append(path)
    for path, figures in per_file.items():
        unit = unit_of(path, rtl_dir, prefixes)
        per_unit[unit]["files"] += 1
        for kind in RTL_TYPES:
            for column in (0, 1):
                per_unit[unit][kind][column] += figures[kind][column]
    total = {"line": [0, 0], "branch": [0, 0], "files": len(per_file), "files_listed": []}
    for figures in per_unit.values():
        for kind in RTL_TYPES:
            for column in (0, 1):
                total[kind][column] += figures[kind][column]

    # Read the known gaps
    gaps = {}
    for kind, name, figure, reason, number in read_tsv(args.known_gaps, 4):
        if kind not in ("unit", "point", "row"):
            errors.append(f"known gap line {number}: kind {kind} is not unit, point or row")
        gaps[(kind, name)] = (figure, reason, number)
    used = set()

    # Judge units and the total against the threshold
    report = []
    report.append(f"{'Unit':<10} {'Files':>5} {'Lines':>16} {'Branches':>16} {'Cover points':>13}  Verdict")
    rows = sorted(per_unit.items()) + [("total", total)]
    unit_points = collections.defaultdict(lambda: [0, 0])
    bench_figures = collections.defaultdict(lambda: [0, 0])
    for name, count in cover_points.items():
        module = cover_units[name]
        if name in bench_points:
            bench_figures[module][1] += 1
            bench_figures[module][0] += 1 if count else 0
            continue
        stem = module.split("_")
        unit = stem[1] if len(stem) > 2 and stem[0] == "kn" and stem[-1] == "chk" else module
        unit_points[unit][1] += 1
        unit_points["total"][1] += 1
        if count:
            unit_points[unit][0] += 1
            unit_points["total"][0] += 1
    for name, figures in rows:
        line = percent(*figures["line"])
        branch = percent(*figures["branch"])
        short = line < THRESHOLD or branch < THRESHOLD
        gap = gaps.get(("unit", name))
        if gap:
            used.add(("unit", name))
        no_points = figures["files_listed"] and all(path in pointless for path in figures["files_listed"])
        if not figures["line"][1] + figures["branch"][1] and no_points:
            verdict = "no points, every file listed as continuous assignments only"
        elif not figures["line"][1] + figures["branch"][1]:
            verdict = "FAIL, no coverage data"
            errors.append(f"unit {name} has no coverage data")
        elif short and gap:
            verdict = f"known gap ({gap[1]})"
        elif short:
            verdict = "FAIL, below 90%"
            errors.append(f"unit {name}: lines {line:.1f}%, branches {branch:.1f}%, below {THRESHOLD:.0f}%")
        elif gap:
            verdict = "FAIL, listed as a known gap but reaches 90%"
            errors.append(f"unit {name} reaches {THRESHOLD:.0f}% but is listed as a known gap")
        else:
            verdict = "pass"
        hit, count = unit_points.get(name, (0, 0))
        report.append(f"{name:<10} {figures['files']:>5} "
                      f"{figures['line'][0]:>6}/{figures['line'][1]:<6}{line:5.1f}% "
                      f"{figures['branch'][0]:>6}/{figures['branch'][1]:<6}{branch:5.1f}% "
                      f"{hit:>6}/{count:<6}  {verdict}")

    # Count the testbench cover points of each bench
    report.append("")
    report.append(f"{'Testbench':<16} {'Cover points':>13}")
    for module, (hit, count) in sorted(bench_figures.items()):
        report.append(f"{module:<16} {hit:>6}/{count:<6}")
    hit = sum(figures[0] for figures in bench_figures.values())
    count = sum(figures[1] for figures in bench_figures.values())
    report.append(f"{'total':<16} {hit:>6}/{count:<6}")

    # Judge the cover points named by the test plans
    plan_lines = []
    real_rows = 0
    all_rows = 0
    named = set()
    seen_rows = set()
    for plan in args.plan:
        title = os.path.splitext(os.path.basename(plan))[0]
        plan_rows = read_plan_rows(plan)
        if not plan_rows:
            errors.append(f"{plan} has no table with a Cover point column")
        for case, names in plan_rows:
            all_rows += 1
            row_key = ("row", f"{title}:{case}")
            if row_key in seen_rows:
                errors.append(f"{title} has two rows named {case}")
            seen_rows.add(row_key)
            if not names:
                if row_key in gaps:
                    used.add(row_key)
                    plan_lines.append(f"  {title} {case}: no cover point, known gap ({gaps[row_key][1]})")
                else:
                    plan_lines.append(f"  {title} {case}: FAIL, no cover point and not a known gap")
                    errors.append(f"{title} {case} has no cover point and is not a known gap")
                continue
            real_rows += 1
            if row_key in gaps:
                used.add(row_key)
                errors.append(f"{title} {case} has a cover point but is listed as a row without one")
            for name in names:
                named.add(name)
                point_key = ("point", name)
                if name not in cover_points:
                    verdict = "FAIL, no such point in the data"
                    errors.append(f"{title} {case}: cover point {name} is not in the coverage data")
                elif cover_points[name] and point_key in gaps:
                    used.add(point_key)
                    verdict = f"hit {cover_points[name]} times, FAIL, listed as a known gap"
                    errors.append(f"cover point {name} is hit but listed as a known gap")
                elif cover_points[name]:
                    verdict = f"hit {cover_points[name]} times"
                elif point_key in gaps:
                    used.add(point_key)
                    verdict = f"missed, known gap ({gaps[point_key][1]})"
                else:
                    verdict = "FAIL, missed"
                    errors.append(f"{title} {case}: cover point {name} was never hit")
                plan_lines.append(f"  {title} {case}: {name} {verdict}")
    for key, (figure, reason, number) in gaps.items():
        if key not in used:
            errors.append(f"known gap line {number} ({key[0]} {key[1]}) matches nothing in this run")

    # Write the uncovered points of each file for closing the gaps
    uncovered = os.path.join(args.out, "uncovered.txt")
    with open(uncovered, "w") as handle:
        for path in sorted(missed):
            for line, kind, comment in sorted(missed[path]):
                handle.write(f"{path}:{line}: {kind} {comment}\n")

    # Print and keep the report
    text = ["Coverage of the RTL over the tests of make test", ""] + report + [""]
    text.append(f"Test plan rows: {all_rows}, {real_rows} with a cover point")
    text += plan_lines
    other = sorted(set(cover_points) - named)
    text.append("")
    text.append(f"Cover points not named by a test plan: {len(other)}")
    text += [f"  {name}: {'hit ' + str(cover_points[name]) + ' times' if cover_points[name] else 'missed'}"
             for name in other]
    text.append("")
    text.append(f"RTL files outside {args.top_list}, not counted: {len(outside)}")
    text += [f"  {path}: {hit}/{count} points" for path, (hit, count) in sorted(outside.items())]
    text.append("")
    text.append(f"Uncovered points, one per line, in {uncovered}")
    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write("\n".join(text) + "\n")
    print("\n".join(text))
    if errors:
        print(f"coverage: FAIL, {len(errors)} errors:")
        for error in errors:
            print(f"  {error}")
        sys.exit(1)
    print("coverage: pass")


if __name__ == "__main__":
    main()
