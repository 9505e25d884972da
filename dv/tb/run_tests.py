#!/usr/bin/env python3
"""Build the top-level bench and run the tests of dv/tests.txt."""
import argparse
import os
import re
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))


def parse_tests(path):
    tests = []
    for line in open(path):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        tones = 2048
        for arg in fields[1:]:
            match = re.match(r"\+BANK_TONES=(\d+)$", arg)
            if match:
                tones = int(match.group(1))
        tests.append((fields[0], fields[1:], tones))
    return tests


def build(build_dir, tones, log):
    obj = os.path.join(build_dir, "obj_%d" % tones)
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
           "--x-initial", "unique", "--x-assign", "unique", "-Irtl/include",
           "-f", "dv/tb/files.f", "--top-module", "tb_hl_mimo", "-DHL_TB_BANK_TONES=%d" % tones,
           "-Mdir", obj, "-o", "sim", "-j", str(os.cpu_count() or 1)]
    with open(log, "w") as out:
        result = subprocess.run(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
    return os.path.join(obj, "sim") if result.returncode == 0 else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", default="build/tb")
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--only", nargs="*", help="run only these test names")
    parser.add_argument("--timeout", type=int, default=3600)
    args = parser.parse_args()

    build_dir = os.path.join(ROOT, args.build_dir)
    os.makedirs(build_dir, exist_ok=True)
    tests = parse_tests(os.path.join(ROOT, args.list))
    if args.only:
        tests = [t for t in tests if t[0] in args.only]

    binaries = {}
    for tones in sorted({t[2] for t in tests}):
        log = os.path.join(build_dir, "build_%d.log" % tones)
        binaries[tones] = build(build_dir, tones, log)
        if binaries[tones] is None:
            print("BUILD FAIL BANK_TONES=%d, see %s" % (tones, os.path.relpath(log, ROOT)))

    failed = 0
    for name, plusargs, tones in tests:
        log = os.path.join(build_dir, name + ".log")
        start = time.time()
        if binaries[tones] is None:
            verdict = "FAIL build"
        else:
            cmd = [binaries[tones]] + plusargs + ["+verilator+rand+reset+2"]
            for arg in plusargs:
                if arg.startswith("+SEED="):
                    cmd.append("+verilator+seed+" + arg[6:])
            try:
                with open(log, "w") as out:
                    subprocess.run(cmd, cwd=build_dir, stdout=out, stderr=subprocess.STDOUT, timeout=args.timeout)
            except subprocess.TimeoutExpired:
                pass
            text = open(log).read()
            results = re.findall(r"^RESULT: (.*)$", text, re.M)
            if len(results) == 1:
                verdict = results[0]
            else:
                errors = [l for l in text.splitlines() if "Error" in l or l.startswith("ERROR")]
                verdict = "FAIL no result line" + (": " + errors[0] if errors else "")
            for figure in re.findall(r"^FIGURE .*$", text, re.M):
                print("  " + figure)
        if not verdict.startswith("PASS"):
            failed += 1
        print("%-24s %-6s %6.1fs  %s" % (name, "PASS" if verdict.startswith("PASS") else "FAIL",
                                         time.time() - start, verdict))
        sys.stdout.flush()
    print("%d of %d tests passed" % (len(tests) - failed, len(tests)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
