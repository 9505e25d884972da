import argparse
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))

# The units that rotate, detect and write out a received vector. hl_qrd forms the reciprocals
# that spare them a divider, so the channel path is not checked.
RECEIVE_UNITS = ("hl_rot", "hl_lin", "hl_kbest", "hl_llr", "hl_out")
DIVIDER_TYPES = ("$div", "$mod", "$divfloor", "$modfloor")
BUILDS = (("full", ()), ("reduced", (("MAX_STREAMS", 2), ("MAX_RX", 2), ("K_MAX", 4), ("BANK_TONES", 256))))
TIMEOUT = 600


def design_files(root, filelist):
    """Source files of a file list, with each list it names by -f read in its place."""
    files = []
    for line in open(os.path.join(root, filelist)):
        line = line.split("//")[0].strip()
        if not line or line.startswith("+"):
            continue
        if line.startswith("-f "):
            files += design_files(root, line[3:].strip())
        else:
            files.append(line)
    return files


# No proc or opt pass runs. The frontend makes a cell of every divide and modulo that elaboration
# did not fold, so each one of the RTL is counted, used or not, and the passes took most of the
# run time on the full build.
def yosys_script(root, params, modules, lists):
    generics = " ".join("-G %s=%d" % p for p in params)
    lines = [
        "read_slang --keep-hierarchy -I%s/rtl/include --top hl_mimo %s %s" % (
            root, generics, " ".join(os.path.join(root, f) for f in design_files(root, "rtl/hl_mimo_sim.f"))),
        "hierarchy -check -top hl_mimo",
        "tee -q -o %s ls" % modules]
    for cell_type, (cells, count, attrs) in zip(DIVIDER_TYPES, lists):
        lines.append("tee -q -o %s select -list t:\\%s" % (cells, cell_type))
        lines.append("tee -q -o %s select -count t:\\%s" % (count, cell_type))
        lines.append("tee -q -o %s printattrs t:\\%s" % (attrs, cell_type))
    return "\n".join(lines + [""])


def read_modules(path):
    lines = [l.strip() for l in open(path) if l.strip()]
    if not lines or not re.match(r"^(\d+) modules:$", lines[0]):
        raise ValueError("module list %s does not start with a count" % path)
    total = int(lines[0].split()[0])
    names = lines[1:]
    if len(names) != total:
        raise ValueError("module list %s names %d of %d modules" % (path, len(names), total))
    return names


def read_dividers(path, count_path, attrs_path):
    """(module, cell, source) of each listed cell. printattrs walks the design in the order of
    select -list; the source is left empty where the two lists do not pair up."""
    cells = []
    for line in open(path):
        line = line.strip()
        if not line:
            continue
        module, sep, cell = line.partition("/")
        if not sep or not module or not cell:
            raise ValueError("divider list line cannot be read: %r" % line)
        cells.append((module, cell))
    counted = re.findall(r"(\d+) objects", open(count_path).read())
    if len(counted) != 1 or int(counted[0]) != len(cells):
        raise ValueError("divider list of %d cells does not match the count %s" % (len(cells), counted))
    sources = []
    for line in open(attrs_path):
        if re.match(r"^\S+$", line.strip()) and not line.startswith(" "):
            sources.append([line.strip(), ""])
        elif sources and re.search(r'src="([^"|]+)', line):
            sources[-1][1] = re.search(r'src="([^"|]+)', line).group(1)
    if [name for name, _ in sources] != [cell for _, cell in cells]:
        sources = [[cell, ""] for _, cell in cells]
    return [(module, cell, source) for (module, cell), (_, source) in zip(cells, sources)]


def receive_paths(modules):
    """Hierarchical path of each receive unit, from the module names of --keep-hierarchy."""
    paths = {}
    for name in modules:
        unit, sep, path = name.partition("$")
        if sep and unit in RECEIVE_UNITS and re.match(r"^hl_mimo\.[^.]+$", path):
            paths.setdefault(unit, []).append(path)
    return paths


def check_build(root, label, params, rundir):
    """Messages of the failures, and a FIGURE line when the build was checked."""
    base = os.path.join(rundir, "rx_divider_%s" % label)
    script, log, modules = base + ".ys", base + ".log", base + "_modules.txt"
    lists = [(base + "_%s.txt" % t[1:], base + "_%s_count.txt" % t[1:], base + "_%s_attrs.txt" % t[1:])
             for t in DIVIDER_TYPES]
    for path in [modules] + [p for pair in lists for p in pair]:
        if os.path.exists(path):
            os.remove(path)
    with open(script, "w") as out:
        out.write(yosys_script(root, params, modules, lists))
    try:
        run = subprocess.run(["yosys", "-q", "-l", log, "-s", script], cwd=root, timeout=TIMEOUT,
                             stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    except subprocess.TimeoutExpired:
        return ["%s build: yosys did not finish in %d s" % (label, TIMEOUT)], None
    if run.returncode != 0:
        tail = " | ".join(run.stdout.strip().splitlines()[-4:])
        return ["%s build: yosys exited with %d (%s; log %s in the run folder)" % (
            label, run.returncode, tail, os.path.basename(log))], None
    try:
        names = read_modules(modules)
        cells = [(cell_type,) + found for cell_type, files in zip(DIVIDER_TYPES, lists)
                 for found in read_dividers(*files)]
    except (OSError, ValueError) as error:
        return ["%s build: %s" % (label, error)], None

    # RECEIVE PATH MODULES
    paths = receive_paths(names)
    failures = ["%s build: no instance of %s under hl_mimo" % (label, unit) for unit in RECEIVE_UNITS
                if unit not in paths]
    prefixes = [p for unit in RECEIVE_UNITS for p in paths.get(unit, [])]
    checked = {n for n in names if any(n.partition("$")[2] == p or n.partition("$")[2].startswith(p + ".")
                                       for p in prefixes)}
    outside = 0
    for cell_type, module, cell, source in cells:
        if module in checked:
            unit, _, path = module.partition("$")
            failures.append("%s build: %s cell %s in module %s (instance %s)%s" % (
                label, cell_type, cell, unit, path, ", from " + source if source else ""))
        else:
            outside += 1
    figure = ("FIGURE rx_dividers_%s %d target 0 (%s cells in %d module instances of %s and below; %d "
              "elsewhere in hl_mimo)" % (label, len(cells) - outside, ", ".join(DIVIDER_TYPES), len(checked),
                                         ", ".join(RECEIVE_UNITS), outside))
    return failures, figure


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("rundir")
    parser.add_argument("--root", default=ROOT, help="tree to check, the clone itself unless given")
    opts, _ = parser.parse_known_args()
    os.makedirs(opts.rundir, exist_ok=True)
    report = os.path.join(opts.rundir, "rx_divider.txt")
    if os.path.exists(report):
        os.remove(report)
    if not shutil.which("yosys"):
        print("RX DIVIDER FAIL yosys is not installed")
        return 1

    failures, figures = [], []
    for label, params in BUILDS:
        found, figure = check_build(os.path.abspath(opts.root), label, params, opts.rundir)
        failures += found
        if figure:
            figures.append(figure)
    for failure in failures:
        print("RX DIVIDER FAIL %s" % failure)
    with open(report, "w") as out:
        for line in figures:
            out.write(line + "\n")
        out.write("VERDICT %s\n" % ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
