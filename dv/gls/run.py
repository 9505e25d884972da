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
# The macro models and their RAM body, as the simulation file list of the RTL names them
MACRO_DIR = "rtl/sim/"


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
    """Cells and macros of the elaborated netlist, every instance of a module counted."""
    bodies = {}
    for m in re.finditer(r"^module\s+(\\\S+|\w+)\s*\((.*?)^endmodule", text, re.M | re.S):
        bodies[m.group(1).lstrip("\\")] = m.group(2)
    counts = {}

    def count(module):
        if module not in counts:
            counts[module] = 0
            for m in re.finditer(r"^\s+(\\\S+|\w+)\s+(?:\\\S+|\w+)\s*\(", bodies[module], re.M):
                kind = m.group(1).lstrip("\\")
                if kind in bodies:
                    counts[module] += count(kind)
                elif kind not in ("module", "input", "output", "wire", "assign"):
                    counts[module] += 1
        return counts[module]

    return count("hl_mimo_gate") if "hl_mimo_gate" in bodies else 0


def reference(prefix, name):
    if re.match(r"^[A-Za-z_]\w*$", name):
        return prefix + name
    return prefix + "\\" + name + " "


def names(filename):
    """Fields of each line of a list in dv/gls/."""
    rows = []
    for line in open(os.path.join(ROOT, GLS, filename)):
        fields = line.split("#")[0].split()
        if fields:
            rows.append(fields)
    return rows


def net_bits(name, nets, prefix):
    """(label, index, reference) of every bit of an RTL net, most significant first, or a reason it has none.
    The index is None for a scalar."""
    gate = dict((row[0], row[1]) for row in names("renamed.txt")).get(name, name)
    label = lambda i: name if i is None else "%s[%d]" % (name, i)
    if gate in nets:
        if nets[gate] is None:
            return [(label(None), None, reference(prefix, gate))], ""
        msb, lsb = nets[gate]
        if lsb != 0 or msb < lsb:
            return None, "%s is [%d:%d] in the netlist" % (name, msb, lsb)
        return [(label(i), i, "%s[%d]" % (reference(prefix, gate), i)) for i in range(msb, -1, -1)], ""
    pattern = re.compile(re.escape(gate) + r"\[(\d+)\]$")
    bits = sorted((int(m.group(1)) for m in map(pattern.match, nets) if m), reverse=True)
    if not bits:
        return None, "%s not in the netlist" % (name if gate == name else "%s (%s)" % (name, gate))
    if bits != list(range(bits[0], -1, -1)):
        return None, "%s lacks bits %s in the netlist" % (
            name, " ".join(str(i) for i in sorted(set(range(bits[0] + 1)) - set(bits))))
    return [(label(i), i, reference(prefix, "%s[%d]" % (gate, i))) for i in bits], ""


def write_probes(path, nets):
    """Assignments of the probes of dv/gls/hl_mimo.v, each with a check of its width."""
    errors = []
    with open(path, "w") as out:
        out.write("// written by dv/gls/run.py from dv/gls/probes.txt\n")
        for (name,) in names("probes.txt"):
            bits, error = net_bits(name, nets, "u_gate.")
            if error:
                errors.append(error)
                continue
            out.write("assign %s = {\n%s\n};\n" % (name, ",\n".join("  " + ref for _, _, ref in bits)))
            out.write('initial if ($bits(%s) != %d) $fatal(1, "probe %s has %d bits in the netlist");\n'
                      % (name, len(bits), name, len(bits)))
    return errors


def write_reset_checks(path, nets):
    """The task check_nets of tb_gls_reset, one check_net call per bit of dv/gls/reset_nets.txt."""
    checks, errors = [], []
    for (name,) in names("reset_nets.txt"):
        bits, error = net_bits(name, nets, "dut.u_gate.")
        if error:
            errors.append(error)
        else:
            checks += [(label, ref) for label, _, ref in bits]
    if errors:
        return 0, errors
    width = max(len(label) for label, _ in checks)
    with open(path, "w") as out:
        out.write("// written by dv/gls/run.py from dv/gls/reset_nets.txt\n")
        out.write("`define HL_GLS_NETS %d\n" % len(checks))
        out.write("`define HL_GLS_NAME_W %d\n\n" % (8 * width))
        out.write("task check_nets;\n  begin\n")
        for i, (label, ref) in enumerate(checks):
            out.write('    check_net(%d, "%s", %s);\n' % (i, label, ref))
        out.write("  end\nendtask\n")
    return len(checks), []


# CELLS INLINED FOR ICARUS
# Icarus needs about 10 KB per cell instance, more than the shared machine has
# free for the whole netlist. For the start from X the gate primitives of the
# combinational cell models are copied into the netlist in place of each
# instance, with the same primitives and so the same X behaviour; the flops
# keep their models.
def cell_models(paths):
    """Ports, internal wires and gates of each combinational cell model (and, or, not and buf only)."""
    cells = {}
    for path in paths:
        text = open(path).read()
        text = re.sub(r"^\s*specify\b.*?^\s*endspecify\b", "", text, flags=re.M | re.S)
        text = re.sub(r"^primitive\b.*?^endprimitive\b", "", text, flags=re.M | re.S)
        for m in re.finditer(r"^module\s+(\w+)\s*\(([^)]*)\);(.*?)^endmodule", text, re.M | re.S):
            body = re.sub(r"//.*", "", m.group(3))
            statements = [t.strip() for t in body.split(";") if t.strip()]
            ports = [p.strip() for p in m.group(2).split(",") if p.strip()]
            wires, gates, plain = [], [], bool(ports)
            for st in statements:
                kind = st.split()[0]
                if kind in ("input", "output"):
                    continue
                if kind == "wire":
                    wires += [w.strip() for w in st[4:].split(",")]
                    continue
                g = re.match(r"^(and|or|not|buf)\s*\((.*)\)$", st, re.S)
                if not g:
                    plain = False
                    break
                gates.append((g.group(1), [t.strip() for t in g.group(2).split(",")]))
            if plain and gates:
                cells[m.group(1)] = (ports, wires, gates)
    return cells


def inline_cells(text, cells):
    """The netlist with every instance of a cell of cells replaced by its gates, and the count replaced."""
    instance = re.compile(r"^(\s*)(\w+)\s+(\\\S+|\w+)\s*\((.*?)\);[ \t]*$", re.M | re.S)
    pin = re.compile(r"\.(\w+)\s*\((.*?)\)\s*(?:,|$)", re.S)
    count = [0]

    def local(inst, name):
        return "\\%s.%s " % (inst.lstrip("\\").rstrip(), name)

    def replace(m):
        indent, kind, inst, pins = m.groups()
        if kind not in cells:
            return m.group(0)
        ports, wires, gates = cells[kind]
        conn = dict((p, e.strip()) for p, e in pin.findall(pins.strip()))
        if set(conn) - set(ports):
            return m.group(0)
        names = dict((w, local(inst, w)) for w in wires)
        lines = []
        for p in ports:
            if not conn.get(p):
                names[p] = local(inst, p)
                lines.append("%swire %s;" % (indent.lstrip("\n"), names[p]))
            else:
                names[p] = conn[p]
        lines += ["%swire %s;" % (indent.lstrip("\n"), names[w]) for w in wires]
        # a space ends every terminal, because an escaped name needs one before the comma
        lines += ["%s%s (%s);" % (indent.lstrip("\n"), g, ", ".join(names.get(t, t) + " " for t in terms))
                  for g, terms in gates]
        count[0] += 1
        return "\n".join(lines)

    out = instance.sub(replace, text)
    return out, count[0]


def gate_files(work):
    cells = os.path.join(os.environ.get("FLOW_HOME", ""), "platforms", "asap7", "verilog", "stdcell")
    files = []
    for pattern in CELL_FILES:
        found = sorted(glob.glob(os.path.join(cells, pattern)))
        if not found:
            return None, "no ASAP7 cell models %s in %s" % (pattern, cells)
        files += found
    macros = [l for l in run_tests.filelist_lines("rtl/hl_mimo_sim.f") if l.startswith(MACRO_DIR)]
    if not macros:
        return None, "no macro models of %s in rtl/hl_mimo_sim.f" % MACRO_DIR
    return [os.path.join(work, "hl_mimo_gate.v"), os.path.join(GLS, "hl_mimo.v")] + macros + files, ""


# TOP-LEVEL TEST
def gls_tests():
    tests = []
    for line in open(os.path.join(ROOT, GLS, "tests.txt")):
        fields = line.split("#")[0].split()
        if fields:
            seed = next((int(a.split("=")[1]) for a in fields[1:] if a.startswith("+SEED=")), 1)
            tests.append((fields[0], fields[1:], seed))
    return tests


def available_gb():
    for line in open("/proc/meminfo"):
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) / 1024.0 / 1024.0
    return 0.0


def memory_short(what, memory_gb):
    free = available_gb()
    if free < memory_gb:
        fail("%s needs about %.0f GB of free memory, %.1f GB available (--memory, GLS_MEMORY of make gls)"
             % (what, memory_gb, free))
        return True
    return False


def run_log(log):
    text = open(log, errors="replace").read()
    results = re.findall(r"^RESULT: (PASS|FAIL.*)$", text, re.M)
    return text, results, os.path.relpath(log, ROOT)


def record_top(work, sizes, jobs, memory_gb):
    """Runs the tests of dv/gls/tests.txt on the RTL with the recorder bound to hl_mimo; the records made."""
    tests = gls_tests()
    if not tests:
        fail("no test in %s" % os.path.join(GLS, "tests.txt"))
        return []
    if memory_short("record build", memory_gb):
        return []
    mdir = os.path.join(work, "record")
    os.makedirs(mdir, exist_ok=True)
    if os.path.exists(os.path.join(mdir, "sim")):
        os.remove(os.path.join(mdir, "sim"))
    defines = ["-DHL_TB_%s=%d" % (k, v) for k, v in sorted(sizes.items())]
    start = time.time()
    built, log = run_tests.build(run_tests.top_build_name(sizes), "dv/tb/files.f", "tb_hl_mimo", jobs, defines,
                                 mdir=mdir)
    if not built:
        fail("record build, see %s" % os.path.relpath(log, ROOT))
        return []
    print("BUILT  verilator %s with the recorder %.0f s" % (run_tests.top_build_name(sizes), time.time() - start))
    sys.stdout.flush()

    records = []
    for name, args, seed in tests:
        rundir = os.path.join(work, "run", name)
        os.makedirs(rundir, exist_ok=True)
        log = os.path.join(rundir, "record.log")
        record = os.path.join(rundir, "record.txt")
        open(log, "w").close()
        if os.path.exists(record):
            os.remove(record)
        start = time.time()
        code = log_run([os.path.join(mdir, "sim"), "+BUILD=" + rundir, "+verilator+rand+reset+2",
                        "+verilator+seed+%d" % seed, "+RECORD=" + record] + args, log, 3600)
        text, results, where = run_log(log)
        cycles = re.search(r"^INFO (cycles \d+ .*)$", text, re.M)
        classes = re.search(r"^INFO record (\d+) cycles, vectors mmse (\d+) mmse-sic (\d+) kbest (\d+)$", text, re.M)
        if code != 0:
            fail("%s record exit code %d, see %s" % (name, code, where))
        elif results != ["PASS"]:
            fail("%s record %s, see %s" % (name, results[0] if results else "no RESULT line", where))
        elif not cycles or not classes:
            fail("%s record printed no cycle or vector count, see %s" % (name, where))
        elif "0" in classes.groups()[1:]:
            fail("%s record left a detector without a vector (mmse %s, mmse-sic %s, kbest %s), see %s"
                 % ((name,) + classes.groups()[1:] + (where,)))
        else:
            print("PASS   %s record %.0f s, %s, %s recorded cycles, vectors mmse %s mmse-sic %s kbest %s"
                  % ((name, time.time() - start, cycles.group(1)) + classes.groups()))
            records.append((name, record))
            continue
        records.append((name, None))
    sys.stdout.flush()
    return records


def replay_top(work, files, records, memory_gb):
    """Replays each record on the netlist under Icarus and compares every output port in every cycle."""
    if not records:
        return fail("no record to replay")
    ok = True
    if any(record is None for _, record in records):
        ok = fail("replay of %s not started, no record" % " ".join(n for n, r in records if r is None))
    records = [(n, r) for n, r in records if r]
    if not records:
        return False
    if memory_short("Icarus replay", memory_gb):
        return False
    idir = os.path.join(work, "icarus")
    os.makedirs(idir, exist_ok=True)
    image = build_icarus(work, files, "tb_gls_replay")
    if not image:
        return False

    for name, record in records:
        if memory_short("Icarus replay", memory_gb):
            return False
        ok = replay(name, image, record, os.path.join(work, "run", name, "replay.log")) and ok
    return ok


def replay(name, image, record, log, timeout=4 * 3600):
    """Runs one record on an Icarus image of tb_gls_replay; whether every output matched."""
    open(log, "w").close()
    start = time.time()
    code = log_run(["vvp", "-n", image, "+RECORD=" + record], log, timeout)
    text, results, where = run_log(log)
    if "\nTIMEOUT after " in text:
        return fail("%s replay not done in %d s, see %s" % (name, timeout, where))
    if code != 0:
        return fail("%s replay exit code %d, see %s" % (name, code, where))
    if results != ["PASS"]:
        for line in re.findall(r"^(?:ERROR|INFO (?:record|vectors)) .*$", text, re.M):
            print("       " + line)
        return fail("%s replay %s, see %s" % (name, results[0] if results else "no RESULT line", where))
    info = re.search(r"^INFO (record .*)$", text, re.M)
    classes = re.search(r"^INFO (vectors .*)$", text, re.M)
    print("PASS   %s replay %.0f s, %s, %s" % (name, time.time() - start, info.group(1), classes.group(1)))
    return True


# ICARUS BUILD
def build_icarus(work, files, top):
    """The netlist with its combinational cells inlined, built with the testbench top; the image or None."""
    idir = os.path.join(work, "icarus")
    start = time.time()
    cells = cell_models([f for f in files if f.endswith(".v") and "_RVT_" in os.path.basename(f)])
    if not cells:
        fail("%s: no combinational cell model with gate primitives only" % top)
        return None
    netlist = os.path.join(work, "hl_mimo_gate.v")
    text, inlined = inline_cells(open(netlist).read(), cells)
    left = sorted(set(re.findall(r"^\s+(\w+_ASAP7_75t_R)\s", text, re.M)) - set(cells))
    flat = os.path.join(idir, "hl_mimo_gate.v")
    with open(flat, "w") as out:
        out.write(text)
    del text
    print("INLINED %d cell instances in %.0f s, cells kept as modules: %s"
          % (inlined, time.time() - start, " ".join(left) or "none"))
    sys.stdout.flush()
    return compile_icarus(idir, top, [flat if f == netlist else f for f in files], ["-I" + idir, "-I" + work])


def compile_icarus(idir, top, files, options):
    """Testbench top of dv/gls/ with files; the image or None."""
    log = os.path.join(idir, "build_%s.log" % top)
    open(log, "w").close()
    image = os.path.join(idir, "%s.vvp" % top)
    if os.path.exists(image):
        os.remove(image)
    cmd = ["iverilog", "-g2012", "-Irtl/include"] + options + ["-s", top, "-o", image,
                                                               os.path.join(GLS, top + ".v")] + files
    start = time.time()
    code = log_run(cmd, log, 3600)
    if code != 0 or not os.path.exists(image):
        fail("%s build, see %s" % (top, os.path.relpath(log, ROOT)))
        return None
    print("BUILT  icarus %s %.0f s" % (top, time.time() - start))
    sys.stdout.flush()
    return image


# RTL UNDER ICARUS
# Post step of a top-level test line with +RECORD: the record that the test wrote under Verilator is
# replayed on the RTL of rtl/hl_mimo_sim.f, built under Icarus at the sizes of the line. The replay
# stops after RTL_TIMEOUT seconds, within the limit that the test runner gives a post step.
RTL_TIMEOUT = 600


def replay_rtl(rundir, args):
    record = os.path.join(rundir, "record.txt")
    if not os.path.exists(record):
        return fail("no record %s, the test line needs +RECORD" % record)
    idir = os.path.join(rundir, "icarus")
    os.makedirs(idir, exist_ok=True)
    lines = run_tests.filelist_lines("rtl/hl_mimo_sim.f")
    options = ["-I" + l[len("+incdir+"):] for l in lines if l.startswith("+incdir+")]
    options += ["-Ptb_gls_replay.%s=%d" % size for size in sorted(run_tests.top_sizes(args).items())]
    image = compile_icarus(idir, "tb_gls_replay", [l for l in lines if l.endswith(".v")], options)
    return bool(image) and replay(os.path.basename(rundir), image, record, os.path.join(idir, "replay.log"),
                                  RTL_TIMEOUT)


# RESET FROM X
def run_reset(work, files, nets, memory_gb):
    idir = os.path.join(work, "icarus")
    os.makedirs(idir, exist_ok=True)
    count, errors = write_reset_checks(os.path.join(idir, "reset_nets.vh"), nets)
    if errors:
        return fail("reset check: %s (see %s)" % ("; ".join(errors), os.path.join(GLS, "renamed.txt")))
    if memory_short("Icarus reset check", memory_gb):
        return False
    image = build_icarus(work, files, "tb_gls_reset")
    if not image:
        return False
    print("CHECKS %d net bits" % count)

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
    parser.add_argument("--step", choices=("all", "top", "record", "reset"), default="all")
    parser.add_argument("--memory", type=float, default=7, help="GB of free memory each build and run needs")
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
    errors = write_probes(os.path.join(opts.work, "hl_gls_probes.vh"), nets)
    if errors:
        return fail("probes: %s (see %s)" % ("; ".join(errors), os.path.join(GLS, "renamed.txt"))) or 1
    print("NETLIST %s, %d cells and macros" % (os.path.relpath(opts.netlist, ROOT), count_cells(text)))
    sys.stdout.flush()
    del text
    files, error = gate_files(opts.work)
    if error:
        return fail(error) or 1

    ok = True
    if opts.step in ("all", "reset"):
        ok = run_reset(opts.work, files, nets, opts.memory) and ok
    if opts.step in ("all", "top", "record"):
        records = record_top(opts.work, sizes, opts.jobs, opts.memory)
        ok = bool(records) and all(r for _, r in records) and ok
    if opts.step in ("all", "top"):
        ok = replay_top(opts.work, files, records, opts.memory) and ok
    print("gls: %s" % ("pass" if ok else "FAIL"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
