#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs).

draw UNIT [COUNT] [TEST]  add rows for UNIT, alternating control and data lines
run [UNIT ...]            apply each row to a copy of the tree and run its test
prune                     move rows whose old text is gone or ambiguous out of the table
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time

TABLE = "dv/mutants/mutants.tsv"
REMOVED = "dv/mutants/removed.tsv"
PROOFS = "dv/mutants/eqy"
PROOF_SECONDS = 600
KNOWN = "dv/known_failures.txt"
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

# Test a new row names until a faster one is found to kill it
DEFAULT_TEST = {"afe": "afe_smoke", "ref": "ref_smoke", "comp": "comp_unit", "dpwm": "dpwm_unit",
                "phm": "phm_offsets", "gate": "dpwm_smoke", "host": "host_directed"}

CONTROL = re.compile(r"\bif\b|\bcase\b|state|valid|ready|\breq|\back|_en\b|enable|pending|armed|busy")
SKIP = re.compile(r"^\s*(//|\*|/\*|import|module|interface|endmodule|localparam|parameter|typedef"
                  r"|input|output|logic|assert|assume|cover|`)|:\s*(begin|end)?\s*$")


def normal(text):
    return " ".join(text.split())


def read_table(path=TABLE):
    if not os.path.exists(path):
        return []
    with open(path, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        handle.write("# Deliberate test bugs: one-line RTL faults applied to a copy of the tree.\n")
        handle.write("# Shares of the 30: " + " ".join(f"{u} {n}" for u, n in SHARES.items()) + "\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def locate(row, lines):
    """Index of the row's old text, and a note when it is not on the hinted line.
    Of several copies the one nearest the hint is taken, and a tie is no match."""
    hint = int(row["line"]) - 1
    found = [i for i, text in enumerate(lines) if normal(text) == normal(row["old"])]
    if not found:
        return None, "old text gone"
    nearest = sorted(found, key=lambda i: abs(i - hint))
    if len(nearest) > 1 and abs(nearest[0] - hint) == abs(nearest[1] - hint):
        return None, (f"old text ambiguous at lines {nearest[0] + 1} and {nearest[1] + 1}, "
                      f"equally near line {hint + 1}")
    notes = []
    if nearest[0] != hint:
        notes.append(f"moved from line {row['line']} to {nearest[0] + 1}")
    if len(found) > 1:
        notes.append(f"nearest of {len(found)} copies")
    return nearest[0], ", ".join(notes)


def table_errors(rows):
    """Rows that cannot be applied as written, each with its reason."""
    errors = []
    for row in rows:
        if not os.path.isfile(row["file"]):
            errors.append(f"{row['id']}: no file {row['file']}")
            continue
        if not row["line"].isdigit():
            errors.append(f"{row['id']}: line hint {row['line']} is not a number")
            continue
        index, note = locate(row, open(row["file"]).read().splitlines())
        if index is None:
            errors.append(f"{row['id']}: {note} in {row['file']} (hint line {row['line']}): "
                          f"{row['old']}")
        if row["test"] == "eqy" and not os.path.isfile(os.path.join(PROOFS, f"{row['id']}.eqy")):
            errors.append(f"{row['id']}: no proof {PROOFS}/{row['id']}.eqy")
    return errors


# DRAW
def candidates(unit, kind):
    folder = f"rtl/{unit}"
    if not os.path.isdir(folder):
        sys.exit(f"no RTL folder {folder}")
    found = []
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv"):
            continue
        path = os.path.join(folder, name)
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                if SKIP.search(text) or not any(old in text for old, _ in OPERATORS):
                    continue
                if (CONTROL.search(text) is not None) == (kind == "control"):
                    found.append((path, number, text.rstrip("\n")))
    return found


def next_id():
    """Ids are never reused, so rows that left the table still count."""
    used = [0]
    for name in (TABLE, REMOVED):
        if os.path.exists(name):
            used += [int(line[1:].split("\t", 1)[0]) for line in open(name)
                     if re.match(r"M\d+\t", line)]
    return max(used) + 1


def draw(unit, count, test):
    if unit not in SHARES:
        sys.exit(f"unknown unit {unit}")
    rows = read_table()
    drawn = sum(1 for row in rows if row["unit"] == unit)
    if count is None:
        count = SHARES[unit] - drawn
    if count <= 0 or drawn + count > SHARES[unit]:
        sys.exit(f"{unit} has {drawn} of its {SHARES[unit]} rows already")
    test = test or DEFAULT_TEST.get(unit, "top_closed_loop")
    taken = {(row["file"], normal(row["old"])) for row in rows}
    first_id = next_id()
    for index in range(drawn, drawn + count):
        kind = "control" if index % 2 == 0 else "data"
        pool = [f"{path}:{number}" for path, number, text in candidates(unit, kind)
                if (path, normal(text)) not in taken]
        pick = subprocess.run(["shuf", "-n", "1"], input="\n".join(pool), text=True,
                              capture_output=True, check=True).stdout.strip()
        if not pick:
            sys.exit(f"no {kind} line left in {unit}")
        path, number = pick.rsplit(":", 1)
        text = open(path).read().splitlines()[int(number) - 1]
        old, new = next((o, n) for o, n in OPERATORS if o in text)
        row = {"id": f"M{first_id + index - drawn:02d}", "unit": unit, "kind": kind, "file": path,
               "line": number, "old": text.strip(), "new": text.replace(old, new, 1).strip(),
               "test": test, "waiver": ""}
        rows.append(row)
        taken.add((path, normal(text)))
        print("\t".join(row[f] for f in FIELDS))
    write_table(rows)


# RUN
def known_mutants():
    known = set()
    if os.path.exists(KNOWN):
        for line in open(KNOWN):
            if line.startswith("mutants/"):
                known.add(line.split("\t")[0].split("/", 1)[1].strip())
    return known


def copy_tree(work):
    def skip(folder, names):
        if os.path.abspath(folder) != os.path.abspath("."):
            return [n for n in names if n == "__pycache__"]
        return [n for n in names if n in (".git", "__pycache__") or
                (n.startswith("build") and os.path.isdir(n))]

    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(".", work, ignore=skip)


def end_session(session):
    for entry in os.listdir("/proc"):
        if entry.isdigit():
            try:
                if os.getsid(int(entry)) == session:
                    os.kill(int(entry), signal.SIGKILL)
            except OSError:
                pass


def prove(row, work):
    """Equivalence of the mutated copy to the tree, by the row's eqy script."""
    script = open(os.path.join(PROOFS, f"{row['id']}.eqy")).read()
    script = script.replace("GOLD/", os.path.abspath(".") + "/")
    script = script.replace("GATE/", os.path.abspath(work) + "/")
    config = os.path.join(work, "proof.eqy")
    open(config, "w").write(script)
    # A proof that runs past its time is undecided, never proved. The solver runs in a
    # session of its own, and the whole session is ended, because eqy starts its make in a
    # process group of its own that a group kill would leave running.
    process = subprocess.Popen(["eqy", "-f", config, "-d", os.path.join(work, "eqy")],
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True)
    try:
        log, _ = process.communicate(timeout=PROOF_SECONDS)
    except subprocess.TimeoutExpired:
        end_session(process.pid)
        process.communicate()
        return "undecided"
    result = process
    open(os.path.join(work, "eqy.log"), "w").write(log)
    if result.returncode == 0 and re.search(r"Successfully proved designs equivalent", log):
        return "proved"
    return "not proved"


def run_one(row, root, jobserver, timeout):
    start = time.time()
    work = os.path.join(root, row["id"])
    lines = open(row["file"]).read().splitlines(keepends=True)
    index, note = locate(row, lines)
    copy_tree(work)
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    open(os.path.join(work, row["file"]), "w").writelines(lines)
    where = f"{row['file']}:{index + 1}" + (f" ({note})" if note else "")

    if row["test"] == "eqy":
        outcome = prove(row, work)
    else:
        # The result file is made directly, because the test-NAME target would start a job
        # pool of its own instead of drawing on the shared one.
        result = os.path.join("build", "test", "default", f"{row['test']}.result")
        command = ["make", "-C", work, "--no-print-directory", result, "BUILD=build",
                   "BUILDS=default"]
        env = dict(os.environ, TEST_TIMEOUT=str(timeout),
                   MAKEFLAGS=f"-j --jobserver-auth={jobserver[0]},{jobserver[1]}")
        subprocess.run(command, capture_output=True, text=True, env=env, pass_fds=jobserver)
        result = os.path.join(work, result)
        text = open(result).read() if os.path.exists(result) else ""
        if text.startswith("PASS"):
            outcome = "survived"
        elif "build error" in text:
            outcome = "does not build"
        elif "time-out" in text:
            outcome = "timed out"
        elif text.startswith("FAIL"):
            outcome = "killed"
        else:
            outcome = "no result"
    if outcome in ("killed", "proved"):
        shutil.rmtree(work, ignore_errors=True)
    return row, outcome, where, int(time.time() - start)


def workers_for(cores):
    try:
        with open("/proc/meminfo") as handle:
            info = dict(line.split(":", 1) for line in handle)
        memory_gb = int(info["MemAvailable"].split()[0]) // (1024 * 1024)
    except (OSError, KeyError, ValueError):
        memory_gb = 4
    # A row holds a compile job or a simulation, and a top-bench compile job takes up to
    # about 1.5 GB.
    return max(1, min(cores, memory_gb // 2))


def run(units, root, timeout):
    rows = [r for r in read_table() if not units or r["unit"] in units]
    # The longest rows start first: proofs, which use no bench, then top-level tests, which
    # compile the largest one.
    rows.sort(key=lambda r: (r["test"] != "eqy", not r["test"].startswith("top_"), r["id"]))

    # A row that cannot be placed is an error of the table, and nothing runs
    errors = table_errors(rows)
    for error in errors:
        print(f"mutants: table error: {error}")
    if errors:
        print(f"mutants: FAILED, {TABLE} has rows that cannot be placed, fix or prune them")
        return False

    known = known_mutants()
    start = time.time()
    cores = os.cpu_count() or 2
    workers = workers_for(cores)
    print(f"mutants: {len(rows)} rows, {workers} at a time, {cores} shared compile jobs")

    # Every row makes its result under one GNU make job pool. Each row runs one job of its
    # own, and the pool lends further compile jobs to whichever bench has files to compile,
    # which is mostly the last and largest one.
    jobserver = os.pipe()
    os.write(jobserver[1], b"+" * cores)
    bad = 0
    counts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = [pool.submit(run_one, row, root, jobserver, timeout) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, outcome, where, seconds = future.result()
            label = outcome
            if outcome == "survived" and row.get("waiver"):
                label = "survived, waived"
            counts[label] = counts.get(label, 0) + 1
            line = f"{row['id']} {label} ({row['test']}, {seconds}s): {where}"
            if label in ("killed", "proved", "survived, waived"):
                print(line)
            elif row["id"] in known:
                print(line + " [known]")
            else:
                print(line + " [FAIL]")
                bad += 1
    print("mutants: " + ", ".join(f"{n} {label}" for label, n in sorted(counts.items())) +
          f" in {int(time.time() - start)}s")
    return bad == 0


def prune():
    rows = read_table()
    keep, gone = [], []
    for row in rows:
        index, note = locate(row, open(row["file"]).read().splitlines()
                             if os.path.exists(row["file"]) else [])
        if index is None:
            gone.append(dict(row, waiver=f"removed: {note}"))
            print(f"{row['id']} leaves the table: {note}")
        else:
            keep.append(row)
    if gone:
        removed = read_table(REMOVED) + gone
        with open(REMOVED, "w", newline="") as handle:
            handle.write("# Rows that left the mutant table, with the reason in the last column.\n")
            writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t",
                                    lineterminator="\n")
            writer.writeheader()
            writer.writerows(removed)
        write_table(keep)


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("unit")
    p_draw.add_argument("count", type=int, nargs="?")
    p_draw.add_argument("test", nargs="?")
    p_run = sub.add_parser("run")
    p_run.add_argument("units", nargs="*")
    p_run.add_argument("--work", default="build/mutants")
    p_run.add_argument("--timeout", type=int, default=900, help="seconds per test run")
    sub.add_parser("prune")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.unit, args.count, args.test)
    elif args.command == "run":
        os.makedirs(args.work, exist_ok=True)
        sys.exit(0 if run(args.units, args.work, args.timeout) else 1)
    else:
        prune()


if __name__ == "__main__":
    main()
