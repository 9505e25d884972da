#!/usr/bin/env python3

import argparse
import collections
import concurrent.futures
import fnmatch
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
BUILD = os.path.join(ROOT, "build", "coverage")
COVER_FLAGS = ["--coverage-line", "--coverage-user"]
COVER_FILE = "dv/tb/hl_cover.sv"
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage_exclusions.txt")
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# run_tests writes builds and runs below its BUILD
run_tests.BUILD = BUILD

# the coverage tables are one long function per model that takes GCC very long at -O1
_base = list(run_tests.VERILATOR_FLAGS)
if "-CFLAGS" in _base:
    del _base[_base.index("-CFLAGS"):_base.index("-CFLAGS") + 2]
run_tests.VERILATOR_FLAGS = _base + ["-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_SLOW=-O0",
                                     "--output-split-cfuncs", "2000"]

# testbench code is not measured, and instrumenting the classes makes the C++ slow to compile
NOT_MEASURED = ["*dv/model/*", "*dv/checkers/*", "*dv/formal/*", "*dv/unit/*", "*dv/tb/hl_t*", "*dv/tb/tb_*",
                "*dv/tb/hl_check_pkg.sv", "*verilated_std*"]


def config_file():
    path = os.path.join(BUILD, "not_measured.vlt")
    with open(path, "w") as out:
        out.write("`verilator_config\n")
        for glob in NOT_MEASURED:
            out.write('coverage_off -file "%s"\n' % glob)
    return os.path.relpath(path, ROOT)


def test_list(select):
    # Coverage is measured on the full-size builds only; the reduced build's tests run in make test.
    tests = []
    for t in run_tests.top_tests(select):
        if t["size_error"]:
            raise SystemExit("dv/tests.txt: %s: %s" % (t["name"], t["size_error"]))
        if t["build"] in ("top_2048", "top_256"):
            tests.append(t)
    return tests


def unit_list(select):
    units = []
    unit_root = os.path.join(ROOT, "dv", "unit")
    for unit in sorted(os.listdir(unit_root)):
        unit_dir = os.path.join(unit_root, unit)
        filelist = os.path.join(unit_dir, "files.f")
        if not os.path.exists(filelist) or (select and not select.search("unit_" + unit)):
            continue
        # a unit test of testbench code alone adds nothing to RTL coverage
        if not re.search(r"^(rtl/|-y rtl)", open(filelist).read(), re.M):
            print("SKIP   unit_%s (no RTL in its file list)" % unit)
            continue
        units.append({"name": "unit_" + unit, "args": [], "unit_dir": unit_dir, "build": "unit_" + unit,
                      "filelist": os.path.relpath(os.path.join(unit_dir, "files.f"), ROOT),
                      "top": "tb_" + unit})
    return units


# EXCLUSIONS
# "<path glob>[:<line>[-<line>]] <reason>", one per line
def read_exclusions():
    rules, bad = [], []
    if not os.path.exists(EXCLUSIONS):
        return rules, bad
    for n, line in enumerate(open(EXCLUSIONS), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        m = re.match(r"^(\S+?)(?::(\d+)(?:-(\d+))?)?\s+(\S.*)$", text)
        if not m:
            bad.append("line %d has no reason" % n)
            continue
        lo = int(m.group(2)) if m.group(2) else 0
        hi = int(m.group(3)) if m.group(3) else (lo if m.group(2) else 1 << 30)
        rules.append((m.group(1), lo, hi, m.group(4)))
    return rules, bad


def excluded(rules, path, line, used=None):
    for k, (glob, lo, hi, _) in enumerate(rules):
        if fnmatch.fnmatch(path, glob) and lo <= line <= hi:
            if used is not None:
                used.add(k)
            return True
    return False


# names of the cover points written in the cover module
def expected_points():
    text = open(os.path.join(ROOT, COVER_FILE)).read()
    names = re.findall(r"^\s*(c_\w+)\s*:\s*cover\s+property", text, re.M)
    names += ["c_mod_s%s_m%s" % m for m in re.findall(r"`HL_COVER_MOD\((\d+), (\d+)\)", text)]
    return names


# COVERAGE DATABASE
# Points are summed over instances. A line counts once, hit when a block that spans it was hit.
# Branches are the if, else and ?: arms and every case item, each point on its own.
def read_database(dat):
    blocks = collections.defaultdict(int)
    branches = collections.defaultdict(lambda: collections.defaultdict(int))
    points = collections.OrderedDict()
    for text in open(dat, errors="replace"):
        m = re.match(r"^C '(.*)' (\d+)$", text.strip())
        if not m:
            continue
        f = dict(re.findall(r"\x01([^\x02]+)\x02([^\x01]*)", m.group(1)))
        path, page, count = f.get("f", ""), f.get("page", ""), int(m.group(2))
        if page.startswith("v_user") and path.endswith(COVER_FILE):
            name = f.get("o", "") or "line " + f.get("l", "")
            points[name] = points.get(name, 0) + count
            continue
        if not path.startswith("rtl/"):
            continue
        key = (path, int(f.get("l", 0)), f.get("n", ""), f.get("o", ""), f.get("S", f.get("l", "")))
        if page.startswith("v_line"):
            blocks[key] += count
        if page.startswith("v_branch") or (page.startswith("v_line") and f.get("o") in ("if", "else", "elsif", "case")):
            branches[path][key[1:4]] += count
    lines = collections.defaultdict(dict)
    for (path, _, _, _, spans), count in blocks.items():
        for span in spans.split(","):
            lo, _, hi = span.partition("-")
            for n in range(int(lo), int(hi or lo) + 1):
                lines[path][n] = max(lines[path].get(n, 0), count)
    return lines, branches, points


def fraction(hit, total):
    return "%d/%d %5.1f%%" % (hit, total, 100.0 * hit / total) if total else "-"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--report-only", action="store_true", help="merge and report the last runs")
    opts = parser.parse_args()
    select = re.compile(opts.only) if opts.only else None
    os.makedirs(BUILD, exist_ok=True)
    failures = []

    units = unit_list(select)
    tops = test_list(select)
    # A listed known failure would fail this target on its own verdict, so it is left out and named.
    known = set()
    known_file = os.path.join(ROOT, "dv", "known_failures.txt")
    if os.path.exists(known_file):
        known = {line.split("#")[0].strip() for line in open(known_file)} - {""}
    for t in units + tops:
        if t["name"] in known:
            print("SKIP   %s (listed in dv/known_failures.txt, not measured)" % t["name"])
    units = [u for u in units if u["name"] not in known]
    tops = [t for t in tops if t["name"] not in known]
    runs = units + tops
    for t in runs:
        t["mdir"] = os.path.join(BUILD, t["build"])
        t["args"] = t["args"] + ["+verilator+coverage+file+" + os.path.join(BUILD, "run", t["name"], "coverage.dat")]

    # BUILDS
    if not opts.report_only:
        flags = COVER_FLAGS + [config_file()]
        # The top-level builds take longest, so they start first and compile in parallel.
        builds = []
        top_jobs = max(2, (os.cpu_count() or 2) // 2)
        for name in sorted({t["build"] for t in tops}):
            builds.append((name, "dv/tb/files.f", "tb_hl_mimo",
                           flags + run_tests.top_build_defines(name) +
                           ([COVER_FILE] if os.path.exists(os.path.join(ROOT, COVER_FILE)) else []), top_jobs))
        builds += [(u["build"], u["filelist"], u["top"], flags, 1) for u in units]
        built = {}
        with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
            futures = {pool.submit(run_tests.build, b[0], b[1], b[2], b[4], b[3]): b[0] for b in builds}
            for future in concurrent.futures.as_completed(futures):
                built[futures[future]] = future.result()
                if not built[futures[future]][0]:
                    failures.append("build %s failed" % futures[future])
                    print("BUILD FAILED %s (see %s)" % (futures[future], os.path.relpath(built[futures[future]][1], ROOT)))

        # RUNS
        for t in runs:
            dat = os.path.join(BUILD, "run", t["name"], "coverage.dat")
            if os.path.exists(dat):
                os.remove(dat)
        with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
            for name, ok, reason, _, seconds in pool.map(run_tests.run_one, [t for t in runs if built[t["build"]][0]]):
                print("%s %-32s %6.1f s  %s" % ("PASS  " if ok else "FAIL  ", name, seconds, reason))
                if not ok:
                    failures.append("%s failed" % name)
                sys.stdout.flush()

    # MERGE
    dats = []
    for t in runs:
        dat = os.path.join(BUILD, "run", t["name"], "coverage.dat")
        if os.path.exists(dat):
            dats.append(dat)
        else:
            failures.append("no coverage data from %s" % t["name"])
    merged = os.path.join(BUILD, "merged.dat")
    info = os.path.join(BUILD, "coverage.info")
    for f in (merged, info):
        if os.path.exists(f):
            os.remove(f)
    if not dats or subprocess.run(["verilator_coverage", "--write", merged] + dats, cwd=ROOT).returncode != 0 \
            or subprocess.run(["verilator_coverage", "--write-info", info, merged], cwd=ROOT).returncode != 0 \
            or not os.path.exists(info):
        print("coverage: FAIL coverage database not merged")
        return 1
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(BUILD, "annotate"), "--annotate-min", "1",
                    merged], cwd=ROOT, stdout=subprocess.DEVNULL)

    # LINE AND BRANCH COVERAGE OF rtl/
    rules, bad = read_exclusions()
    failures += ["coverage_exclusions.txt " + b for b in bad]
    lines, branches, points = read_database(merged)
    rtl = sorted(p for p in set(lines) | set(branches) if p.startswith("rtl/"))
    if not rtl:
        failures.append("no RTL in the coverage report")
    total = [0, 0, 0, 0, 0, 0]
    not_covered = []
    used = set()
    print("%-34s %15s %15s %9s" % ("file", "lines", "branches", "excluded"))
    for path in rtl:
        for n in lines[path]:
            excluded(rules, path, n, used)
        for k in branches[path]:
            excluded(rules, path, k[0], used)
        lh = sum(1 for n, c in lines[path].items() if c > 0 and not excluded(rules, path, n))
        lt = sum(1 for n in lines[path] if not excluded(rules, path, n))
        bh = sum(1 for k, c in branches[path].items() if c > 0 and not excluded(rules, path, k[0]))
        bt = sum(1 for k in branches[path] if not excluded(rules, path, k[0]))
        ex = len(lines[path]) - lt + len(branches[path]) - bt
        if lt == 0 and bt == 0:
            print("%-34s %15s %15s %9d" % (path, "excluded", "", ex))
            continue
        for i, v in enumerate((lh, lt, bh, bt, ex)):
            total[i] += v
        print("%-34s %15s %15s %9d" % (path, fraction(lh, lt), fraction(bh, bt), ex))
        missed_lines = [n for n, c in sorted(lines[path].items()) if c == 0 and not excluded(rules, path, n)]
        missed_branches = ["%d %s" % (k[0], k[2]) for k, c in sorted(branches[path].items())
                           if c == 0 and not excluded(rules, path, k[0])]
        if missed_lines:
            not_covered.append("%s lines %s" % (path, " ".join(str(n) for n in missed_lines)))
        if missed_branches:
            not_covered.append("%s branches %s" % (path, ", ".join(missed_branches)))
    for k, (glob, lo, hi, _) in enumerate(rules):
        if k not in used:
            failures.append("exclusion %s:%d-%d matches no coverage point" % (glob, lo, hi))
    line_pct = 100.0 * total[0] / max(total[1], 1)
    branch_pct = 100.0 * total[2] / max(total[3], 1)
    print("%-34s %15s %15s %9d" % ("total", fraction(total[0], total[1]), fraction(total[2], total[3]), total[4]))
    for text in not_covered:
        print("not covered: " + text)
    print("annotated sources in %s" % os.path.relpath(os.path.join(BUILD, "annotate"), ROOT))

    # COVER POINTS
    if not points:
        failures.append("no cover points in the database")
    for name, count in points.items():
        print("cover %-44s %10d" % (name, count))
    missed = [n for n, c in points.items() if c == 0]
    absent = [n for n in expected_points() if n not in points]
    if absent:
        failures.append("%d cover points missing from the database (%s)" % (len(absent), ", ".join(absent)))

    if total[1] and line_pct < LINE_TARGET:
        failures.append("line coverage %.1f%% below %.0f%%" % (line_pct, LINE_TARGET))
    if total[3] and branch_pct < BRANCH_TARGET:
        failures.append("branch coverage %.1f%% below %.0f%%" % (branch_pct, BRANCH_TARGET))
    if missed:
        failures.append("%d cover points never hit (%s)" % (len(missed), ", ".join(missed)))
    if select:
        failures.append("partial run (--only)")
    print("coverage: " + ("FAIL " + "; ".join(failures) if failures else "PASS"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
