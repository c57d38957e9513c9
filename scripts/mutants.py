#!/usr/bin/env python3
"""Draw and run one-line RTL mutants."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "waiver"]
TIMEOUT = 3600
PROOF_PREFIXES = ("eqy:", "proof:")
NOTE = ("# Deliberate test bugs: each row is a one-line RTL fault that is applied to a copy of\n"
        "# the tree, never to the product, and must be caught by the test named in its row.\n")

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("lt-le", r" < ", " <= "),
    ("gt-ge", r" > ", " >= "),
    ("inc-dec", r"\+ 1\b", "- 1"),
    ("dec-inc", r"- 1\b", "+ 1"),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("band-bor", r" & ", " | "),
    ("bor-band", r" \| ", " & "),
    ("xor-and", r" \^ ", " & "),
    ("drop-not", r"!(?!=)", ""),
    ("drop-inv", r"~(?=[A-Za-z_(])", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state|valid|ready|grant|start|abort|done|busy|enable|en|live|kill|"
    r"dirty|reorg|drop|pending|active|wait|count|stall|due|inflight|pop|push|full|empty)\w*",
    re.IGNORECASE)


def candidate(text):
    """Return the first operator that applies to a logic line, or None."""
    body = text.split("//")[0]
    stripped = body.strip()
    if not stripped or stripped.startswith(("module", "input", "output", "parameter",
                                            "localparam", "import", "`", "typedef",
                                            "function", "endfunction", "logic ")):
        return None
    for name, pattern, repl in OPERATORS:
        if re.search(pattern, body):
            return name, pattern, repl
    return None


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        handle.write(NOTE)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def shuf(lines, count, seed):
    """Pick lines with coreutils shuf on a fixed random source."""
    source = os.path.join("/tmp", f"obm_mutant_seed_{seed}")
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True,
                            check=True)
    return [line for line in result.stdout.splitlines() if line]


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max([int(row["id"][1:]) for row in rows], default=0)
    pools = {"control": [], "data": []}
    for path in args.files:
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, start=1):
                if (path, str(number)) in taken or candidate(text) is None:
                    continue
                kind = "control" if CONTROL_WORDS.search(text.split("//")[0]) else "data"
                pools[kind].append(f"{path}:{number}")
    control_count = (args.count + 1) // 2
    picks = [("control", p) for p in shuf(pools["control"], control_count, args.seed)]
    picks += [("data", p) for p in shuf(pools["data"], args.count - len(picks), args.seed + 1)]
    for kind, pick in picks:
        path, number = pick.rsplit(":", 1)
        with open(os.path.join(ROOT, path)) as handle:
            text = handle.readlines()[int(number) - 1].rstrip("\n")
        name, pattern, repl = candidate(text)
        new = re.sub(pattern, repl, text, count=1)
        rows.append({"id": f"M{next_id:02d}", "unit": args.unit, "file": path, "line": number,
                     "kind": kind, "operator": name, "old": text.strip(), "new": new.strip(),
                     "test": args.test, "waiver": ""})
        print(f"drew M{next_id:02d} {path}:{number} {name}")
        next_id += 1
    write_table(rows)


def make_env(work):
    # Drop the jobserver and variables of the calling make, so the copy builds alone
    env = dict(os.environ, CCACHE_BASEDIR=work)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        env.pop(name, None)
    return env


def run_one(row, build, build_jobs):
    """Apply one mutant to a copy of the tree, run its test and record the outcome."""
    record = os.path.join(build, f"{row['id']}.outcome")
    if os.path.exists(record):
        os.remove(record)
    row, outcome = apply_and_test(row, build, build_jobs)
    with open(record, "w") as handle:
        handle.write(outcome + "\n")
    prune(os.path.join(build, row["id"], "build"))
    return row, outcome


def prune(folder):
    """Delete a judged mutant's build output but its logs, since each copy takes 250 MB."""
    for directory, _, names in os.walk(folder):
        for name in names:
            if not name.endswith(".log"):
                os.remove(os.path.join(directory, name))


def apply_and_test(row, build, build_jobs):
    if row["waiver"].startswith(PROOF_PREFIXES):
        proof = argparse.Namespace(id=row["id"], build=build)
        return row, "equivalent" if equiv(proof) == 0 else "not proved"
    work = os.path.join(build, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in ("Makefile", "rtl", "dv", "syn"):
        source = os.path.join(ROOT, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(work, item))
        elif os.path.exists(source):
            shutil.copy(source, work)
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        moved = [number for number, text in enumerate(lines, 1) if text.strip() == row["old"]]
        return row, f"line moved to {moved}" if moved else "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(target, "w") as handle:
        handle.writelines(lines)
    # Stop the test at its first error, since one is enough to catch the mutant. The build keeps
    # the optimization of its test's build, so that every file the mutant leaves unchanged comes
    # from the compiler cache.
    command = ["make", "-s", "BUILD=build", f"JOBS={build_jobs}", "RUN_FLAGS=+stop_on_error",
               f"test-{row['test']}"]
    process = subprocess.Popen(command, cwd=work, stdout=subprocess.PIPE,
                               stderr=subprocess.PIPE, text=True, env=make_env(work),
                               start_new_session=True)
    try:
        stdout, stderr = process.communicate(timeout=TIMEOUT)
        result = argparse.Namespace(stdout=stdout, stderr=stderr, returncode=process.returncode)
    except subprocess.TimeoutExpired:
        # A wall-clock time-out is never a kill. One before the test started is no build.
        os.killpg(process.pid, 9)
        partial, _ = process.communicate()
        partial = partial or b""
        if isinstance(partial, bytes):
            partial = partial.decode(errors="replace")
        return row, "timed out" if "run: " in partial else "no build"
    log = result.stdout + result.stderr
    with open(os.path.join(work, "mutant.log"), "w") as handle:
        handle.write(log)
    if "build: " in log and re.search(r"%Error|error:", log) and "run: " not in log:
        return row, "no build"
    if result.returncode == 0:
        return row, "survived"
    return row, "killed"


def run(args):
    rows = read_table()
    if not rows:
        print("mutants: table is empty")
        return 1 if not args.allow_empty else 0
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
        if not rows:
            print(f"mutants: no row {' '.join(args.only)} in the table")
            return 1
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome in pool.map(lambda r: run_one(r, build, args.build_jobs), rows):
            print(f"mutant {row['id']} {row['file']}:{row['line']} {row['operator']} "
                  f"test {row['test']}: {outcome}", flush=True)
    return 0 if args.only else report(args)


def report(args):
    """Judge the recorded outcomes of every row of the table."""
    rows = read_table()
    outcomes = []
    for row in rows:
        path = os.path.join(os.path.abspath(args.build), f"{row['id']}.outcome")
        try:
            with open(path) as handle:
                outcome = handle.read().strip()
        except OSError:
            outcome = "not run"
        outcomes.append((row, outcome))
    killed = [row for row, outcome in outcomes if outcome == "killed"]
    proved = [row for row, outcome in outcomes if outcome == "equivalent"]
    waived = [row for row, outcome in outcomes
              if outcome == "survived" and row["waiver"]
              and not row["waiver"].startswith(PROOF_PREFIXES)]
    failed = [(row, outcome) for row, outcome in outcomes
              if row not in killed + proved + waived]
    print(f"mutants: {len(killed)} killed, {len(proved)} proved equivalent, {len(waived)} waived, "
          f"{len(failed)} survived, not built or not proved, of {len(outcomes)}")
    for row in waived:
        print(f"mutants: {row['id']} waived: {row['waiver']}")
    for row, outcome in failed:
        print(f"mutants: {row['id']} not caught ({outcome})")
    if not rows:
        print("mutants: table is empty")
        return 1
    if len(waived) > 2:
        print("mutants: more than two waivers")
        return 1
    return 1 if failed else 0


def proof_command(row_id, work):
    """Return the command for the proof script of a row, by its suffix."""
    folder = os.path.join(ROOT, "dv", "mutants", "equiv")
    log = os.path.join(work, "proof.log")
    kinds = [
        (".eqy", lambda path: ["eqy", "-f", path, "-d", "eqy"]),
        (".ys", lambda path: ["yosys", "-q", "-l", log, "-s", path]),
        (".tcl", lambda path: ["yosys", "-q", "-l", log, "-c", path]),
    ]
    found = [(suffix, command) for suffix, command in kinds
             if os.path.exists(os.path.join(folder, row_id + suffix))]
    if len(found) != 1:
        return None
    suffix, command = found[0]
    return command(os.path.join(folder, row_id + suffix))


def equiv(args):
    """Prove a surviving mutant equivalent from dv/mutants/equiv/<id>.eqy, .ys or .tcl."""
    row = next(row for row in read_table() if row["id"] == args.id)
    work = os.path.abspath(os.path.join(args.build, "equiv", row["id"]))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(os.path.join(work, "mutant"))
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))
    command = proof_command(row["id"], work)
    if command is None:
        print(f"equiv {row['id']}: no single proof script in dv/mutants/equiv")
        print(f"equiv {row['id']}: not proved")
        return 1
    with open(os.path.join(ROOT, row["file"])) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        print(f"equiv {row['id']}: line gone")
        return 1
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(os.path.join(work, "mutant", os.path.basename(row["file"])), "w") as handle:
        handle.writelines(lines)
    print(f"equiv {row['id']}: {command[0]} on {row['file']}:{row['line']}", flush=True)

    # A proof that runs out of time is not proved
    try:
        returncode = subprocess.run(command, cwd=work, timeout=TIMEOUT).returncode
    except subprocess.TimeoutExpired:
        print(f"equiv {row['id']}: timed out after {TIMEOUT} s")
        returncode = 1
    print(f"equiv {row['id']}: {'proved equivalent' if returncode == 0 else 'not proved'}")
    return returncode


def renumber(args):
    """Follow rows whose line moved since the last commit, by the same occurrence of its text."""
    rows = read_table()
    problems = 0
    for row in rows:
        with open(os.path.join(ROOT, row["file"])) as handle:
            now = [text.strip() for text in handle]
        index = int(row["line"]) - 1
        if index < len(now) and now[index] == row["old"]:
            continue
        committed = subprocess.run(["git", "show", f"HEAD:{row['file']}"], cwd=ROOT,
                                   capture_output=True, text=True).stdout.splitlines()
        before = [number for number, text in enumerate(committed, 1)
                  if text.strip() == row["old"]]
        after = [number for number, text in enumerate(now, 1) if text == row["old"]]
        if not after:
            print(f"renumber {row['id']}: line gone from {row['file']}, the row leaves the table")
            problems += 1
        elif int(row["line"]) in before and len(before) == len(after):
            moved = after[before.index(int(row["line"]))]
            print(f"renumber {row['id']}: {row['file']} line {row['line']} moved to {moved}")
            row["line"] = str(moved)
        else:
            print(f"renumber {row['id']}: {row['file']} line {row['line']} is ambiguous, "
                  f"text now at {after}")
            problems += 1
    write_table(rows)
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("files", nargs="+")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--only", nargs="*")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    run_parser.add_argument("--build-jobs", type=int, default=2)
    run_parser.add_argument("--allow-empty", action="store_true")
    sub.add_parser("renumber")
    report_parser = sub.add_parser("report")
    report_parser.add_argument("--build", default="build/mutants")
    equiv_parser = sub.add_parser("equiv")
    equiv_parser.add_argument("id")
    equiv_parser.add_argument("--build", default="build/mutants")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "equiv":
        return equiv(args)
    if args.command == "report":
        return report(args)
    if args.command == "renumber":
        return renumber(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
