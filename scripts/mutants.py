#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import random
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
WAIVED = os.path.join(ROOT, "dv", "mutants_waived.tsv")
HEADER = "id\tclass\tfile\tline\told\tnew\ttest\n"

# Fixed operator list, tried in a seeded order on the drawn line.
OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("lt-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-gt", r">=", ">"),
    ("add-sub", r"(?<=[\w\)\]]) \+ (?=[\w\(])", " - "),
    ("sub-add", r"(?<=[\w\)\]]) - (?=[\w\(])", " + "),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("not-drop", r"!(?=[\w\(])", ""),
    ("bitand-bitor", r"(?<=[\w\)\]]) & (?=[\w\(~])", " | "),
    ("shift-less", r">>> ?(\d+)", None),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|credit|armed|first|wait|tlast|sop|swap|err|claim|drain|due|tagged|"
    r"written|pending|commit|strobe|pslverr|pready|rst_n|slot|gap")


def candidate(line):
    text = line.split("//")[0]
    if not text.strip() or text.strip().startswith(("`", "input", "output", "module", "parameter", "localparam")):
        return False
    # Loop headers only unroll differently and replication counts only change widths.
    if re.search(r"\bfor\s*\(", text) or re.search(r"\{\s*\(", text):
        return False
    return any(re.search(pattern, text) for _, pattern, _ in OPERATORS)


def mutate(line, rng):
    order = list(OPERATORS)
    rng.shuffle(order)
    for name, pattern, replacement in order:
        text = line.split("//")[0]
        match = re.search(pattern, text)
        if not match:
            continue
        if replacement is None:
            amount = int(match.group(1))
            new = text[:match.start()] + ">>> %d" % (amount + 1) + text[match.end():]
        else:
            new = text[:match.start()] + replacement + text[match.end():]
        return name, new.rstrip() + (line[len(text):] if "//" in line else "")
    return None, None


def draw(args):
    files = [os.path.join(ROOT, f) for f in args.files]
    rows = []
    if os.path.exists(TABLE):
        rows = [line.rstrip("\n").split("\t") for line in open(TABLE)][1:]
    taken = {(r[2], r[3]) for r in rows}
    pool = []
    for path in files:
        for number, line in enumerate(open(path), 1):
            rel = os.path.relpath(path, ROOT)
            if candidate(line) and (rel, str(number)) not in taken:
                kind = "control" if CONTROL_WORDS.search(line.split("//")[0]) else "data"
                pool.append("%s\t%d\t%s" % (rel, number, kind))
    rng = random.Random(args.seed)
    source = os.path.join(ROOT, "build", "mutants", "random_source_%d" % args.seed)
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as out:
        out.write(bytes(rng.getrandbits(8) for _ in range(1 << 16)))
    added = {"control": 0, "data": 0}
    want = {"control": args.control, "data": args.data}
    lines = subprocess.run(["shuf", "--random-source=" + source], input="\n".join(pool) + "\n",
                           capture_output=True, text=True, check=True).stdout.splitlines()
    next_id = max([int(r[0][1:]) for r in rows] + [0]) + 1
    for entry in lines:
        rel, number, kind = entry.split("\t")
        if added[kind] >= want[kind]:
            continue
        old = open(os.path.join(ROOT, rel)).read().splitlines()[int(number) - 1]
        name, new = mutate(old, rng)
        if not new or new == old:
            continue
        rows.append(["M%02d" % next_id, kind, rel, number, old.strip(), new.strip(), args.test])
        next_id += 1
        added[kind] += 1
    with open(TABLE, "w") as out:
        out.write(HEADER)
        for row in rows:
            out.write("\t".join(row) + "\n")
    print("drew %d control and %d data rows" % (added["control"], added["data"]))


def run_row(row):
    ident, _, rel, number, old, new, test = row
    work = os.path.join(ROOT, "build", "mutants", ident)
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns("build", ".git"))
    path = os.path.join(work, rel)
    lines = open(path).read().split("\n")
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        return ident, "GONE", "%s:%s" % (rel, number)
    lines[index] = lines[index].replace(old, new)
    open(path, "w").write("\n".join(lines))
    result = subprocess.run([sys.executable, "scripts/run_tests.py", "--jobs", "1", "--only", "^%s$" % test],
                            cwd=work, capture_output=True, text=True)
    out = result.stdout
    if "BUILD FAILED" in out:
        return ident, "NOBUILD", "%s:%s" % (rel, number)
    if re.search(r"^FAIL ", out, re.M):
        return ident, "KILLED", "%s:%s by %s" % (rel, number, test)
    return ident, "SURVIVED", "%s:%s against %s" % (rel, number, test)


def run(args):
    rows = [line.rstrip("\n").split("\t") for line in open(TABLE)][1:]
    if args.only:
        rows = [r for r in rows if re.search(args.only, r[0])]
    waived = {}
    if os.path.exists(WAIVED):
        for line in open(WAIVED):
            if line.strip() and not line.startswith("#"):
                ident, reason = line.rstrip("\n").split("\t", 1)
                waived[ident] = reason
    if len(waived) > 2:
        print("more than two waived mutants")
        return 1
    counts = {"KILLED": 0, "SURVIVED": 0, "WAIVED": 0, "NOBUILD": 0, "GONE": 0}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ident, verdict, where in pool.map(run_row, rows):
            if verdict == "SURVIVED" and ident in waived:
                verdict = "WAIVED"
                where += " (%s)" % waived[ident]
            counts[verdict] += 1
            print("%s %-8s %s" % (ident, verdict, where))
            sys.stdout.flush()
    print("mutants: %d killed, %d waived, %d survived, %d not built, %d gone" % (
        counts["KILLED"], counts["WAIVED"], counts["SURVIVED"], counts["NOBUILD"], counts["GONE"]))
    return 0 if counts["KILLED"] + counts["WAIVED"] == len(rows) else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--files", nargs="+", required=True)
    d.add_argument("--control", type=int, required=True)
    d.add_argument("--data", type=int, required=True)
    d.add_argument("--test", required=True)
    d.add_argument("--seed", type=int, required=True)
    r = sub.add_parser("run")
    r.add_argument("--only", default="")
    r.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    opts = parser.parse_args()
    if opts.command == "draw":
        draw(opts)
        return 0
    return run(opts)


if __name__ == "__main__":
    sys.exit(main())
