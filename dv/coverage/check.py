#!/usr/bin/env python3
# Coverage merge and check
import glob
import os
import re
import subprocess
import sys

TARGET = 90.0
COVER_FILE = "rtl/sva/rbh_cover.sv"
EXCLUDE_LIST = "dv/coverage/exclude.lst"
COVER_EXCLUDE_LIST = "dv/coverage/cover_exclude.lst"
TWO_HART_POINTS = {
    "cp_smt2_same_line_stores",
    "cp_smt2_abort_load_on_write",
    "cp_smt2_abort_store_on_read",
    "cp_smt2_abort_store_on_write",
    "cp_smt2_abort_store_beside_load",
    "cp_smt2_abort_store_miss_signature",
    "cp_smt2_woken_line_invalid",
}


def fail(message):
    print(f"coverage: FAILED, {message}")
    sys.exit(1)


def shipped_files():
    files = set()
    for top in ("rbh_top_st", "rbh_top_smt2"):
        pending = [f"rtl/{top}.f"]
        while pending:
            listing = pending.pop()
            with open(listing) as handle:
                for word in handle.read().split():
                    if word == "-f":
                        continue
                    if word.endswith(".f"):
                        pending.append(word)
                    elif word.endswith(".v"):
                        files.add(word)
    return files


def merge(name, inputs, build):
    output = os.path.join(build, name)
    result = subprocess.run(["verilator_coverage", "--write", output] + inputs,
                            capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(output):
        print(result.stdout + result.stderr)
        fail(f"verilator_coverage could not merge {name}")
    return output


# Read one coverage database into points keyed by source position
def read_points(path, root):
    points = {}
    with open(path, errors="replace") as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            body, _, count = text.rstrip("\n").rpartition("' ")
            fields = {}
            for item in body[3:].split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            try:
                hits = int(count)
            except ValueError:
                fail(f"unreadable count in {path}: {text.strip()}")
            name = os.path.relpath(os.path.abspath(fields.get("f", "")), root)
            kind = fields.get("page", "").split("/")[0]
            key = (name, int(fields.get("l", "0")), fields.get("n", ""), kind, fields.get("o", ""))
            entry = points.setdefault(key, [0, fields.get("S", "")])
            entry[0] += hits
    return points


def line_set(spec, first):
    lines = set()
    for part in filter(None, spec.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {first}


# Read a list of a key, maybe a line number, and a reason per line
def read_list(path, fields, usage):
    rows = []
    if not os.path.exists(path):
        fail(f"{path} is missing")
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, fields - 1)
            if len(words) < fields or (fields == 3 and not words[1].isdigit()):
                fail(f"{path}:{number} needs {usage}")
            rows.append(words)
    return rows


def read_exclusions():
    rows = read_list(EXCLUDE_LIST, 3, "a file, a line and a reason")
    return {(name, int(line)): reason for name, line, reason in rows}


# Read the cover point names that the checker declares
def declared_points():
    with open(COVER_FILE) as handle:
        names = re.findall(r"^\s*(cp_\w+)\s*:\s*$", handle.read(), re.MULTILINE)
    if not names:
        fail(f"no cover points declared in {COVER_FILE}")
    return names


def read_cover_exclusions():
    rows = read_list(COVER_EXCLUDE_LIST, 2, "a cover point and a reason")
    return {name: reason for name, reason in rows}


def main():
    build = sys.argv[1] if len(sys.argv) > 1 else "build"
    root = os.getcwd()
    out = os.path.join(build, "coverage")
    os.makedirs(out, exist_ok=True)

    # Find the data of every run
    unit = sorted(glob.glob(f"{build}/unit/*/coverage/*.dat"))
    single = sorted(glob.glob(f"{build}/top/*-st/coverage/*.dat"))
    double = sorted(glob.glob(f"{build}/top/*-smt2/coverage/*.dat"))
    print(f"coverage: {len(unit)} unit, {len(single)} rbh_top_st and {len(double)} rbh_top_smt2 runs")
    if not unit or not single or not double:
        fail("coverage data missing, run make test with COVERAGE=1")

    # Merge and annotate
    merged = merge("merged.dat", unit + single + double, out)
    merged_st = merge("rbh_top_st.dat", single, out)
    merged_smt2 = merge("rbh_top_smt2.dat", double, out)
    annotate = subprocess.run(["verilator_coverage", "--annotate", os.path.join(out, "annotated"),
                               "--annotate-min", "1", merged], capture_output=True, text=True)
    if annotate.returncode != 0:
        print(annotate.stdout + annotate.stderr)
        fail("verilator_coverage could not annotate")
    print(f"coverage: annotated sources in {out}/annotated")

    # Count lines and branches of the shipped RTL
    # A line counts as covered when any block or branch arm spanning it ran.
    # An else arm carries no line span, so it adds only to the branches.
    shipped = shipped_files()
    excluded = read_exclusions()
    points = read_points(merged, root)
    line_hits = {}
    branches = {}
    used = set()
    for (name, line, column, kind, comment), (hits, spec) in points.items():
        if name not in shipped or kind not in ("v_line", "v_branch"):
            continue
        if kind == "v_branch":
            if (name, line) in excluded:
                used.add((name, line))
            else:
                branch = (name, line, column, comment)
                branches[branch] = branches.get(branch, 0) + hits
            if not spec:
                continue
        for number in line_set(spec, line):
            if (name, number) in excluded:
                used.add((name, number))
                continue
            line_hits[(name, number)] = line_hits.get((name, number), False) or hits > 0

    # Every file with procedural code must have been read
    procedural = {name for name in shipped
                  if re.search(r"^\s*always\b", open(name).read(), re.M)}
    missing = sorted(procedural - {name for name, _ in line_hits})
    if missing:
        fail(f"no coverage points read for {' '.join(missing)}")
    stale = sorted(set(excluded) - used)
    for name, number in stale:
        print(f"coverage: exclusion {name}:{number} matches no point")
    if stale:
        fail("stale exclusions")

    # Report per file, then the sums
    print(f"coverage: {'file':28} {'lines':>15} {'branches':>15}")
    totals = [0, 0, 0, 0]
    for name in sorted(shipped):
        lines = [hit for (file, _), hit in line_hits.items() if file == name]
        arms = [hits > 0 for (file, _, _, _), hits in branches.items() if file == name]
        counts = [sum(lines), len(lines), sum(arms), len(arms)]
        totals = [a + b for a, b in zip(totals, counts)]
        print(f"coverage: {name:28} {counts[0]:6}/{counts[1]:<6}  {counts[2]:6}/{counts[3]:<6}")
    if totals[1] == 0 or totals[3] == 0:
        fail("no line or branch points in the shipped RTL")
    line_figure = 100.0 * totals[0] / totals[1]
    branch_figure = 100.0 * totals[2] / totals[3]
    print(f"coverage: lines {totals[0]}/{totals[1]} = {line_figure:.1f} %, "
          f"branches {totals[2]}/{totals[3]} = {branch_figure:.1f} %, "
          f"{len(excluded)} exclusions")

    # Report the cover points per top
    ok = line_figure >= TARGET and branch_figure >= TARGET
    if not ok:
        print(f"coverage: below the {TARGET:.0f} % target")
    per_top = {}
    for top, path in (("rbh_top_st", merged_st), ("rbh_top_smt2", merged_smt2)):
        for (name, _, _, kind, comment), (hits, _) in read_points(path, root).items():
            if name == COVER_FILE and kind == "v_user":
                per_top.setdefault(comment, {}).setdefault(top, 0)
                per_top[comment][top] += hits
    if not per_top:
        fail(f"no cover points of {COVER_FILE} in the data")

    # Every declared point is checked, and one missing from the data counts as missed
    declared = declared_points()
    unknown = sorted(set(per_top) - set(declared))
    if unknown:
        fail(f"cover points in the data but not in {COVER_FILE}: {' '.join(unknown)}")
    unreachable = read_cover_exclusions()
    stale = sorted(set(unreachable) - set(declared))
    if stale:
        fail(f"{COVER_EXCLUDE_LIST} names undeclared points: {' '.join(stale)}")
    missed = 0
    for point in declared:
        top = "rbh_top_smt2" if point in TWO_HART_POINTS else "rbh_top_st"
        hits = per_top.get(point, {}).get(top, 0)
        other = per_top.get(point, {}).get("rbh_top_smt2", 0)
        if point in unreachable:
            verdict = "EXCLUDED-BUT-HIT" if hits else "excluded"
            ok = ok and not hits
        else:
            verdict = "hit" if hits else "MISSED"
            ok = ok and hits > 0
            missed += 0 if hits else 1
        print(f"coverage: cover {point:40} {verdict:8} {hits} in {top}, {other} in rbh_top_smt2")
        if point in unreachable:
            print(f"coverage:   excluded because {unreachable[point]}")
    print(f"coverage: {len(declared)} cover points, {missed} missed, {len(unreachable)} excluded")

    print("coverage: PASS" if ok else "coverage: FAILED")
    sys.exit(0 if ok else 1)


main()
