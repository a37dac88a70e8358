#!/usr/bin/env python3
"""Merge and check the coverage counts of the last test run: coverage.py TESTDIR RESULT..."""
import collections
import os
import re
import shutil
import subprocess
import sys

BOUND = 90.0
EXCLUSIONS = "dv/coverage/exclusions.txt"
KNOWN = "dv/known_failures.txt"
errors = []


def read_known():
    known = {}
    for line in open(KNOWN):
        if line.strip() and not line.startswith("#"):
            name, _, reason = line.rstrip("\n").partition("\t")
            known[name] = reason
    return known


def normal(text):
    return " ".join(text.split())


def find_line(source, lines, text, number, after=0):
    """Line number of the one line below line `after` that contains text."""
    found = [i + 1 for i, line in enumerate(lines) if normal(text) in normal(line)]
    if len(found) != 1:
        where = "not found" if not found else "found on lines " + " ".join(map(str, found))
        errors.append(f"{EXCLUSIONS}:{number}: '{text}' {where} in {source}, "
                      "it must occur exactly once")
        return None
    if found[0] <= after:
        errors.append(f"{EXCLUSIONS}:{number}: '{text}' is not below line {after} of {source}")
        return None
    return found[0]


def read_exclusions():
    """Spans of excluded lines, each found by the text of its first line and
    by the text of its last line or its line count."""
    spans = []
    for number, line in enumerate(open(EXCLUSIONS), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.rstrip("\n").split("\t")
        if len(fields) != 4 or not fields[1].strip() or not fields[3].strip():
            errors.append(f"{EXCLUSIONS}:{number}: expected file, first line, last line or count, "
                          "and reason")
            continue
        source, first_text, last_text = fields[0], fields[1], fields[2].strip()
        if not os.path.isfile(source):
            errors.append(f"{EXCLUSIONS}:{number}: no file {source}")
            continue
        lines = open(source).read().splitlines()
        first = find_line(source, lines, first_text, number)
        if first is None:
            continue
        if not last_text:
            last = first
        elif last_text.isdigit():
            last = first + int(last_text) - 1
            if int(last_text) == 0 or last > len(lines):
                errors.append(f"{EXCLUSIONS}:{number}: {last_text} lines from line {first} "
                              f"do not fit in {source}")
                continue
        else:
            last = find_line(source, lines, last_text, number, first)
            if last is None:
                continue
        spans.append([source, first, last, 0])
    return spans


def excluded(spans, source, line):
    span = next((s for s in spans if s[0] == source and s[1] <= line <= s[2]), None)
    if span:
        span[3] += 1
    return span is not None


def read_info(path, spans):
    """Line counts of the RTL from an lcov file, less the exclusions."""
    lines = {}
    source = None
    for record in open(path):
        kind, _, value = record.strip().partition(":")
        if kind == "SF":
            source = os.path.relpath(value)
        elif kind == "DA" and source.startswith("rtl/"):
            line, count = map(int, value.split(",")[:2])
            if not excluded(spans, source, line):
                lines[(source, line)] = lines.get((source, line), 0) + count
        elif kind not in ("TN", "DA", "BRDA", "BRF", "BRH", "end_of_record"):
            errors.append(f"{path}: line not understood: {record.strip()}")
    return lines


def read_data(path, spans):
    """Branch arms of the RTL by place, and cover points by module and label,
    each summed over instances and benches."""
    branches, points = {}, collections.Counter()
    for record in open(path):
        match = re.fullmatch(r"C '(.*)' (\d+)\n", record)
        if not match:
            if not record.startswith("#"):
                errors.append(f"{path}: line not understood: {record.strip()}")
            continue
        fields = dict(item.split("\x02", 1) for item in match[1].split("\x01")[1:])
        count = int(match[2])
        if fields["t"] == "user":
            points[fields["page"].split("/", 1)[1] + "." + fields["o"]] += count
        elif fields["t"] == "branch" and fields["f"].startswith("rtl/"):
            if not excluded(spans, fields["f"], int(fields["l"])):
                key = (fields["f"], int(fields["l"]), fields["n"], fields["o"])
                branches[key] = branches.get(key, 0) + count
    return branches, points


def unit_of(key):
    return key[0].split("/")[1]


def figures(table):
    """Hit and total per unit, and in total."""
    counts = collections.defaultdict(lambda: [0, 0])
    for key, count in table.items():
        for name in (unit_of(key), "total"):
            counts[name][0] += count > 0
            counts[name][1] += 1
    return counts


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 100.0


def declared_points():
    names = set()
    for name in sorted(os.listdir("dv/check")):
        module = None
        for line in open(os.path.join("dv/check", name)):
            found = re.match(r"\s*module\s+(\w+)", line)
            module = found[1] if found else module
            found = re.match(r"\s*(\w+)\s*:\s*cover property", line)
            if found:
                names.add(f"{module}.{found[1]}")
    return names


def main():
    testdir, results = sys.argv[1], list(dict.fromkeys(sys.argv[2:]))
    tool = shutil.which("verilator_coverage")
    if not tool:
        sys.exit("coverage: verilator_coverage not found")
    known = read_known()
    spans = read_exclusions()
    outdir = os.path.join(os.path.dirname(os.path.abspath(testdir)), "coverage")
    os.makedirs(outdir, exist_ok=True)

    # Data files of the passing runs
    data = collections.defaultdict(list)
    for result in results:
        build = os.path.basename(os.path.dirname(result))
        run = f"{build}/{os.path.basename(result)[:-7]}"
        counts = os.path.join(result[:-7], "coverage.dat")
        if not os.path.exists(result):
            errors.append(f"no result for {run}, run make test first")
        elif not open(result).read().startswith("PASS"):
            print(f"not counted: {run} did not pass")
        elif not os.path.exists(counts):
            errors.append(f"no coverage data for {run}")
        else:
            data[build].append(counts)
    if not data:
        errors.append("no coverage data")

    # Merge per build, then over both
    tables = {}
    for build in sorted(data) + ["merged"]:
        inputs = data[build] if build != "merged" else [f"{outdir}/{b}.dat" for b in sorted(data)]
        merged = f"{outdir}/{build}.dat"
        command = [tool, "--write", merged, "--write-info", f"{outdir}/{build}.info", *inputs]
        if subprocess.run(command, stdout=subprocess.DEVNULL).returncode != 0:
            errors.append(f"verilator_coverage failed on {build}")
            continue
        for span in spans:
            span[3] = 0
        lines = read_info(f"{outdir}/{build}.info", spans)
        branches, points = read_data(merged, spans)
        tables[build] = (lines, branches)
    for span in spans:
        if span[3] == 0:
            errors.append(f"{EXCLUSIONS}: {span[0]} {span[1]}-{span[2]} excludes nothing")
    if errors or "merged" not in tables:
        sys.exit("coverage: FAILED\n  " + "\n  ".join(errors))

    # Figures per unit and build
    builds = [b for b in tables]
    table = {b: [figures(t) for t in tables[b]] for b in builds}
    units = sorted(table["merged"][0], key=lambda u: (u == "total", u))
    print("lines and branches covered, percent (points):")
    print(f"  {'unit':8}" + "".join(f"{b + ' lines':>22}{b + ' branches':>22}" for b in builds))
    for unit in units:
        cells = ""
        for b in builds:
            for kind in table[b]:
                pair = kind.get(unit, [0, 0])
                cells += f"{percent(pair):>11.1f} ({pair[0]:>4}/{pair[1]:>4})" if pair[1] else f"{'-':>22}"
        print(f"  {unit:8}{cells}")

    # Least covered files and largest uncovered runs of lines, merged
    lines, branches = tables["merged"]
    files = collections.defaultdict(lambda: [0, 0])
    for key, count in lines.items():
        files[key[0]][0] += count > 0
        files[key[0]][1] += 1
    print("least covered files (lines, merged):")
    for name, pair in sorted(files.items(), key=lambda f: percent(f[1]))[:10]:
        print(f"  {percent(pair):5.1f}  {pair[1] - pair[0]:4} missed  {name}")
    blocks, start = [], None
    for key in sorted(lines) + [("", 0)]:
        if lines.get(key, 1) == 0 and start and start[0] == key[0]:
            start[2] += 1
            start[3] = key[1]
        else:
            if start:
                blocks.append(start)
            start = [key[0], key[1], 1, key[1]] if lines.get(key, 1) == 0 else None
    with open(f"{outdir}/uncovered.txt", "w") as handle:
        for block in blocks:
            handle.write(f"{block[0]}:{block[1]}-{block[3]}\t{block[2]} lines\n")
        for key in sorted(k for k, count in branches.items() if count == 0):
            handle.write(f"{key[0]}:{key[1]}\tbranch {key[3]}\n")
    print(f"largest uncovered blocks (all in {outdir}/uncovered.txt):")
    for block in sorted(blocks, key=lambda b: -b[2])[:12]:
        print(f"  {block[2]:4} lines  {block[0]}:{block[1]}-{block[3]}")

    # Cover points of the test plan
    failed = False
    print("cover points (hits over both builds):")
    for name in sorted(declared_points() | set(points)):
        known_miss = known.get(f"coverage/{name}")
        print(f"  {points.get(name, 0):10}  {name}" + (f"  (known: {known_miss})" if known_miss else ""))
        if name not in points:
            print(f"coverage: {name} is in no bench")
            failed = True
        elif points[name] == 0 and not known_miss:
            print(f"coverage: {name} never hit")
            failed = True

    # Merged figures against the bound
    for kind, pair in zip(("lines", "branches"), table["merged"]):
        figure = percent(pair["total"])
        if figure >= BOUND:
            print(f"coverage/{kind}: {figure:.1f} % bound {BOUND:.0f}")
        elif f"coverage/{kind}" in known:
            print(f"known miss coverage/{kind}: {figure:.1f} % bound {BOUND:.0f} ({known[f'coverage/{kind}']})")
        else:
            print(f"coverage/{kind}: {figure:.1f} % below the bound of {BOUND:.0f}")
            failed = True
    print("coverage: FAILED" if failed else "coverage: PASSED")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
