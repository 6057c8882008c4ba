#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs, applied to copies)."""

import argparse
import csv
import itertools
import os
import random
import re
import subprocess
import sys
import tempfile
import threading
import time

from jobslots import Slots

# a run longer than this is a time-out, never a kill
RUN_LIMIT = 3600

FIELDS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test", "waiver"]

# fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<=\s)<(?=\s)", "<="),
    ("gt-to-ge", r"(?<=\s)>(?=\s)", ">="),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("true-to-false", r"1'b1", "1'b0"),
    ("false-to-true", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("drop-invert", r"~(?=[A-Za-z_(])", ""),
]

CONTROL = re.compile(r"\bif\s*\(|\bcase\s*\(|valid|ready|state|grant|full|empty|busy|done|_d\s*=")
SKIP = re.compile(
    r"^\s*(//|`|input|output|logic|localparam|parameter|typedef|import|module|endmodule|"
    r"function|endfunction|begin|end\b|else\s*begin|\.|\)|\(|for\s*\(|genvar)"
)


def candidates(path):
    rows = []
    macro_depth = 0
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            # assertion macros and their continuation lines are not design logic
            if macro_depth > 0 or "`HG_" in text:
                macro_depth = max(0, macro_depth + text.count("(") - text.count(")"))
                continue
            # reset conditions are left out: inverting one is caught by anything
            if SKIP.match(text) or "HG_" in text or "rst_n" in text or not text.strip():
                continue
            code = text.split("//")[0]
            if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                kind = "control" if CONTROL.search(code) else "data"
                rows.append((path, number, kind, text.rstrip("\n")))
    return rows


def shuf(lines, count, seed):
    # the draw is made by shuf with a seeded random source, so it can be repeated
    with tempfile.NamedTemporaryFile("wb", delete=False) as source:
        source.write(random.Random(seed).randbytes(1 << 16))
    with tempfile.NamedTemporaryFile("w", delete=False) as listing:
        listing.write("\n".join(lines) + "\n")
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source.name}", listing.name],
        check=True, capture_output=True, text=True)
    os.unlink(source.name)
    os.unlink(listing.name)
    return [line for line in result.stdout.splitlines() if line]


def draw(args):
    table = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in table}
    pool = []
    for path in args.files:
        pool += [row for row in candidates(path) if (row[0], str(row[1])) not in taken]
    rng = random.Random(args.seed)
    next_id = 1 + max([int(row["id"][1:]) for row in table] or [0])
    added = []
    control = (args.count + 1) // 2 if args.control is None else args.control
    for kind, count in (("control", control), ("data", args.count - control)):
        keyed = [f"{index}" for index, row in enumerate(pool) if row[2] == kind]
        for index in shuf(keyed, count, args.seed + len(kind)):
            path, number, _, text = pool[int(index)]
            applicable = [op for op in OPERATORS if re.search(op[1], text.split("//")[0])]
            name, pattern, replacement = rng.choice(applicable)
            mutated = re.sub(pattern, replacement, text, count=1)
            added.append({
                "id": f"M{next_id:02d}", "unit": args.unit, "kind": kind, "file": path,
                "line": str(number), "operator": name, "old": text.strip(),
                "new": mutated.strip(), "test": args.test, "waiver": "",
            })
            next_id += 1
    write_table(args.table, table + added)
    for row in added:
        print(f"{row['id']} {row['file']}:{row['line']} {row['operator']}")


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(path, rows):
    with open(path, "w") as handle:
        handle.write("# deliberate test bugs: each row is applied to a copy of the tree, never to rtl/\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def sync_tree(root, copy):
    # the copy keeps the times of unchanged files, so make rebuilds only what
    # the mutant touches, and ccache finds the C++ of unchanged modules
    subprocess.run(["rsync", "-a", "--delete", "--exclude", "build/", "--exclude", ".git/",
                    root + "/", copy + "/"], check=True)


def locate(lines, row):
    # a line that moved since the draw is found again by its text, taking the
    # occurrence nearest to where it was
    number = int(row["line"])
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return 0
    return min(matches, key=lambda match: abs(match - number))


def cache_environment(root, statistics):
    # one cache for every tree; the trees sit under the base directory, so
    # their paths never reach a cache key
    return dict(os.environ, OBJCACHE="ccache", CCACHE_DIR=os.path.join(root, "build", "ccache"),
                CCACHE_BASEDIR=root, CCACHE_NOHASHDIR="1", CCACHE_STATSLOG=statistics)


def cache_counts(statistics):
    hits = misses = 0
    if os.path.exists(statistics):
        for line in open(statistics):
            if line.startswith("#"):
                continue
            if "cache_hit" in line:
                hits += 1
            elif "cache_miss" in line:
                misses += 1
    return hits, misses


def run_make(copy, target, test, log, environment, timeout=None):
    # outside a jobserver every build runs one compile at a time
    jobs = [] if "--jobserver-auth" in environment.get("MAKEFLAGS", "") else ["TEST_JOBS=1", "JOBS=1"]
    with open(log, "a") as output:
        try:
            return subprocess.run(["make", "--no-print-directory", "-C", copy, target, f"TEST={test}",
                                   f"HG_ROOT={copy}"] + jobs, stdout=output, stderr=subprocess.STDOUT,
                                  env=environment, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return "timeout"


def top_exit(copy, test):
    # the exit status the test rule appends to the simulation log; 124 is a
    # wall-clock time-out of the run
    log = os.path.join(copy, "build", "test", f"{test}.log")
    found = re.findall(r"^exit (\d+)$", open(log, errors="replace").read(), re.M) if os.path.exists(log) else []
    return int(found[-1]) if found else None


def run_one(row, root, copy, log, timing):
    if os.path.exists(log):
        os.unlink(log)
    sync_tree(root, copy)
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = locate(lines, row)
    if number == 0:
        return "line-gone"
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    if row["test"] == "eqy":
        return prove_equivalent(row, root, copy, log)
    statistics = log[:-4] + ".ccache"
    if os.path.exists(statistics):
        os.unlink(statistics)
    environment = cache_environment(root, statistics)
    start = time.time()
    build = run_make(copy, "mutant-build", row["test"], log, environment)
    timing["build"] = time.time() - start
    timing["cache"] = cache_counts(statistics)
    if build != 0:
        return "no-build"
    start = time.time()
    result = run_make(copy, "mutant-run", row["test"], log, environment, timeout=RUN_LIMIT)
    timing["run"] = time.time() - start
    if result == "timeout" or (not row["test"].startswith("unit-") and top_exit(copy, row["test"]) == 124):
        return "time-out"
    return "killed" if result != 0 else "survived"


def design_files(tree):
    files = []
    with open(os.path.join(tree, "rtl", "hg_top.f")) as handle:
        for line in handle:
            line = line.strip().replace("${HG_ROOT}", tree)
            if line and not line.startswith("+incdir+"):
                files.append(line)
    return " ".join(files)


def prove_equivalent(row, root, copy, log):
    # a survivor that cannot change behaviour is proved equal to the original
    # module by eqy, the mutated copy against the tree as it is
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    folder = os.path.join(os.path.dirname(log), row["id"] + "_eqy")
    os.makedirs(folder, exist_ok=True)
    script = os.path.join(folder, "proof.eqy")
    with open(script, "w") as handle:
        for side, tree in (("gold", root), ("gate", copy)):
            handle.write(f"[{side}]\nread_slang -DSYNTHESIS -I{tree}/rtl/include {design_files(tree)} "
                         f"--top {module}\nprep -top {module}\n\n")
        handle.write("[strategy sby]\nuse sby\ndepth 2\nengine smtbmc yices\n")
    with open(log, "w") as output:
        result = subprocess.run(["eqy", "-f", script, "-d", os.path.join(folder, "run"), "-j", "1"],
                                stdout=output, stderr=subprocess.STDOUT,
                                env=dict(os.environ, TMPDIR="/tmp"))
    return "equivalent" if result.returncode == 0 else "survived"


def warm(test, root, work, slots, failures):
    # the unmutated bench of each test is built once first, so the mutants
    # that follow find every unchanged file in ccache
    token = slots.acquire()
    try:
        copy = os.path.join(work, "base")
        log = os.path.join(work, f"base_{test}.log")
        if os.path.exists(log):
            os.unlink(log)
        environment = cache_environment(root, log[:-4] + ".ccache")
        if run_make(copy, "mutant-build", test, log, environment) != 0:
            failures.append(test)
    finally:
        slots.release(token)


def run(args):
    root = os.path.abspath(".")
    work = os.path.join(root, "build", "mutants")
    os.makedirs(work, exist_ok=True)
    rows = read_table(args.table)
    if not rows:
        print("no mutants in table")
        return 1
    waived = {row["id"] for row in rows if row["waiver"]}
    slots = Slots(args.jobs)
    started = time.time()

    benches = sorted({row["test"] if row["test"].startswith("unit-") else "top" for row in rows
                      if row["test"] != "eqy"})
    sync_tree(root, os.path.join(work, "base"))
    broken = []
    threads = [threading.Thread(target=warm, args=("forwarding" if bench == "top" else bench, root, work,
                                                   slots, broken)) for bench in benches]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    if broken:
        print(f"the unmutated tree does not build for {' '.join(broken)}, see {work}/base_*.log")
        return 1
    print(f"unmutated benches built in {time.time() - started:.0f} s", flush=True)

    # every row in a job slot of its own and a tree of its own, the longest
    # runs first; a tree is kept for the next row, so only what the mutant
    # touches is built again
    queue = sorted(rows, key=lambda row: (row["test"] == "eqy", row["test"].startswith("unit-"),
                                          row["test"], row["id"]))
    trees = []
    made = itertools.count()
    lock = threading.Lock()
    results = {}

    def one(row, token):
        with lock:
            copy = trees.pop() if trees else os.path.join(work, f"tree{next(made)}")
        timing = {}
        try:
            status = run_one(row, root, copy, os.path.join(work, row["id"] + ".log"), timing)
        finally:
            slots.release(token)
        with lock:
            trees.append(copy)
            results[row["id"]] = status
            hits, misses = timing.get("cache", (0, 0))
            print(f"{row['id']} {row['unit']} {row['test']} {status}"
                  + (f" (build {timing['build']:.0f} s, ccache {hits} hits {misses} misses"
                     + (f", run {timing['run']:.0f} s)" if "run" in timing else ")") if "build" in timing else ""),
                  flush=True)

    workers = []
    for row in queue:
        thread = threading.Thread(target=one, args=(row, slots.acquire()))
        thread.start()
        workers.append(thread)
    for thread in workers:
        thread.join()

    settled = ("killed", "equivalent")
    failed = [m for m, s in sorted(results.items()) if s not in settled and m not in waived]
    killed = sum(1 for s in results.values() if s == "killed")
    equivalent = sum(1 for s in results.values() if s == "equivalent")
    print(f"mutants: {killed} killed and {equivalent} proved equivalent of {len(rows)}, "
          f"waived {len(waived)}, not settled: {' '.join(failed)}")
    print(f"{killed + equivalent} passed, {len(failed)} failed, {time.time() - started:.0f} s")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--table", required=True)
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("--control", type=int)
    draw_parser.add_argument("--seed", type=int, default=2026)
    draw_parser.add_argument("files", nargs="+")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--table", required=True)
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
