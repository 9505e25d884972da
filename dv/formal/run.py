#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))

# (sby file, task)
PROOFS = [
    ("hl_rot_admit", "prove"),
    ("hl_rot_admit", "cover"),
    ("hl_tbuf", "prove"),
    ("hl_tbuf", "count"),
    ("hl_tbuf", "cover"),
    ("hl_out", "order"),
    ("hl_out", "late"),
    ("hl_out", "data"),
    ("hl_out", "cover"),
    ("hl_ctl", "prove"),
    ("hl_ctl", "cover"),
    ("hl_kbest_merge", "prove"),
    ("hl_kbest_merge", "cover"),
]

# Seconds of each proof in earlier runs on one core each: the
# longest start first, so that two of them do not end the run one after the other.
SECONDS = {
    ("hl_kbest_merge", "prove"): 1460, ("hl_tbuf", "count"): 710, ("hl_rot_admit", "prove"): 608,
    ("hl_out", "order"): 139,
    ("hl_ctl", "prove"): 87, ("hl_out", "data"): 38, ("hl_kbest_merge", "cover"): 173,
    ("hl_tbuf", "cover"): 14, ("hl_rot_admit", "cover"): 11,
}


def run(name, task, build, timeout):
    workdir = os.path.join(build, f"{name}_{task}")
    cmd = ["sby", "-f", "-d", workdir, f"{name}.sby", task]
    start = time.time()
    try:
        proc = subprocess.run(cmd, cwd=HERE, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=timeout)
        status = "unknown"
        for line in proc.stdout.splitlines():
            if " DONE (" in line:
                status = line.split(" DONE (", 1)[1].split(",", 1)[0]
        # only PASS counts; UNKNOWN, TIMEOUT, ERROR and FAIL are failures
        ok = proc.returncode == 0 and status == "PASS"
    except subprocess.TimeoutExpired:
        status, ok = "TIMEOUT", False
    return name, task, ok, status, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=2, help="proofs run at once")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per proof")
    parser.add_argument("only", nargs="*", help="run only these sby files (without .sby)")
    args = parser.parse_args()

    build = os.environ.get("HL_FORMAL_BUILD") or os.path.join(ROOT, "build", "formal")
    os.makedirs(build, exist_ok=True)
    todo = [p for p in PROOFS if not args.only or p[0] in args.only]
    todo.sort(key=lambda p: -SECONDS.get(p, 0))

    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run, name, task, build, args.timeout) for name, task in todo]
        for job in concurrent.futures.as_completed(jobs):
            name, task, ok, status, secs = job.result()
            print(f"{'PASS' if ok else 'FAIL'} {name}:{task} ({status}, {secs:.0f} s)", flush=True)
            if ok:
                passed += 1
            else:
                failed += 1

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
