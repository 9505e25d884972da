#!/usr/bin/env python3

import argparse
import glob
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "scripts"))
import run_tests  # noqa: E402

GLS = os.path.join("dv", "gls")
CELL_FILES = ("*RVT*.v", "empty.v")
MACRO_FILES = ("rtl/sim/fakeram7_2048x39.v", "rtl/sim/fakeram7_256x34.v", "rtl/sim/fakeregfile_64x64.v")

# The testbench files of dv/tb/files.f less the RTL libraries and the bound
# checkers, which reach into modules and nets that the netlist no longer has.
NOT_GATE_LEVEL = ("-y ", "+libext", "dv/checkers/", "dv/formal/")

# Same flags as make test; the netlist also names its cells' timescale.
VERILATOR_FLAGS = run_tests.VERILATOR_FLAGS + ["--timescale", "1ns/1ps", "-Wno-SPECIFYIGN"]


def log_run(cmd, log, timeout, cwd=ROOT):
    with open(log, "a") as out:
        out.write("$ " + " ".join(cmd) + "\n")
        out.flush()
        try:
            return subprocess.run(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            out.write("TIMEOUT after %d s\n" % timeout)
            return -1


def fail(msg):
    print("FAIL   " + msg)
    sys.stdout.flush()
    return False


# NETLIST
def netlist_sources():
    files = [os.path.join(ROOT, l.strip()) for l in open(os.path.join(ROOT, "rtl", "hl_mimo.f"))
             if l.strip().endswith(".v")]
    files += glob.glob(os.path.join(ROOT, "rtl", "include", "*.vh"))
    files += [os.path.join(ROOT, "syn", "config.mk")]
    return files


def read_netlist(path):
    """Text of the joined netlist with its top renamed hl_mimo_gate, and the nets of that top."""
    text = open(path).read()
    top = re.search(r"^module hl_mimo\s*\(", text, re.M)
    if not top:
        return None, None, "no module hl_mimo"
    end = text.find("\nendmodule", top.start())
    if end < 0:
        return None, None, "module hl_mimo has no endmodule"
    nets = {}
    for m in re.finditer(r"^\s*wire\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;", text[top.start():end], re.M):
        name = m.group(3)[1:] if m.group(3).startswith("\\") else m.group(3)
        nets[name] = (int(m.group(1)), int(m.group(2))) if m.group(1) else None
    renamed = text[:top.start()] + "module hl_mimo_gate(" + text[top.end():]
    return renamed, nets, ""


def count_cells(text):
    return len(re.findall(r"^\s+(?:\w+_ASAP7_75t_R|fakeram\w+|fakeregfile\w+)\s+\S+\s*\(", text, re.M))


def reference(name):
    if re.match(r"^[A-Za-z_]\w*$", name):
        return "dut.u_gate." + name
    return "dut.u_gate.\\" + name + " "


def net_bits(name, nets):
    """Hierarchical references of every bit of one net, or None when the netlist has no such net."""
    if name in nets:
        if nets[name] is None:
            return [(name, reference(name))]
        msb, lsb = nets[name]
        step = -1 if msb >= lsb else 1
        return [("%s[%d]" % (name, i), "%s[%d]" % (reference(name), i)) for i in range(msb, lsb + step, step)]
    bits = sorted((int(m.group(1)) for m in (re.match(re.escape(name) + r"\[(\d+)\]$", n) for n in nets) if m),
                  reverse=True)
    if not bits:
        return None
    return [("%s[%d]" % (name, i), reference("%s[%d]" % (name, i))) for i in bits]


def reset_nets(nets):
    """(label, reference) of every bit in dv/gls/reset_nets.txt, and the names the netlist lacks."""
    checks, missing = [], []
    for line in open(os.path.join(ROOT, GLS, "reset_nets.txt")):
        fields = line.split("#")[0].split()
        if not fields:
            continue
        bits = net_bits(fields[-1], nets)
        if bits is None:
            missing.append(" as ".join(dict.fromkeys([fields[0], fields[-1]])))
            continue
        checks += [(label.replace(fields[-1], fields[0], 1), ref) for label, ref in bits]
    return checks, missing


def write_reset_checks(path, checks):
    width = max(len(label) for label, _ in checks)
    with open(path, "w") as out:
        out.write("// written by dv/gls/run.py from dv/gls/reset_nets.txt\n")
        out.write("`define HL_GLS_NETS %d\n" % len(checks))
        out.write("`define HL_GLS_NAME_W %d\n\n" % (8 * width))
        out.write("task check_nets;\n  begin\n")
        for i, (label, ref) in enumerate(checks):
            out.write('    check_net(%d, "%s", %s);\n' % (i, label, ref))
        out.write("  end\nendtask\n")


def gate_files(work):
    cells = os.path.join(os.environ.get("FLOW_HOME", ""), "platforms", "asap7", "verilog", "stdcell")
    files = []
    for pattern in CELL_FILES:
        found = sorted(glob.glob(os.path.join(cells, pattern)))
        if not found:
            return None, "no ASAP7 cell models %s in %s" % (pattern, cells)
        files += found
    return [os.path.join(work, "hl_mimo_gate.v"), os.path.join(GLS, "hl_mimo.v")] + list(MACRO_FILES) + files, ""


# TOP-LEVEL TEST
def gls_tests():
    tests = []
    for line in open(os.path.join(ROOT, GLS, "tests.txt")):
        fields = line.split("#")[0].split()
        if fields:
            seed = next((int(a.split("=")[1]) for a in fields[1:] if a.startswith("+SEED=")), 1)
            tests.append((fields[0], fields[1:], seed))
    return tests


def run_top(work, files, sizes, jobs):
    mdir = os.path.join(work, "verilator")
    os.makedirs(mdir, exist_ok=True)
    flist = os.path.join(mdir, "files.f")
    with open(flist, "w") as out:
        for line in run_tests.filelist_lines("dv/tb/files.f"):
            if not line.startswith(NOT_GATE_LEVEL):
                out.write(line + "\n")
        out.write("\n".join(files) + "\n")
    log = os.path.join(mdir, "build.log")
    open(log, "w").close()
    defines = ["-DHL_TB_%s=%d" % (k, v) for k, v in sorted(sizes.items())]
    cmd = ["verilator"] + VERILATOR_FLAGS + defines + ["-j", str(jobs), "-f", flist, "--top-module", "tb_hl_mimo",
                                                       "-Mdir", mdir, "-o", "sim"]
    start = time.time()
    code = log_run(cmd, log, 4 * 3600)
    build_secs = time.time() - start
    if code != 0 or not os.path.exists(os.path.join(mdir, "sim")):
        return fail("top-level build, see %s" % os.path.relpath(log, ROOT))
    print("BUILT  verilator %.0f s" % build_secs)

    ok = True
    for name, args, seed in gls_tests():
        rundir = os.path.join(work, "run", name)
        os.makedirs(rundir, exist_ok=True)
        log = os.path.join(rundir, "run.log")
        open(log, "w").close()
        start = time.time()
        code = log_run([os.path.join(mdir, "sim"), "+BUILD=" + rundir, "+verilator+rand+reset+2",
                        "+verilator+seed+%d" % seed] + args, log, 3600)
        secs = time.time() - start
        text = open(log, errors="replace").read()
        results = re.findall(r"^RESULT: (PASS|FAIL.*)$", text, re.M)
        cycles = re.search(r"^INFO (cycles \d+ .*)$", text, re.M)
        where = os.path.relpath(log, ROOT)
        if code != 0:
            ok = fail("%s exit code %d, see %s" % (name, code, where))
        elif results != ["PASS"]:
            ok = fail("%s %s, see %s" % (name, results[0] if results else "no RESULT line", where))
        elif not cycles:
            ok = fail("%s printed no cycle count, see %s" % (name, where))
        else:
            print("PASS   %s %.0f s, %s" % (name, secs, cycles.group(1)))
    return ok


# RESET FROM X
def run_reset(work, files, nets):
    checks, missing = reset_nets(nets)
    if missing:
        return fail("reset check: not in the netlist: %s (map them in %s)" % (", ".join(missing),
                                                                              os.path.join(GLS, "reset_nets.txt")))
    idir = os.path.join(work, "icarus")
    os.makedirs(idir, exist_ok=True)
    write_reset_checks(os.path.join(idir, "reset_nets.vh"), checks)
    log = os.path.join(idir, "build.log")
    open(log, "w").close()
    image = os.path.join(idir, "tb_gls_reset.vvp")
    if os.path.exists(image):
        os.remove(image)
    cmd = ["iverilog", "-g2005", "-Irtl/include", "-I" + idir, "-s", "tb_gls_reset", "-o", image,
           os.path.join(GLS, "tb_gls_reset.v")] + files
    start = time.time()
    code = log_run(cmd, log, 3600)
    if code != 0 or not os.path.exists(image):
        return fail("reset check build, see %s" % os.path.relpath(log, ROOT))
    print("BUILT  icarus %.0f s, %d net bits" % (time.time() - start, len(checks)))

    ok = True
    for cycles in (1, 8):
        log = os.path.join(idir, "reset_%d.log" % cycles)
        open(log, "w").close()
        start = time.time()
        code = log_run(["vvp", "-n", image, "+RESET_CYCLES=%d" % cycles], log, 3600)
        text = open(log, errors="replace").read()
        results = re.findall(r"^RESULT: (PASS|FAIL.*)$", text, re.M)
        where = os.path.relpath(log, ROOT)
        name = "reset_%d" % cycles
        if code != 0:
            ok = fail("%s exit code %d, see %s" % (name, code, where))
        elif results != ["PASS"]:
            bad = re.findall(r"^ERROR .*$", text, re.M)
            for line in bad[:40]:
                print("       " + line)
            ok = fail("%s %s, see %s" % (name, results[0] if results else "no RESULT line", where))
        else:
            info = re.search(r"^INFO (.*)$", text, re.M)
            print("PASS   %s %.0f s, %s" % (name, time.time() - start, info.group(1) if info else ""))
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True, help="joined netlist of hl_mimo")
    parser.add_argument("--work", required=True)
    parser.add_argument("--size", nargs="*", default=[], help="NAME=VALUE of the netlist's build")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--step", choices=("all", "top", "reset"), default="all")
    opts = parser.parse_args()
    os.chdir(ROOT)
    run_tests.use_compiler_cache()

    sizes = dict(run_tests.TOP_SIZES)
    for item in opts.size:
        key, _, value = item.partition("=")
        if key not in sizes or not value.isdigit():
            return fail("unknown size %s" % item) or 1
        sizes[key] = int(value)

    if not os.path.exists(opts.netlist):
        return fail("no netlist %s" % opts.netlist) or 1
    age = os.path.getmtime(opts.netlist)
    newer = [os.path.relpath(f, ROOT) for f in netlist_sources() if os.path.getmtime(f) > age]
    if newer:
        return fail("netlist older than %s" % " ".join(newer)) or 1
    text, nets, error = read_netlist(opts.netlist)
    if error:
        return fail("%s: %s" % (opts.netlist, error)) or 1
    os.makedirs(opts.work, exist_ok=True)
    with open(os.path.join(opts.work, "hl_mimo_gate.v"), "w") as out:
        out.write(text)
    print("NETLIST %s, %d cells and macros" % (os.path.relpath(opts.netlist, ROOT), count_cells(text)))
    files, error = gate_files(opts.work)
    if error:
        return fail(error) or 1

    ok = True
    if opts.step in ("all", "reset"):
        ok = run_reset(opts.work, files, nets) and ok
    if opts.step in ("all", "top"):
        ok = run_top(opts.work, files, sizes, opts.jobs) and ok
    print("gls: %s" % ("pass" if ok else "FAIL"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
