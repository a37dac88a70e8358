#!/usr/bin/env python3
"""Run the SymbiYosys proofs of dv/formal, or check that each one can fail.

prove [JOB ...]   run every proof job (or the named ones); all must pass
faults [ID ...]   apply each deliberate fault of dv/formal/faults.tsv to a copy
                  of the tree and require its proof to fail on its property,
                  with the row's engine where it names one
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import time

JOB_DIR = "dv/formal"
FAULTS = "dv/formal/faults.tsv"
SECONDS = 300
FAULT_DEPTH = 24  # base case of a faulty copy, deep enough to reach every fault


def jobs():
    return sorted(f[:-4] for f in os.listdir(JOB_DIR) if f.endswith(".sby"))


def sby(tree, job, work):
    """Run one job from tree; return (status, seconds, failed properties)."""
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(os.path.dirname(work), exist_ok=True)
    env = dict(os.environ, TMPDIR="/tmp")
    start = time.time()
    try:
        proc = subprocess.run(["sby", "-f", "-d", work, os.path.join(JOB_DIR, job + ".sby")],
                              cwd=tree, env=env, capture_output=True, text=True, timeout=SECONDS)
        out = proc.stdout + proc.stderr
        rc = proc.returncode
    except subprocess.TimeoutExpired:
        return "TIMEOUT", time.time() - start, set()
    seconds = time.time() - start
    done = re.search(r"DONE \((\w+)", out)
    status = done.group(1) if done else "ERROR"
    if rc != 0 and status == "PASS":
        status = "ERROR"
    failed = set(re.findall(r"failed assertion \S+\.(\w+)", out))
    return status, seconds, failed


def prove(args):
    names = args.names or jobs()
    bad = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        runs = {n: pool.submit(sby, ".", n, os.path.abspath(os.path.join(args.work, n)))
                for n in names}
        for name in names:
            status, seconds, failed = runs[name].result()
            note = " ".join(sorted(failed))
            print(f"formal {name:12s} {status:8s} {seconds:6.1f} s {note}")
            bad += status != "PASS"
    print(f"formal: {len(names) - bad} of {len(names)} jobs proved")
    return 1 if bad else 0


def fault(row, work):
    """Apply one fault to a copy of rtl/ and dv/formal/ and run its job."""
    tree = os.path.join(work, row["id"], "tree")
    shutil.rmtree(tree, ignore_errors=True)
    for part in ("rtl", JOB_DIR):
        shutil.copytree(part, os.path.join(tree, part))
    path = os.path.join(tree, row["file"])
    with open(path) as f:
        text = f.read()
    if text.count(row["old"]) != 1:
        return "NOT APPLIED", 0.0, set()
    with open(path, "w") as f:
        f.write(text.replace(row["old"], row["new"]))

    # A short induction can leave a fault undecided, so the copy checks a
    # longer base case and must then show a counterexample.
    job = os.path.join(tree, JOB_DIR, row["job"] + ".sby")
    with open(job) as f:
        text = f.read()
    text = re.sub(r"^depth \d+$", f"depth {FAULT_DEPTH}", text, flags=re.M)
    text = text.replace("read_slang ", "read_slang -D VGV_FAULT_RUN ")
    if row["engine"]:
        text = re.sub(r"(\[engines\]\n)[^\n]*", lambda m: m.group(1) + row["engine"], text)
    with open(job, "w") as f:
        f.write(text)
    return sby(tree, row["job"], os.path.join(work, row["id"], "run"))


def faults(args):
    with open(FAULTS, newline="") as f:
        rows = [r for r in csv.DictReader(f, delimiter="\t") if not args.names
                or r["id"] in args.names]
    work = os.path.abspath(args.work)
    bad = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        runs = {r["id"]: pool.submit(fault, r, work) for r in rows}
        for row in rows:
            status, seconds, failed = runs[row["id"]].result()
            caught = status == "FAIL" and row["property"] in failed
            print(f"fault {row['id']:4s} {row['job']:12s} {row['property']:22s} "
                  f"{'caught' if caught else 'MISSED ' + status:14s} {seconds:6.1f} s")
            bad += not caught
    print(f"formal faults: {len(rows) - bad} of {len(rows)} caught")
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("command", choices=["prove", "faults"])
    parser.add_argument("names", nargs="*")
    parser.add_argument("--work", default="build/formal")
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    return prove(args) if args.command == "prove" else faults(args)


if __name__ == "__main__":
    sys.exit(main())
