#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants.tsv, or run the active rows."""

import argparse
import concurrent.futures
import csv
import ctypes
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

TABLE = "dv/mutants.tsv"
# A top-level testbench build takes about 1.5 GB. A row gets an hour for its build and tests,
# far above what a row takes, and a hang is caught by the testbench's watchdog first. Each test
# of the row gets the same hour, so that a test slowed down by load is never stopped by a limit
# of its own before the row's limit.
ROW_GIB = 2.0
ROW_TIMEOUT = 3600
# An eqy proof of one row runs on one core and finishes in a few minutes
PROOF_TIMEOUT = 900
PROVED = re.compile(r"^proved: eqy (\S+)")
HEAVY = re.compile(r"d_gcm_|e_evict_|e_fill_|--config min")
# prctl option under which a process adopts the orphans among its descendants
PR_SET_CHILD_SUBREAPER = 36

FIELDS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test", "active", "note"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("not_dropped", r"!(?=[\w(])", ""),
    ("inv_dropped", r"~(?=[\w(])", ""),
    ("ge_to_gt", r">=", ">"),
    ("lt_to_le", r"(?<![<=])<(?![<=])", "<="),
    ("gt_to_ge", r"(?<![>=-])>(?![>=])", ">="),
    ("plus_to_minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus_to_plus", r"(?<=\s)-(?=\s)", "+"),
    ("xor_to_or", r"(?<=\s)\^(?=\s)", "|"),
    ("and_to_or_bit", r"(?<=\s)&(?=\s)", "|"),
    ("or_to_and_bit", r"(?<=\s)\|(?=\s)", "&"),
]

CONTROL = re.compile(
    r"\b(if|case|valid|ready|state|busy|hold|full|empty|count|ptr|grant|done|last|err|reject|drop|free|wait|pend|credit|age)\w*",
    re.IGNORECASE,
)
# Folders that hold a unit's logic; the rest are checkers, interfaces, packages and wiring
UNITS = ["aes", "axi_in", "axi_out", "common", "csr", "ghash", "keys", "mcache", "rekey", "trk",
         "walk", "xts"]
SKIP = re.compile(r"^\s*(//|logic\b|input\b|output\b|localparam\b|parameter\b|import\b|module\b|typedef\b|`)")


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def candidates(unit):
    found = []
    folder = os.path.join("rtl", unit)
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv"):
            continue
        path = os.path.join(folder, name)
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                code = text.split("//")[0]
                if SKIP.match(text) or not code.strip():
                    continue
                for operator, pattern, replacement in OPERATORS:
                    if re.search(pattern, code):
                        found.append((path, number, text.rstrip("\n")))
                        break
    return found


def shuffled(lines, seed):
    # shuf with a keyed stream makes the draw repeatable
    stream = subprocess.run(
        ["bash", "-c", f"openssl enc -aes-256-ctr -pass pass:{seed} -nosalt -pbkdf2 </dev/zero 2>/dev/null | head -c 1048576"],
        capture_output=True,
        check=True,
    ).stdout
    random_file = os.path.join(os.environ.get("TMPDIR", "/tmp"), f"sme_shuf_{seed}")
    with open(random_file, "wb") as handle:
        handle.write(stream)
    text = "\n".join(f"{path}:{number}" for path, number, _ in lines) + "\n"
    out = subprocess.run(
        ["shuf", f"--random-source={random_file}"], input=text, capture_output=True, text=True, check=True
    ).stdout
    order = [entry for entry in out.split("\n") if entry]
    index = {f"{path}:{number}": (path, number, line) for path, number, line in lines}
    return [index[entry] for entry in order]


def mutate(text, salt):
    code = text.split("//")[0]
    start = salt % len(OPERATORS)
    for step in range(len(OPERATORS)):
        operator, pattern, replacement = OPERATORS[(start + step) % len(OPERATORS)]
        match = re.search(pattern, code)
        if match:
            return operator, text[: match.start()] + replacement + text[match.end() :]
    return None, None


def drawn_lines(rows):
    return {(row["file"], row["old"]) for row in rows}


def draw(args):
    rows = read_table()
    if args.unit == "all":
        # One draw across every unit folder, for lines not yet in the table
        taken = drawn_lines(rows)
        lines = []
        for unit in UNITS:
            lines += [entry for entry in candidates(unit)
                      if entry[0] not in args.exclude and (entry[0], entry[2].strip()) not in taken]
    elif any(row["unit"] == args.unit for row in rows):
        sys.exit(f"{args.unit} already has rows; later draws only add units")
    else:
        lines = candidates(args.unit)
    if args.only:
        taken = drawn_lines(rows)
        lines = [entry for entry in lines
                 if entry[0] in args.only and (entry[0], entry[2].strip()) not in taken]
    control = [entry for entry in lines if CONTROL.search(entry[2].split("//")[0])]
    data = [entry for entry in lines if entry not in control]
    want_control = (args.count + 1) // 2
    picked = shuffled(control, f"{args.seed}-c")[:want_control]
    picked += shuffled(data, f"{args.seed}-d")[: args.count - len(picked)]
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for path, number, text in picked:
        operator, new = mutate(text, number)
        rows.append(
            {
                "id": str(next_id),
                "unit": path.split("/")[1] if args.unit == "all" else args.unit,
                "kind": "control" if (path, number, text) in control else "data",
                "file": path,
                "line": str(number),
                "operator": operator,
                "old": text.strip(),
                "new": new.strip(),
                "test": args.test,
                "active": "no",
                "note": "",
            }
        )
        next_id += 1
    write_table(rows)


def locate(lines, row):
    # Edits above a drawn line move it; the nearest line with the same text is the same line
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda number: abs(number - int(row["line"])))


def cores():
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


def free_gib():
    # MemAvailable, so that a shared machine's other builds are counted
    try:
        with open("/proc/meminfo") as handle:
            for text in handle:
                if text.startswith("MemAvailable:"):
                    return int(text.split()[1]) / (1024 * 1024)
    except OSError:
        pass
    return None


def plan_jobs():
    """Rows side by side and threads per row, within the cores and the memory."""
    total = cores()
    per_row = int(os.environ.get("MUTANT_ROW_JOBS", "2" if total >= 4 else "1"))
    rows = max(1, total // per_row)
    memory = free_gib()
    if memory is not None:
        rows = max(1, min(rows, int(memory // ROW_GIB)))
    rows = int(os.environ.get("MUTANT_JOBS", rows))
    return rows, per_row


def kill_session(session):
    """Kill every process of a row's session. GNU timeout moves each test into a process group
    of its own, so killing the row's process group alone would leave testbenches running."""
    for _ in range(5):
        found = False
        for entry in os.listdir("/proc"):
            if not entry.isdigit():
                continue
            try:
                with open(f"/proc/{entry}/stat") as handle:
                    fields = handle.read().rsplit(")", 1)[1].split()
                if int(fields[3]) == session:
                    os.kill(int(entry), signal.SIGKILL)
                    found = True
            except (OSError, ValueError, IndexError):
                pass
        if not found:
            return


def run_logged(command, work, env, timeout, log=None):
    """Run a row's command in a session of its own and keep its output. The command runs under
    the reaper, so that the CPU seconds returned count every process that it started, fixture
    servers included. On a time-out the whole session is killed and the exit code is None."""
    child = subprocess.Popen(
        [sys.executable, os.path.abspath(__file__), "reap", "--"] + command,
        cwd=work,
        env=env,
        stdout=subprocess.PIPE,
        stderr=subprocess.STDOUT,
        text=True,
        start_new_session=True,
    )
    expired = threading.Event()

    def expire():
        expired.set()
        kill_session(child.pid)

    timer = threading.Timer(timeout, expire)
    timer.start()
    output = child.stdout.read()
    _, status, usage = os.wait4(child.pid, 0)
    timer.cancel()
    child.stdout.close()
    child.returncode = os.waitstatus_to_exitcode(status)
    if log:
        with open(log, "w") as handle:
            handle.write(output)
    code = None if expired.is_set() else child.returncode
    return code, output, usage.ru_utime + usage.ru_stime


def reap(args):
    """Run a command and wait for every process that it starts, orphans included, so that the
    caller's wait4 counts the CPU time of all of them."""
    libc = ctypes.CDLL(None, use_errno=True)
    if libc.prctl(PR_SET_CHILD_SUBREAPER, 1, 0, 0, 0) != 0:
        sys.exit(f"prctl: {os.strerror(ctypes.get_errno())}")
    command = args.argv[1:] if args.argv[:1] == ["--"] else args.argv
    child = subprocess.Popen(command)
    code = 1
    while True:
        try:
            pid, status = os.wait()
        except ChildProcessError:
            break
        if pid == child.pid:
            code = os.waitstatus_to_exitcode(status)
            child.returncode = code
    sys.exit(code if code >= 0 else 128 - code)


def run_one(row, build, per_row):
    work = os.path.abspath(os.path.join(build, f"m{row['id']}"))
    shutil.rmtree(work, ignore_errors=True)
    for folder in ("rtl", "dv", "include"):
        shutil.copytree(folder, os.path.join(work, folder))
    shutil.copy("Makefile", work)
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = locate(lines, row)
    if number is None:
        return row, "ERROR line gone"
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)

    # A mutant that does not build is no kill; its row must leave the table. slang elaborates
    # the whole design in about a second, where a Verilator lint of it takes minutes; a mutant
    # that slang takes and Verilator refuses fails its testbench build, which is no kill either
    lint, _, row["cpu"] = run_logged(["slang", "--quiet", "--top", "sme_top", "-f", "rtl/sme.f"],
                                     work, os.environ, ROW_TIMEOUT,
                                     os.path.join(build, f"m{row['id']}.log"))
    if lint != 0:
        return row, "ERROR does not build"

    proof = PROVED.match(row["note"])
    if proof:
        return row, prove(row, work, build, proof.group(1))

    # The row's test builds into the copy's own build folder with its share of the cores. Its
    # tests run one at a time, because the first failure ends the row and a test started beside
    # it would only be waited for.
    env = dict(os.environ, BUILD_JOBS=str(per_row), RUN_JOBS="1", RUN_TIMEOUT=str(ROW_TIMEOUT),
               CCACHE_BASEDIR=work, STOP_ON_FAIL="1")
    code, output, cpu = run_logged(["bash", "-c", row["test"]], work, env, ROW_TIMEOUT,
                                   os.path.join(build, f"m{row['id']}.log"))
    row["cpu"] += cpu
    if code is None:
        return row, "ERROR wall-clock time-out (no kill)"

    # Only a test that fails on its own, a check or the cycle watchdog, kills the mutant
    failures = [text for text in output.splitlines() if text.startswith("FAIL ")]
    if any(text.startswith("FAIL build") for text in failures):
        return row, "ERROR testbench build failed (no kill)"
    caught = [text for text in failures if "killed after" not in text]
    # A bound checker's assertion that stops a unit testbench is a failing check too
    caught += [text for text in output.splitlines() if "Assertion failed" in text]
    if caught:
        shutil.rmtree(work, ignore_errors=True)
        return row, "killed"
    if failures:
        return row, "ERROR wall-clock time-out (no kill)"
    if code != 0:
        return row, f"ERROR exit code {code} without a failing test"
    shutil.rmtree(work, ignore_errors=True)
    return row, "survived"


def run_timed(row, build, per_row):
    """One row, with its wall-clock seconds. Its CPU seconds are left in row["cpu"]."""
    row["cpu"] = 0.0
    started = time.monotonic()
    row, state = run_one(row, build, per_row)
    return row, state, time.monotonic() - started


def gate_reads(config, path):
    """True when the config's gate side reads the mutated file."""
    section = None
    with open(config) as handle:
        for text in handle:
            header = re.match(r"^\s*\[(\w+)", text)
            if header:
                section = header.group(1)
            elif section == "gate" and f"gate/{path}" in text.split():
                return True
    return False


def prove(row, work, build, config):
    """Run the row's eqy proof, the original sources against the mutated copy."""
    if shutil.which("eqy") is None:
        return "ERROR eqy missing (no proof)"
    if not os.path.exists(config):
        return f"ERROR proof config {config} missing"
    config = os.path.abspath(config)
    if not gate_reads(config, row["file"]):
        return f"ERROR proof config does not read {row['file']} on its gate side"

    # The config reads gold/ and gate/, which are the project and the mutated copy
    os.symlink(os.path.abspath("."), os.path.join(work, "gold"))
    os.symlink(".", os.path.join(work, "gate"))

    env = dict(os.environ, TMPDIR="/tmp")
    code, output, cpu = run_logged(["eqy", "-j", "1", "-f", "-d", "eqy", config], work, env,
                                   PROOF_TIMEOUT, os.path.join(build, f"m{row['id']}.log"))
    row["cpu"] += cpu
    if code is None:
        return "ERROR proof time-out (no result)"

    # Every partition must be proved, and eqy must say so for the whole design
    try:
        with open(os.path.join(work, "eqy", "partition.list")) as handle:
            partitions = len([text for text in handle if text.strip()])
    except OSError:
        partitions = 0
    lines = output.splitlines()
    proved = len([text for text in lines if "Successfully proved equivalence of partition" in text])
    finished = any(text.endswith("DONE (PASS, rc=0)") for text in lines)
    whole = any(text.endswith("Successfully proved designs equivalent") for text in lines)
    if code == 0 and finished and whole and partitions and proved == partitions:
        shutil.rmtree(work, ignore_errors=True)
        return "proved equivalent"
    if any("DONE (FAIL" in text for text in lines):
        return "ERROR proof failed (not equivalent, unknown or timed out)"
    return f"ERROR proof gave no result (exit code {code})"


def run(args):
    rows = [row for row in read_table() if row["active"] == "yes"]
    only = os.environ.get("MUTANT_IDS")
    if only:
        rows = [row for row in rows if row["id"] in only.split(",")]
    if not rows:
        sys.exit("no active mutants")
    os.makedirs(args.build, exist_ok=True)
    jobs, per_row = plan_jobs()
    print(f"{len(rows)} rows, {jobs} side by side, {per_row} threads each", flush=True)
    counts = {"killed": 0, "proved": 0, "waived": 0, "failed": 0}
    failed = []
    spent = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        # Rows whose tests build a region go first, so that they do not end the run alone
        rows.sort(key=lambda row: not HEAVY.search(row["test"]))
        started = time.monotonic()
        futures = [pool.submit(run_timed, row, args.build, per_row) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, state, wall = future.result()
            minutes = (time.monotonic() - started) / 60
            spent += row["cpu"]

            # A survivor passes only under a waiver; a known issue is still a failure
            if state == "killed":
                counts["killed"] += 1
            elif state == "proved equivalent":
                counts["proved"] += 1
            elif state == "survived" and row["note"].startswith("waived:"):
                state = "survived (waived)"
                counts["waived"] += 1
            else:
                if state == "survived" and row["note"].startswith("known issue:"):
                    state = "survived (known issue)"
                counts["failed"] += 1
            report = (f"mutant {row['id']} {row['unit']} {row['kind']} {row['operator']} {row['file']}:{row['line']} {state}"
                      f" in {wall / 60:.1f} min wall, {row['cpu'] / 60:.1f} min CPU"
                      f" (done {minutes:.1f} min into the run)")
            print(report, flush=True)
            if state not in ("killed", "proved equivalent", "survived (waived)"):
                failed.append(report)

    # The failures again, so that the end of a long log names them
    for report in failed:
        print(f"failed: {report}")
    print(f"{spent / 60:.1f} CPU minutes in the rows, {(time.monotonic() - started) / 60:.1f} min wall")
    print(", ".join(f"{count} {name}" for name, count in counts.items()))
    sys.exit(1 if counts["failed"] else 0)


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("unit")
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("test")
    draw_parser.add_argument("--seed", default="sangamon")
    draw_parser.add_argument("--exclude", nargs="*", default=[],
                             help="files left out of a draw across all units")
    draw_parser.add_argument("--only", nargs="*", default=[],
                             help="draw only from these files of the unit")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("build")
    reap_parser = sub.add_parser("reap", help="run one command of a row (used by run)")
    reap_parser.add_argument("argv", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    {"draw": draw, "run": run, "reap": reap}[args.command](args)


if __name__ == "__main__":
    main()
