#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.environ.get("HL_TEST_BUILD") or os.path.join(ROOT, "build", "test")
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-initial", "unique", "--x-assign", "unique", "-O2", "-CFLAGS", "-O1",
    "-Irtl/include", "--quiet-exit",
]


def sh(cmd, log, timeout):
    with open(log, "a") as out:
        out.write("$ " + " ".join(cmd) + "\n")
        out.flush()
        try:
            return subprocess.run(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            out.write("TIMEOUT after %d s\n" % timeout)
            return -1


def build(name, filelist, top, jobs, extra=()):
    mdir = os.path.join(BUILD, name)
    os.makedirs(mdir, exist_ok=True)
    log = os.path.join(mdir, "build.log")
    open(log, "w").close()
    cmd = ["verilator"] + VERILATOR_FLAGS + list(extra) + ["-j", str(jobs), "-f", filelist,
                                                           "--top-module", top, "-Mdir", mdir, "-o", "sim"]
    ok = sh(cmd, log, 3600) == 0 and os.path.exists(os.path.join(mdir, "sim"))
    return ok, log


# TOP-LEVEL BUILD SIZES
# A top-level test line may name any of these; the others keep the full size.
TOP_SIZES = (("MAX_STREAMS", 4), ("MAX_RX", 4), ("K_MAX", 16), ("BANK_TONES", 2048))


def top_sizes(args):
    sizes = dict(TOP_SIZES)
    for arg in args:
        key, _, value = arg.lstrip("+").partition("=")
        if arg.startswith("+") and key in sizes:
            sizes[key] = int(value)
    return sizes


def size_error(sizes):
    streams, rx, k_max, tones = (sizes[k] for k, _ in TOP_SIZES)
    if not 2 <= streams <= 4:
        return "MAX_STREAMS %d not 2 to 4" % streams
    if not streams <= rx <= 4:
        return "MAX_RX %d not MAX_STREAMS to 4" % rx
    if k_max not in (4, 8, 12, 16):
        return "K_MAX %d not 4, 8, 12 or 16" % k_max
    if tones not in (256, 2048):
        return "BANK_TONES %d not 256 or 2048" % tones
    return ""


def top_build_name(sizes):
    """top_<tones> at full size, as before; top_s<streams>r<rx>k<k_max>_<tones> otherwise."""
    if all(sizes[k] == v for k, v in TOP_SIZES if k != "BANK_TONES"):
        return "top_%d" % sizes["BANK_TONES"]
    return "top_s%dr%dk%d_%d" % (sizes["MAX_STREAMS"], sizes["MAX_RX"], sizes["K_MAX"], sizes["BANK_TONES"])


def top_build_sizes(name):
    m = re.match(r"^top_(?:s(\d+)r(\d+)k(\d+)_)?(\d+)$", name)
    if not m:
        raise ValueError("not a top-level build name: %s" % name)
    sizes = dict(TOP_SIZES)
    if m.group(1):
        sizes.update(MAX_STREAMS=int(m.group(1)), MAX_RX=int(m.group(2)), K_MAX=int(m.group(3)))
    sizes["BANK_TONES"] = int(m.group(4))
    return sizes


def top_build_defines(name):
    return ["-DHL_TB_%s=%d" % (k, v) for k, v in sorted(top_build_sizes(name).items())]


def top_tests(select=None):
    """Top-level tests of dv/tests.txt, each with its seed, build and a size error when the line has one."""
    tests = []
    for line in open(os.path.join(ROOT, "dv", "tests.txt")):
        fields = line.split("#")[0].split()
        if not fields:
            continue
        name = "top_" + fields[0]
        if select and not select.search(name):
            continue
        seed = 1
        for arg in fields[1:]:
            if arg.startswith("+SEED="):
                seed = int(arg.split("=")[1])
        sizes = top_sizes(fields[1:])
        tests.append({"name": name, "args": fields[1:], "seed": seed, "build": top_build_name(sizes),
                      "size_error": size_error(sizes)})
    return tests


def hook(test, step):
    """Script run before or after a test: pre.py or post.py of a unit, +PRE= or +POST= of a top-level test."""
    for arg in test["args"]:
        if arg.startswith("+%s=" % step.upper()):
            return os.path.join(ROOT, arg.split("=", 1)[1])
    unit_dir = test.get("unit_dir")
    if unit_dir and os.path.exists(os.path.join(unit_dir, step + ".py")):
        return os.path.join(unit_dir, step + ".py")
    return None


def run_one(test):
    name, mdir, args, unit_dir = test["name"], test["mdir"], test["args"], test.get("unit_dir")
    rundir = os.path.join(BUILD, "run", name)
    os.makedirs(rundir, exist_ok=True)
    log = os.path.join(rundir, "run.log")
    open(log, "w").close()
    start = time.time()
    pre, post = hook(test, "pre"), hook(test, "post")
    if pre and sh([sys.executable, pre, rundir] + args, log, 900) != 0:
        return name, False, "%s failed" % os.path.basename(pre), [], time.time() - start
    seed = test.get("seed", 1)
    cmd = [os.path.join(mdir, "sim"), "+BUILD=" + rundir, "+verilator+rand+reset+2",
           "+verilator+seed+%d" % seed] + args
    code = sh(cmd, log, test.get("timeout", 1800))
    text = open(log, errors="replace").read()
    results = re.findall(r"^RESULT: (PASS|FAIL.*)$", text, re.M)
    figures = re.findall(r"^FIGURE .*$", text, re.M)
    # A top-level post step also runs after a failed run, so that its figures are printed.
    post_ok = True
    if post and code == 0 and (results == ["PASS"] or not unit_dir):
        post_ok = sh([sys.executable, post, rundir] + args, log, 900) == 0
        figures = re.findall(r"^FIGURE .*$", open(log, errors="replace").read(), re.M)
    if code != 0:
        return name, False, "exit code %d" % code, figures, time.time() - start
    if len(results) != 1 or results[0] != "PASS":
        reason = results[0] if results else "no RESULT line"
        return name, False, reason, figures, time.time() - start
    if not post_ok:
        return name, False, "%s failed" % os.path.basename(post), figures, time.time() - start
    return name, True, "", figures, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--no-top", action="store_true")
    opts = parser.parse_args()
    select = re.compile(opts.only) if opts.only else None

    known = set()
    known_file = os.path.join(ROOT, "dv", "known_failures.txt")
    if os.path.exists(known_file):
        for line in open(known_file):
            line = line.split("#")[0].strip()
            if line:
                known.add(line)

    # UNIT TESTS
    builds, tests = [], []
    unit_root = os.path.join(ROOT, "dv", "unit")
    for unit in sorted(os.listdir(unit_root)) if os.path.isdir(unit_root) else []:
        unit_dir = os.path.join(unit_root, unit)
        filelist = os.path.join(unit_dir, "files.f")
        if not os.path.exists(filelist):
            continue
        name = "unit_" + unit
        if select and not select.search(name):
            continue
        mdir = os.path.join(BUILD, name)
        builds.append((name, os.path.relpath(filelist, ROOT), "tb_" + unit))
        tests.append({"name": name, "mdir": mdir, "args": [], "unit_dir": unit_dir, "build": name})

    # TOP-LEVEL TESTS
    # One build per distinct size; the sizes reach tb_hl_mimo as defines.
    test_list = os.path.join(ROOT, "dv", "tests.txt")
    bad_tests = []
    if not opts.no_top and os.path.exists(test_list):
        top = top_tests(select)
        bad_tests = [t for t in top if t["size_error"]]
        top = [t for t in top if not t["size_error"]]
        for t in top:
            t["mdir"] = os.path.join(BUILD, t["build"])
        for name in sorted({t["build"] for t in top}):
            builds.append((name, "dv/tb/files.f", "tb_hl_mimo", top_build_defines(name)))
        tests += top

    # BUILDS
    built = {}
    per_build_jobs = max(1, opts.jobs // max(1, min(len(builds), opts.jobs)))
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        futures = {pool.submit(build, b[0], b[1], b[2],
                               max(2, opts.jobs // 2) if b[0].startswith("top") else per_build_jobs,
                               b[3] if len(b) > 3 else ()): b[0]
                   for b in builds}
        for future in concurrent.futures.as_completed(futures):
            ok, log = future.result()
            built[futures[future]] = (ok, log)
            if not ok:
                print("BUILD FAILED %s (see %s)" % (futures[future], os.path.relpath(log, ROOT)))
                sys.stdout.flush()

    # RUNS
    passed, failed, known_failed, figures = 0, 0, 0, []
    for t in bad_tests:
        failed += 1
        print("FAIL   %s (%s)" % (t["name"], t["size_error"]))
    runnable = [t for t in tests if built[t["build"]][0]]
    for t in tests:
        if not built[t["build"]][0]:
            if t["name"] in known:
                known_failed += 1
                print("KNOWN  %s (build failed)" % t["name"])
            else:
                failed += 1
                print("FAIL   %s (build failed)" % t["name"])
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        for name, ok, reason, figs, seconds in pool.map(run_one, runnable):
            figures += figs
            if ok:
                passed += 1
                print("PASS   %-32s %6.1f s" % (name, seconds))
            elif name in known:
                known_failed += 1
                print("KNOWN  %-32s %6.1f s  %s" % (name, seconds, reason))
            else:
                failed += 1
                print("FAIL   %-32s %6.1f s  %s" % (name, seconds, reason))
            sys.stdout.flush()

    for line in figures:
        print(line)
    if known_failed:
        print("known-failing tests (listed in dv/known_failures.txt and the README): %d" % known_failed)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed or (passed + known_failed) == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
