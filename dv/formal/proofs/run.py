#!/usr/bin/env python3
"""Run the SymbiYosys proofs side by side, or each proof against its deliberate test bug."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
PROOF_DIR = os.path.relpath(HERE, ROOT)
FAULTS = os.path.join(HERE, "faults.tsv")

# The sby file sets each proof's own limit. This one catches a solver that ignores it.
HARD_TIMEOUT = 400


def tasks_of(sby_file):
    out = subprocess.run(["sby", "--dumptasks", sby_file], capture_output=True, text=True,
                         check=True, cwd=HERE)
    tasks = out.stdout.split()
    stem = os.path.splitext(os.path.basename(sby_file))[0]
    if not tasks:
        return [(stem, sby_file, None)]
    return [(f"{stem}_{task}", sby_file, task) for task in tasks]


def all_proofs():
    proofs = []
    for name in sorted(os.listdir(HERE)):
        if name.endswith(".sby"):
            proofs.extend(tasks_of(name))
    return proofs


def make_tree(tree):
    """Copy what the proofs read, so a fault never lands in the project."""
    if os.path.exists(tree):
        shutil.rmtree(tree)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(tree, "rtl"))
    shutil.copytree(HERE, os.path.join(tree, PROOF_DIR),
                    ignore=shutil.ignore_patterns("__pycache__"))


def apply_fault(tree, path, old, new):
    target = os.path.join(tree, path)
    with open(target) as handle:
        text = handle.read()
    if text.count(old) != 1:
        raise RuntimeError(f"{path}: '{old}' found {text.count(old)} times, expected once")
    with open(target, "w") as handle:
        handle.write(text.replace(old, new))


def config_value(config, key):
    match = re.search(rf"^\s*{key}\s+(\S+)", config, re.MULTILINE)
    return match.group(1) if match else None


def run_proof(tree, proof):
    name, sby_file, task = proof
    cwd = os.path.join(tree, PROOF_DIR)
    command = ["sby", "-f", sby_file] + ([task] if task else [])
    workdir = os.path.join(cwd, name)
    start = time.time()
    try:
        result = subprocess.run(command, cwd=cwd, capture_output=True, text=True,
                                timeout=HARD_TIMEOUT)
        log = result.stdout + result.stderr
    except subprocess.TimeoutExpired:
        return name, "?", "?", "?", "TIMEOUT", time.time() - start
    seconds = time.time() - start

    status = "ERROR"
    status_file = os.path.join(workdir, "status")
    if os.path.exists(status_file):
        with open(status_file) as handle:
            words = handle.read().split()
            status = words[0] if words else "ERROR"
    if status == "ERROR" and "DONE (TIMEOUT" in log:
        status = "TIMEOUT"

    mode, depth, engine = "?", "?", "?"
    config_file = os.path.join(workdir, "config.sby")
    if os.path.exists(config_file):
        with open(config_file) as handle:
            config = handle.read()
        mode = config_value(config, "mode") or "?"
        found = re.search(r"^\[engines\]\s*\n\s*(\S+ \S+)", config, re.MULTILINE)
        engine = found.group(1) if found else "?"
        depth = config_value(config, "depth") or "20"
        # A pass in mode prove holds for every depth: pdr finds an invariant, and smtbmc
        # passes only when its k-induction closes at the given length
        if mode == "prove" and engine.startswith("abc"):
            depth = "unbounded"
        elif mode == "prove":
            depth = f"unbounded (k={depth})" if status == "PASS" else f"k={depth}"
    return name, mode, engine, depth, status, seconds


def run_all(build, jobs, selected):
    tree = os.path.join(build, "tree")
    make_tree(tree)
    proofs = [proof for proof in all_proofs() if not selected or proof[0] in selected]
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for name, mode, engine, depth, status, seconds in pool.map(lambda p: run_proof(tree, p),
                                                                   proofs):
            print(f"{name:24s} {mode:6s} {engine:13s} depth {depth:16s} {status:8s} "
                  f"{seconds:6.1f} s", flush=True)
            # The mutant runner counts a line that starts with FAIL as a failing check
            if status == "FAIL":
                print(f"FAIL {name} (counterexample)", flush=True)
            failed += status != "PASS"
    print(f"{len(proofs) - failed} passed, {failed} failed")
    return 1 if failed or not proofs else 0


def run_fault(build, proofs, index, row):
    tree = os.path.join(build, f"fault_{index}")
    make_tree(tree)
    apply_fault(tree, row["file"], row["old"], row["new"])
    result = run_proof(tree, proofs[row["proof"]])
    shutil.rmtree(tree)
    return result


def run_faults(build, jobs):
    proofs = {proof[0]: proof for proof in all_proofs()}
    with open(FAULTS) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    missed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_fault, build, proofs, index, row)
                   for index, row in enumerate(rows)]
        for row, future in zip(rows, futures):
            name, _, _, _, status, seconds = future.result()
            # Only a counterexample counts as caught, never a time-out or an error
            verdict = "caught" if status == "FAIL" else "MISSED"
            missed += status != "FAIL"
            print(f"{name:24s} {row['file']}: {verdict} ({status}, {seconds:.1f} s)", flush=True)
    print(f"{len(rows) - missed} caught, {missed} missed")
    return 1 if missed or not rows else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "2")))
    parser.add_argument("--faults", action="store_true",
                        help="run each proof against its deliberate test bug in faults.tsv")
    parser.add_argument("proofs", nargs="*")
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)
    build = os.path.abspath(args.build)
    if shutil.which("sby") is None:
        print("missing tool: sby")
        return 1
    if args.faults:
        return run_faults(build, args.jobs)
    return run_all(build, args.jobs, set(args.proofs))


if __name__ == "__main__":
    sys.exit(main())
