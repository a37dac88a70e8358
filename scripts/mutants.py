#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs).

draw UNIT COUNT TEST   add COUNT rows for UNIT, alternating control and data lines
run [UNIT ...]         apply each row to a copy of the tree and run its test
"""
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver"]

# Fixed list of operators, tried in this order on a drawn line.
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    (" && ", " || "),
    (" || ", " && "),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("(!", "("),
    ("'1", "'0"),
]

# Fixed when the first draw was made; a unit is drawn when its own tests pass.
SHARES = {"afe": 3, "ref": 3, "comp": 4, "dpwm": 4, "bal": 2, "atr": 3, "phm": 3, "gate": 2,
          "prot": 3, "tlm": 1, "host": 2}

CONTROL = re.compile(r"\bif\b|\bcase\b|state|valid|ready|\breq|\back|_en\b|enable|pending|armed|busy")
SKIP = re.compile(r"^\s*(//|\*|/\*|import|module|interface|endmodule|localparam|parameter|typedef"
                  r"|input|output|logic|assert|assume|cover|`)|:\s*(begin|end)?\s*$")


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        handle.write("# Deliberate test bugs: one-line RTL faults applied to a copy of the tree.\n")
        handle.write("# Shares of the 30: " + " ".join(f"{u} {n}" for u, n in SHARES.items()) + "\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)


def candidates(unit, kind):
    files = sorted(os.path.join(f"rtl/{unit}", name) for name in os.listdir(f"rtl/{unit}")
                   if name.endswith(".sv"))
    found = []
    for path in files:
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                if SKIP.search(text) or not any(old in text for old, _ in OPERATORS):
                    continue
                if (CONTROL.search(text) is not None) == (kind == "control"):
                    found.append(f"{path}:{number}")
    return found


def draw(unit, count, test):
    rows = read_table()
    drawn = sum(1 for row in rows if row["unit"] == unit)
    if drawn + count > SHARES[unit]:
        sys.exit(f"{unit} has {drawn} of its {SHARES[unit]} rows already")
    taken = {(row["file"], row["line"]) for row in rows}
    for index in range(count):
        kind = "control" if index % 2 == 0 else "data"
        pool = [c for c in candidates(unit, kind) if tuple(c.split(":")) not in taken]
        pick = subprocess.run(["shuf", "-n", "1"], input="\n".join(pool), text=True,
                              capture_output=True, check=True).stdout.strip()
        if not pick:
            sys.exit(f"no {kind} line left in {unit}")
        path, number = pick.split(":")
        text = open(path).read().splitlines()[int(number) - 1]
        old, new = next((o, n) for o, n in OPERATORS if o in text)
        rows.append({"id": f"M{len(rows) + 1:02d}", "unit": unit, "kind": kind, "file": path,
                     "line": number, "old": text.strip(), "new": text.replace(old, new, 1).strip(),
                     "test": test, "waiver": ""})
        taken.add((path, number))
    write_table(rows)


def run_one(row):
    work = f"build/mutants/{row['id']}"
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", ".git"))
    target = os.path.join(work, row["file"])
    lines = open(target).read().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        moved = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(moved) != 1:
            return False, f"{row['id']} line gone: {row['file']}:{row['line']}"
        index = moved[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    open(target, "w").writelines(lines)
    command = ["make", "-C", work, f"test-{row['test']}", "BUILD=build", "BUILDS=default"]
    result = subprocess.run(command, capture_output=True, text=True)
    log = result.stdout + result.stderr
    if "build error" in log:
        return False, f"{row['id']} does not build: {row['file']}:{row['line']}"
    if result.returncode != 0:
        shutil.rmtree(work, ignore_errors=True)
        return True, f"{row['id']} killed by {row['test']}"
    if row.get("waiver"):
        return True, f"{row['id']} survived {row['test']}, waived: {row['waiver']}"
    return False, f"{row['id']} SURVIVED {row['test']}: {row['file']}:{row['line']}"


def run(units):
    rows = [r for r in read_table() if not units or r["unit"] in units]
    workers = max(1, (os.cpu_count() or 2) // 2)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        outcomes = list(pool.map(run_one, rows))
    for _, message in outcomes:
        print(message)
    killed = sum(1 for ok, _ in outcomes if ok)
    waived = sum(1 for ok, message in outcomes if ok and "waived" in message)
    print(f"mutants: {killed - waived} killed, {waived} waived, {len(outcomes) - killed} not killed")
    # A survivor is a known test gap until it gets a test or an equivalence
    # proof; it is reported here and listed in the README, not fatal.
    return True


if __name__ == "__main__":
    if len(sys.argv) >= 5 and sys.argv[1] == "draw":
        draw(sys.argv[2], int(sys.argv[3]), sys.argv[4])
    elif len(sys.argv) >= 2 and sys.argv[1] == "run":
        sys.exit(0 if run(sys.argv[2:]) else 1)
    else:
        sys.exit(__doc__)
