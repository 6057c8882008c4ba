#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs, applied to copies)."""

import argparse
import csv
import itertools
import json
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

# Top-level runs end at their first error, so a kill costs only the run up to
# it. The unit testbenches have no such option and run to their end.
STOP_FLAG = "+STOP_ON_ERROR"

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
    # the mutant touches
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
    # their paths never reach a cache key. Compiles that include Verilator's
    # precompiled header are never cached, so little beyond the runtime
    # library hits.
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


def run_make(copy, target, test, log, environment, timeout=None, extra=()):
    # outside a jobserver every build runs one compile at a time
    jobs = [] if "--jobserver-auth" in environment.get("MAKEFLAGS", "") else ["TEST_JOBS=1", "JOBS=1"]
    with open(log, "a") as output:
        try:
            return subprocess.run(["make", "--no-print-directory", "-C", copy, target, f"TEST={test}",
                                   f"HG_ROOT={copy}"] + jobs + list(extra), stdout=output, stderr=subprocess.STDOUT,
                                  env=environment, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return "timeout"


def outcome(result, test, log, folder):
    # a kill needs a run that ended: the exit status that the test rule
    # appends to the simulation log (124 is its wall-clock time-out), or the
    # summary line of a unit testbench; anything else never ran
    if result == "timeout":
        return "time-out"
    if test.startswith("unit-"):
        text = open(log, errors="replace").read() if os.path.exists(log) else ""
        if not re.search(r"^\d+ passed, \d+ failed$", text, re.M):
            return "no-run"
    else:
        simulation = os.path.join(folder, f"{test}.log")
        text = open(simulation, errors="replace").read() if os.path.exists(simulation) else ""
        found = re.findall(r"^exit (\d+)$", text, re.M)
        if not found:
            return "no-run"
        if found[-1] == "124":
            return "time-out"
    return "killed" if result != 0 else "survived"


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
    if row["test"] == "miter":
        return prove_miter(row, root, copy, log)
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
    folder = os.path.join(copy, "build", "test")
    if os.path.exists(os.path.join(folder, f"{row['test']}.log")):
        os.unlink(os.path.join(folder, f"{row['test']}.log"))
    start = time.time()
    extra = [] if row["test"].startswith("unit-") else [f"TEST_RUN_FLAGS={STOP_FLAG}"]
    result = run_make(copy, "mutant-run", row["test"], log, environment, timeout=RUN_LIMIT, extra=extra)
    timing["run"] = time.time() - start
    return outcome(result, row["test"], log, folder)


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


def read_module(tree, module, name):
    # one module with its submodules flattened, renamed for the miter
    # undefined values are taken as zero in both copies, so they compare equal
    return (f"read_slang -DSYNTHESIS -I{tree}/rtl/include {design_files(tree)} --top {module}\n"
            f"hierarchy -top {module}\nproc\nflatten\nsetundef -zero -undriven\nrename {module} {name}\n"
            f"hierarchy -top {name}\n")


def port_wire(side, name):
    return f"{side}_" + re.sub(r"\W", "_", name)


def miter_harness(ports, compared, differing, helpers):
    # both copies see the same inputs and a reset in the first step, and
    # every output is compared; with helper properties, the registers are
    # brought out as outputs and compared too, except the ones the row
    # names as differing, so that k-induction needs no deeper proof
    inputs = [(name, port) for name, port in ports.items() if port["direction"] == "input"]
    outputs = [(name, port) for name, port in ports.items() if port["direction"] == "output"]
    lines = ["module hg_miter ("]
    lines.append(",\n".join(f"    input [{len(port['bits']) - 1}:0] {name}" for name, port in inputs))
    lines.append(");")
    lines.append("  reg started = 1'b0;")
    lines.append("  always @(posedge clk_i) started <= 1'b1;")
    for side in ("gold", "gate"):
        connections = []
        for name, port in outputs:
            lines.append(f"  wire [{len(port['bits']) - 1}:0] {port_wire(side, name)};")
            escaped = name if re.fullmatch(r"\w+", name) else f"\\{name} "
            connections.append(f".{escaped}({port_wire(side, name)})")
        for name, _ in inputs:
            connections.append(f".{name}({name} & started)" if re.fullmatch(r"rst\w*_ni?", name) else f".{name}({name})")
        lines.append(f"  hg_miter_{side} {side} (" + ", ".join(connections) + ");")
    lines.append("  always @* begin")
    for name, _ in outputs:
        if name in compared or (helpers and name not in differing):
            lines.append(f"    assert ({port_wire('gold', name)} == {port_wire('gate', name)});")
    for helper in helpers:
        lines.append(f"    assert ({helper});")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def prove_miter(row, root, copy, log):
    # the mutated module against the original at its outputs, by an
    # unbounded proof on a miter: PDR, or k-induction when the row gives
    # helper properties in dv/mutants/<id>.miter
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    folder = os.path.join(os.path.dirname(log), row["id"] + "_miter")
    os.makedirs(folder, exist_ok=True)
    helper_file = os.path.join(root, "dv", "mutants", row["id"] + ".miter")
    helpers = []
    differing = []
    if os.path.exists(helper_file):
        for line in open(helper_file):
            if line.startswith("differs "):
                differing += line.split()[1:]
            elif line.strip() and not line.startswith("#"):
                helpers.append(line.strip())
    exposed = "expose -dff\n" if helpers else ""
    plain = os.path.join(folder, "ports.json")
    full = os.path.join(folder, "exposed.json")
    with open(log, "w") as output:
        if subprocess.run(["yosys", "-q", "-p", read_module(root, module, "hg_miter_gold")
                           + f"write_json {plain}\n{exposed}write_json {full}"], stdout=output,
                          stderr=subprocess.STDOUT, env=dict(os.environ, TMPDIR="/tmp")).returncode:
            return "no-build"
    compared = [name for name, port in json.load(open(plain))["modules"]["hg_miter_gold"]["ports"].items()
                if port["direction"] == "output"]
    ports = json.load(open(full))["modules"]["hg_miter_gold"]["ports"]
    with open(os.path.join(folder, "hg_miter.v"), "w") as handle:
        handle.write(miter_harness(ports, compared, differing, helpers))
    engine = "mode prove\ndepth 2\n\n[engines]\nsmtbmc yices\n" if helpers else "mode prove\n\n[engines]\nabc pdr\n"
    with open(os.path.join(folder, "miter.sby"), "w") as handle:
        handle.write(f"[options]\n{engine}\n[script]\n")
        handle.write(read_module(root, module, "hg_miter_gold") + exposed + "design -stash gold\n")
        handle.write(read_module(copy, module, "hg_miter_gate") + exposed + "design -stash gate\n")
        handle.write("design -copy-from gold -as hg_miter_gold hg_miter_gold\n")
        handle.write("design -copy-from gate -as hg_miter_gate hg_miter_gate\n")
        handle.write(f"read_verilog -formal {os.path.join(folder, 'hg_miter.v')}\nprep -top hg_miter\n")
    with open(log, "a") as output:
        try:
            result = subprocess.run(["sby", "-f", os.path.join(folder, "miter.sby"), "-d",
                                     os.path.join(folder, "run")], stdout=output, stderr=subprocess.STDOUT,
                                    env=dict(os.environ, TMPDIR="/tmp"), timeout=RUN_LIMIT)
        except subprocess.TimeoutExpired:
            return "time-out"
    return "equivalent" if result.returncode == 0 else "survived"


# Rows of a bench are built together into one switched copy of the tree: each
# mutated line is kept next to its original behind a test of the mutant number
# given with +MUTANT=<n>, so a bench is built once and not once per row. A
# row whose line cannot be switched, or whose bench does not build switched,
# is built on its own.
SWITCH_PACKAGE = """
package hg_mutant_pkg;
  function automatic int unsigned chosen();
    int unsigned value = 0;
    void'($value$plusargs("MUTANT=%d", value));
    return value;
  endfunction
  int unsigned active = chosen();
endpackage
"""

LITERAL = re.compile(r"\d*'[bdh][0-9a-fA-F_]+")


def changed_span(old, new):
    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while suffix < min(len(old), len(new)) - prefix and old[-1 - suffix] == new[-1 - suffix]:
        suffix += 1
    return prefix, len(old) - suffix, len(new) - suffix


def enclosing_group(text, first, last):
    # the innermost parenthesized expression around text[first:last], never
    # the arguments of a call
    opened = []
    for index, char in enumerate(text):
        if char == "(":
            opened.append(index)
        elif char == ")" and opened:
            start = opened.pop()
            if start <= first and index >= last:
                before = text[:start].rstrip()
                inner = text[start + 1:index]
                level = 0
                comma = False
                for inner_char in inner:
                    level += inner_char in "([{"
                    level -= inner_char in ")]}"
                    comma = comma or (inner_char == "," and level == 0)
                word = re.search(r"(\w+)$", before)
                if not comma and (not word or word.group(1) in ("if", "case", "assign", "return")):
                    return start, index + 1
    return None


def top_level(text, tokens):
    level = 0
    for index, char in enumerate(text):
        level += char in "([{"
        level -= char in ")]}"
        if level == 0 and any(text.startswith(token, index) for token in tokens):
            return True
    return False


def switch_line(row, number, before="", after=""):
    old = row["old"]
    new = row["new"]
    guard = f"(hg_mutant_pkg::active == 32'd{number})"
    first, old_last, new_last = changed_span(old, new)

    # a continuation line that turns the last && of a chain of && into ||:
    # A && (guard ? 1 : Y) || (guard && Y) is A && Y or A || Y
    operand = old[3:-1].strip()
    if old.startswith("&& ") and new == "|| " + old[3:] and old.endswith(";") and before \
            and not top_level(before, ("||", "?", ";")):
        return f"&& ({guard} ? 1'b1 : {operand}) || ({guard} && {operand});"

    # the first line of a chain of && that goes on below, its first && turned
    # to ||: (guard && A) || (guard || A) && B is A || B or A && B
    head = re.match(r"^([A-Za-z_][\w.\[\]]*\s*<?=(?!=)\s*)(.*)$", old)
    if head and after.startswith("&&") and not old.endswith(";") \
            and not top_level(head.group(2) + " " + after[:-1], ("||", "?", ";")):
        lead, chain = head.group(1), head.group(2)
        split = chain.find(" && ")
        if split > 0 and not top_level(chain[:split], ("&&",)) \
                and new == lead + chain[:split] + " || " + chain[split + 4:]:
            operand = chain[:split]
            return f"{lead}({guard} && {operand}) || ({guard} || {operand}) && {chain[split + 4:]}"

    # a constant: the constant alone
    for match in LITERAL.finditer(old):
        if match.start() <= first < match.end() and match.end() >= old_last:
            replaced = LITERAL.match(new, match.start())
            if replaced and new[replaced.end():] == old[match.end():]:
                return old[:match.start()] + f"({guard} ? {replaced.group(0)} : {match.group(0)})" \
                    + old[match.end():]

    # an operator inside parentheses: the parenthesized expression
    group = enclosing_group(old, first, old_last)
    if group:
        start, end = group
        grown = len(new) - len(old)
        if new[:start] == old[:start] and new[end + grown:] == old[end:]:
            return old[:start] + f"({guard} ? {new[start:end + grown]} : {old[start:end]})" + old[end:]

    # a whole continuous assignment or procedural statement
    assign = re.match(r"assign\s+([^=]+?)\s*=(?!=)\s*(.*);$", old)
    assign_new = re.match(r"assign\s+([^=]+?)\s*=(?!=)\s*(.*);$", new)
    if assign and assign_new and assign.group(1) == assign_new.group(1):
        return f"assign {assign.group(1)} = {guard} ? ({assign_new.group(2)}) : ({assign.group(2)});"
    keywords = re.compile(r"\b(if|else|case|begin|end|for|assign)\b")
    statement = re.compile(r"^[A-Za-z_][\w.\[\]: +\-']*\s*(<=|=)(?!=).*;$")
    if statement.match(old) and statement.match(new) and not keywords.search(old) and not keywords.search(new):
        return f"begin if {guard} {new} else {old} end"
    return None


def statement_after(lines, number):
    # the rest of the statement that the line begins, up to its semicolon
    text = ""
    for index in range(number, min(len(lines), number + 10)):
        code = lines[index].split("//")[0].strip()
        if re.search(r"\b(begin|end)\b", code):
            return ""
        text += " " + code
        if code.endswith(";"):
            return text.strip()
    return ""


def statement_before(lines, number):
    # the expression of the statement that the line continues, from its
    # assignment on
    text = ""
    for index in range(number - 2, max(-1, number - 12), -1):
        code = lines[index].split("//")[0]
        text = code.strip() + " " + text
        found = re.search(r"(?<![=!<>])=(?!=)", code)
        if found:
            return text[text.index(code.strip()) + found.start() - (len(code) - len(code.lstrip())) + 1:]
        if code.strip().endswith(";") or re.search(r"\b(begin|end)\b", code):
            return ""
    return ""


def bench_of(row):
    return row["test"].split("/")[0] if row["test"].startswith("unit-") else "top"


def bench_test(bench, tests):
    # the configurations that the rows of a unit bench name, or all of them
    # when a row names the bench alone
    configs = set()
    for test in tests:
        if "/" not in test:
            return bench
        configs.update(test.split("/", 1)[1].split("+"))
    return bench + "/" + "+".join(sorted(configs))


def prepare_switched(rows, root, work):
    # the switched copy and, per row id, the bench it is in
    copy = os.path.join(work, "switched")
    sync_tree(root, copy)
    with open(os.path.join(copy, "rtl", "pkg", "hg_pkg.sv"), "a") as handle:
        handle.write(SWITCH_PACKAGE)
    switched = {}
    used = set()
    for row in rows:
        path = os.path.join(copy, row["file"])
        with open(path) as handle:
            lines = handle.readlines()
        number = locate(lines, row)
        if number == 0 or (row["file"], number) in used:
            continue
        text = switch_line(row, int(row["id"][1:]), statement_before(lines, number),
                           statement_after(lines, number))
        if text is None:
            continue
        indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
        lines[number - 1] = indent + text + "\n"
        with open(path, "w") as handle:
            handle.writelines(lines)
        used.add((row["file"], number))
        switched[row["id"]] = bench_of(row)
    return copy, switched


def build_switched(bench, tests, root, copy, work):
    log = os.path.join(work, f"switched_{bench}.log")
    if os.path.exists(log):
        os.unlink(log)
    return run_make(copy, "mutant-build", "forwarding" if bench == "top" else bench_test(bench, tests), log,
                    cache_environment(root, log[:-4] + ".ccache")) == 0


def run_switched(row, root, copy, work, log):
    # one row on the switched bench: a top-level test in a folder of its own
    # that shares the bench, a unit testbench in the bench's own folder
    if os.path.exists(log):
        os.unlink(log)
    environment = dict(os.environ)
    flags = f"+MUTANT={int(row['id'][1:])}"
    if row["test"].startswith("unit-"):
        result = run_make(copy, "mutant-run", row["test"], log, environment, timeout=RUN_LIMIT,
                          extra=[f"RUN_FLAGS={flags}"])
        return outcome(result, row["test"], log, None)
    folder = os.path.join(work, "runs", row["id"])
    shared = os.path.join(copy, "build", "test")
    os.makedirs(folder, exist_ok=True)
    for name in ("obj", "cases"):
        link = os.path.join(folder, name)
        if not os.path.islink(link):
            os.symlink(os.path.join(shared, name), link)
    if os.path.exists(os.path.join(folder, f"{row['test']}.log")):
        os.unlink(os.path.join(folder, f"{row['test']}.log"))
    result = run_make(copy, "mutant-run", row["test"], log, environment, timeout=RUN_LIMIT,
                      extra=[f"TEST_BUILD={folder}", f"TEST_RUN_FLAGS={flags} {STOP_FLAG}"])
    return outcome(result, row["test"], log, folder)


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

    # Jobs take a slot each, in this order: the switched benches and the rows
    # built on their own (each in a tree of its own, kept for the next such
    # row), then the rows of each switched unit testbench one after another
    # in the bench's folder, then every top-level row on the switched bench.
    # A row whose switched bench does not build is built on its own.
    simulated = [row for row in rows if row["test"] not in ("eqy", "miter")]
    copy, switched = prepare_switched(simulated, root, work)
    print(f"{len(switched)} of {len(simulated)} simulated rows go on switched benches", flush=True)
    lock = threading.Condition()
    ready = []
    outstanding = [0]
    trees = []
    made = itertools.count()
    results = {}

    def push(rank, kind, payload):
        with lock:
            ready.append((rank, next(made), kind, payload))
            ready.sort(key=lambda item: item[:2])
            outstanding[0] += 1
            lock.notify()

    def report(row, status, timing):
        with lock:
            results[row["id"]] = status
            hits, misses = timing.get("cache", (0, 0))
            detail = []
            if "build" in timing:
                detail.append(f"build {timing['build']:.0f} s, ccache {hits} hits {misses} misses")
            if "run" in timing:
                detail.append(f"run {timing['run']:.0f} s")
            if row["id"] in switched:
                detail.append("switched bench")
            print(f"{row['id']} {row['unit']} {row['test']} {status}"
                  + (f" ({', '.join(detail)})" if detail else ""), flush=True)

    def alone(row):
        timing = {}
        with lock:
            tree = trees.pop() if trees else os.path.join(work, f"tree{next(made)}")
        try:
            status = run_one(row, root, tree, os.path.join(work, row["id"] + ".log"), timing)
        finally:
            with lock:
                trees.append(tree)
        report(row, status, timing)

    def on_bench(rows_here):
        for row in rows_here:
            start = time.time()
            status = run_switched(row, root, copy, work, os.path.join(work, row["id"] + ".log"))
            report(row, status, {"run": time.time() - start})

    def build(bench):
        here = [row for row in rows if switched.get(row["id"]) == bench]
        start = time.time()
        good = build_switched(bench, [row["test"] for row in here], root, copy, work)
        print(f"switched {bench} bench {'built' if good else 'does not build'} in {time.time() - start:.0f} s",
              flush=True)
        if not good:
            with lock:
                for row in here:
                    switched.pop(row["id"])
            for row in here:
                push(0, alone, row)
        elif bench == "top":
            for row in here:
                push(2, on_bench, [row])
        else:
            push(1, on_bench, here)

    def job(function, payload, token):
        try:
            function(payload)
        finally:
            slots.release(token)
            with lock:
                outstanding[0] -= 1
                lock.notify()

    for bench in sorted(set(switched.values()), key=lambda bench: bench != "top"):
        push(0, build, bench)
    for row in rows:
        if row["id"] not in switched:
            push(0, alone, row)

    workers = []
    while True:
        with lock:
            # with nothing ready, every outstanding job is running and may
            # still make new ones
            while not ready and outstanding[0] > 0:
                lock.wait()
            if not ready:
                break
            _, _, function, payload = ready.pop(0)
        thread = threading.Thread(target=job, args=(function, payload, slots.acquire()))
        thread.start()
        workers.append(thread)
    for thread in workers:
        thread.join()

    settled = ("killed", "equivalent")
    failed = [row["id"] for row in rows if results.get(row["id"]) not in settled and row["id"] not in waived]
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
