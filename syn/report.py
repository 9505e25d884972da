import argparse
import math
import re
import sys
from pathlib import Path

CORNERS = ["WC", "BC"]
FLOW_STEPS = ["2_1_floorplan", "3_3_place_gp", "4_1_cts", "5_1_grt", "5_2_route", "6_report"]
ELAPSED = r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\. .*Peak memory: \d+KB"
SLACK = r"^HL slack (\S+) setup (\S+) hold (\S+) tns (\S+) hold_tns (\S+)$"
RESET = r"^HL reset (\S+) setup (\S+) hold (\S+)$"
ARRIVAL = r"^\s*(\S+)\s+(\S+)\s+(\S+)(?:\s+block\s+(\S+)\s+(\S+))?\s*$"

class Missing(Exception):
    pass

def fail(message):
    raise Missing(message)

def read(path, stamp=False):
    path.is_file() or fail(f"missing report {path}")
    return path.stat().st_mtime if stamp else path.read_text(errors="replace")

def find(pattern, text, where, kind=None, message=None):
    match = re.search(pattern, text, re.M) or fail((message or f"no match for '{pattern}'") + f" in {where}")
    try:
        return kind(*match.groups()) if kind else match
    except ValueError:
        fail((message or f"unparsed figure in '{match.group(0)}'") + f" in {where}")

# STA LOGS
def slacks(text, where, finite=True):
    lines, found = re.findall(r"^HL slack .*$", text, re.M), {}
    for line in lines:
        corner, *values = find(SLACK, line, where, lambda *fields: (fields[0], *map(float, fields[1:])))
        any(map(math.isnan, values)) and fail(f"unparsed figure in '{line}' in {where}")
        if finite and not all(math.isfinite(v) and abs(v) < 1e20 for v in values):
            fail(f"no constrained path behind '{line}' in {where}")
        found[corner] = tuple(values)
    len(lines) == len(found) and set(found) == set(CORNERS) or fail(f"expected one WC and one BC slack line in {where}")
    return found

def sta_log(path):
    text = read(path)
    for line in re.findall(r"^HL .*$", text, re.M):
        re.match(r"HL (cells \d+|unrouted \d+|slack .*|reset .*|early .*|done)$", line) or fail(
            f"unparsed line '{line}' in {path}")
    return text, find(r"^HL cells (\d+)$", text, path, int), slacks(text, path)

# Setup and hold from rst_n per corner, or None for a design without rst_n. Every figure must be a number
# where the design has rst_n, because a path from it that is not timed is no pass.
def resets(text, where, has_reset):
    lines, found = re.findall(r"^HL reset .*$", text, re.M), {}
    lines or fail(f"no reset line in {where}")
    if lines == ["HL reset none"]:
        has_reset and fail(f"'HL reset none' in {where}, but the design has rst_n")
        return None
    has_reset or fail(f"reset figures in {where}, but the design has no rst_n")
    for line in lines:
        corner, *figures = find(RESET, line, where, message=f"unparsed line '{line}'").groups()
        "none" in figures and fail(f"no timed path from rst_n behind '{line}' in {where}")
        values = find(RESET, line, where, lambda c, *f: tuple(map(float, f)), f"unparsed line '{line}'")
        all(math.isfinite(v) and abs(v) < 1e20 for v in values) or fail(
            f"no timed path from rst_n behind '{line}' in {where}")
        corner in found and fail(f"two reset lines for {corner} in {where}")
        found[corner] = tuple(values)
    set(found) == set(CORNERS) or fail(f"expected one WC and one BC reset line in {where}")
    return found

# The rst_n port in the module header of a yosys netlist, read only as far as the header
def netlist_has_reset(path, module):
    read(path, stamp=True)
    head = None
    with open(path, errors="replace") as netlist:
        for line in netlist:
            if head is None and re.match(rf"\s*module\s+{re.escape(module)}\s*\(", line):
                head = ""
            if head is not None:
                head += line
                if ";" in line:
                    break
    head is not None or fail(f"no module {module} in {path}")
    return "rst_n" in re.findall(r"\w+", head.split("(", 1)[1])

# The setup path with the least slack among the full path reports of the log, which also show paths from rst_n
def worst_path(text, where):
    paths = []
    for block in re.split(r"^(?=Startpoint: )", text, flags=re.M)[1:]:
        kind = re.search(r"^Path Type: (\S+)$", block, re.M)
        slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", block, re.M)
        if kind and kind.group(1) == "max" and slack:
            paths.append((float(slack.group(1)), block))
    paths or fail(f"no setup path report in {where}")
    block = min(paths, key=lambda path: path[0])[1]
    return " -> ".join(find(rf"^{end}: (.*)$", block, where, str) for end in ["Startpoint", "Endpoint"])

def reset_lines(reset, held=CORNERS):
    return [f"reset {c} setup {setup:.2f} ps" + (f" hold {hold:.2f} ps" if c in held else "")
            for c, (setup, hold) in sorted(reset.items())] if reset else ["reset none, no rst_n"]

# CLOCK ARRIVALS
def clock_arrivals(results, stage):
    pins = {c: {} for c in CORNERS}  # early, late, those inside a block, own early and late without them
    for c, path in [(c, results / f"clock_{stage}_{c}.txt") for c in CORNERS]:
        for line in read(path).splitlines():
            pin, early, late, *inside = find(ARRIVAL, line, path, lambda pin, *f: (pin, *[float(x) for x in f if x]),
                                             f"unparsed line '{line}'")
            all(map(math.isfinite, [early, late, *inside])) or fail(f"no arrival in '{line}' in {path}")
            pin in pins[c] and fail(f"clock pin {pin} listed twice in {path}")
            pins[c][pin] = (early, late, inside) + ((early - inside[0], late - inside[1]) if inside else (early, late))
        pins[c] or fail(f"no clock pin in {path}")
    first = {c: min(a[0] for a in pins[c].values()) for c in CORNERS}
    return pins, first, {c: max(a[1] for a in pins[c].values()) for c in CORNERS}

# The reference pin is the least late at its worse corner, then the nearest, then the first by name.
def clock(name, results):
    pins, earliest, latest = clock_arrivals(results, "cts")
    if len({frozenset((p, bool(a[2])) for p, a in pins[c].items()) for c in CORNERS}) != 1:
        fail(f"the clock pins of {name} differ between the corners")
    offset = {p: math.floor(min(pins[c][p][2][0] for c in CORNERS)) if a[2] else 0 for p, a in pins["WC"].items()}
    lag = {(p, c): pins[c][p][3] + offset[p] - earliest[c] for p in offset for c in CORNERS}
    pin = min(offset, key=lambda p: (max(0.0, *(lag[p, c] for c in CORNERS)), max(abs(lag[p, c]) for c in CORNERS), p))
    spread = math.ceil(max(latest[c] - pins[c][pin][4] for c in CORNERS))
    print("".join(f"{name}: {c} clock pins {len(pins[c])} earliest {earliest[c]:.1f} ps latest {latest[c]:.1f} ps, "
                  f"{pin} launches at {lag[pin, c] + earliest[c]:.1f} ps ({lag[pin, c]:+.1f} ps)\n" for c in CORNERS)
          + f"HL_CLOCK_PIN_{name} = {pin.replace('$', '$$')}\nHL_CLOCK_SPREAD_{name} = {spread}\n"
          f"HL_CLOCK_EARLY_{name} = {math.floor(min(earliest.values()))}"
          + (f"\nHL_CLOCK_OFFSET_{name} = {offset[pin]}" if pins["WC"][pin][2] else ""))

# Each figure is the clock of the SDC less the routed arrival, at the earliest pin for the hold launch and the
# output capture and at the latest pin for the setup launch. A negative setup launch is optimistic.
def interface_clock(results, synth_log):
    pin, spread, early, offset = find(r"^HL interface clock pin (\S+) spread (\S+) early (\S+)(?: offset (\S+))?$",
                                      read(synth_log), synth_log, lambda pin, *f: (pin, *[float(x or 0) for x in f]))
    all(map(math.isfinite, [spread, early, offset])) or fail(f"unparsed interface clock figure in {synth_log}")
    arrivals, first, last = clock_arrivals(results, "final")
    for c in CORNERS:
        pin in arrivals[c] or fail(f"reference pin {pin} missing from {results / f'clock_final_{c}.txt'}")
        own = arrivals[c][pin]
        hold, setup, capture = own[3] + offset - first[c], own[4] + spread - last[c], early - first[c]
        figures = [("hold launch", hold, 1), ("setup launch", setup, -1), ("output capture", capture, 1)]
        late = [n for n, v, sign in figures if sign * v > 0.05]  # named, not failed
        yield (f"{c} clock {first[c]:.1f} to {last[c]:.1f} ps, " + ", ".join(f"{n} {v:+.1f}" for n, v, _ in figures)
               + (f" (optimistic: {', '.join(late)})" if late else ""))

# LAYOUT
class Run:
    def __init__(self, work, nickname, name, models=(), block=False):
        logs, self.results = [work / kind / "asap7" / nickname / "pnr" for kind in ["logs", "results"]]
        self.name, self.layout, sta = name, self.results / "6_final.odb", logs / "hl_sta.log"
        text, self.cells, self.slack = sta_log(sta)
        find(r"^HL done$", text, sta, message="timing run did not finish")
        self.unrouted = find(r"^HL unrouted (\d+)", text, sta, int)
        netlist = self.results / "1_2_yosys.v"
        self.reset = resets(text, sta, netlist_has_reset(netlist, name))
        if models:
            find(r"^HL early delays [1-9]\d*$", text, sta, message="no early delay of a block model")

        # Each step of the run after the one before, and every view after the layout
        chain = [netlist, self.results / "5_2_route.odb", self.layout, self.results / "6_final.spef", sta]
        for before, after in zip(chain, chain[1:]):
            read(after, stamp=True) >= read(before, stamp=True) or fail(f"{after} is older than {before}")
        counts = re.findall(r"Number of violations = (\d+)", read(logs / "5_2_route.log"))
        self.drc = int(counts[-1]) if counts else fail(f"no violation count in {logs / '5_2_route.log'}")
        times = {log: re.findall(r"^Elapsed time:.*$", read(log), re.M) for log in sorted(logs.glob("*.log"))}
        self.seconds = sum(find(ELAPSED, line, log, lambda h, m, s: int(h or 0) * 3600 + int(m) * 60 + float(s),
                                f"unparsed time line '{line}'") for log, lines in times.items() for line in lines)
        steps = FLOW_STEPS + [f"generate_abstract_{c}" for c in CORNERS if block]
        missing = [step for step in steps if not times.get(logs / f"{step}.log")]
        missing and fail(f"no run time of {' '.join(missing)} in {logs}")
        for model, c in [(m, c) for m in models for c in CORNERS]:
            find(rf"^read_liberty -corner {c} \S*/{re.escape(model)}_{c}\.lib$", text, sta)
        for lib, c in [(self.results / f"{name}_{c}.lib", c) for c in CORNERS if block]:
            find(rf"\Alibrary \({re.escape(name)}_{c}\) {{$", read(lib), lib)
        views = [f"clock_final_{c}.txt" for c in CORNERS]
        if block:
            views += [f"{name}.lef"] + [f"{name}_{c}{kind}" for c in CORNERS for kind in [".lib", "_early.txt"]]
        for path in [self.results / view for view in views]:
            read(path, stamp=True) >= read(self.layout, stamp=True) or fail(f"{path} is older than {self.layout}")
        self.clock = "; ".join(interface_clock(self.results, logs / "1_synth.log"))
        self.ok = self.drc == 0 and self.unrouted == 0 and min(min(s[:2]) for s in self.slack.values()) >= 0 \
            and (self.reset is None or min(min(r) for r in self.reset.values()) >= 0)

    def row(self, how, blocks=()):
        netlist, cells, macros, split = read(self.results / "6_final.v") if blocks else "", self.cells, 0, []
        for run in blocks:
            views = [f"{run.name}.lef"] + [f"{run.name}_{c}{kind}" for c in CORNERS for kind in [".lib", "_early.txt"]]
            for model in [run.results / view for view in views]:
                if read(model, stamp=True) > read(self.layout, stamp=True):
                    fail(f"{self.layout} is older than the block view {model}")
            count = len(re.findall(rf"^\s*{re.escape(run.name)}\s+(?:\\\S+|\S+)\s*\(", netlist, re.M))
            count or fail(f"no instance of {run.name} in {self.results / '6_final.v'}")
            macros, cells = macros + count, cells + count * (run.cells - 1)  # each instance as its block
            split.append(f"{f'{count} x ' if count > 1 else ''}`{run.name}` ({run.cells:,})")
        how = f"hierarchical: {', '.join(split)}, glue {self.cells - macros:,}" if blocks else how
        runs = [self, *blocks]
        worst = " | ".join(f"{min(r.slack[c][i] for r in runs):+,.1f} ps" for c in CORNERS for i in (0, 1))
        return (f"| `{self.name}` | {cells:,} | {sum(r.unrouted for r in runs)} | {sum(r.drc for r in runs)} | "
                f"{worst} | {sum(r.seconds for r in runs) / 60:.0f} min | {how} |")

def layout(work, parts):
    results = []
    for unit, _, names in [part.partition("=") for part in parts]:
        blocks, runs = names.split(",") if names else [], {}
        for name in blocks + [unit]:
            try:
                if name != unit:
                    run = runs[name] = Run(work, f"{unit}_{name}", name, block=True)
                    row = run.row(f"block of `{unit}`")
                else:
                    run = Run(work, unit, unit, models=blocks)
                    len(runs) == len(blocks) or fail("no figures without every block")
                    row = run.row("flat", [runs[b] for b in blocks])
                results.append((row, f"{name}: {run.clock}", run.ok))
            except Missing as e:
                results.append((f"| `{name}` | missing | | | | | | | | |", f"{name}: MISSING {e}", False))
    rows, notes, ok = zip(*results)
    print("\n".join(["| partition | instances | unrouted | DRC | WC setup | WC hold | BC setup | BC hold | run time "
                     "| layout |", "|---" * 10 + "|", *rows, *notes, f"layout: {'PASS' if all(ok) else 'FAIL'}"]))
    return 0 if all(ok) else 1

# SYNTHESIS
# A model has late delays only and the join corrects the early ones at BC alone, so WC hold would be optimistic.
def timing(label, text, where, slack, ok, held=CORNERS, extra=()):
    for c, (setup, hold, tns, hold_tns) in sorted(slack.items()):
        print(f"{label}: {c} setup {setup:.2f} ps (tns {tns:.2f})"
              + (f" hold {hold:.2f} ps (tns {hold_tns:.2f})" if c in held else ""))
    print("".join(f"{label}: {line}\n" for line in extra), end="")
    print(f"{label}: worst path {worst_path(text, where)}\n{label}: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1

def synth(work, design, variant):
    path, label = work / "logs" / "asap7" / design / variant / "hl_sta.log", f"{design} {variant}"
    text, cells, slack = sta_log(path)
    netlist = work / "results" / "asap7" / design / variant / "1_2_yosys.v"
    reset = resets(text, path, netlist_has_reset(netlist, design))
    print(f"{label}: cells {cells} area {find(r'^Design area ([0-9.]+)', text, path, float):.1f} um2")
    ok = slack["WC"][0] >= 0 and (reset is None or reset["WC"][0] >= 0)
    return timing(label, text, path, slack, ok, extra=reset_lines(reset))

def join(work, design, variant, units, left_out):
    label, total, units_ok = f"{design} {variant}", 0, True
    for unit in units:
        logs = [work / "logs" / "asap7" / unit / variant / f"hl_sta{kind}.log" for kind in ["", "_unbuffered"]]
        log = max([path for path in logs if path.is_file()] or logs[:1], key=lambda path: read(path, stamp=True))
        text, how = read(log), "unbuffered" if log == logs[1] else "buffered"
        results = work / "results" / "asap7" / unit / variant
        pins = set()
        for c, model in [(c, results / f"{unit}_{c}.lib") for c in CORNERS]:
            find(rf"^HL model {c} \S*/{re.escape(model.name)}$", text, log, message=f"no {c} model written")
            find(rf"\Alibrary \({re.escape(unit)}_{c}\) {{$", lib := read(model), model, message="no timing model")
            pins.add(bool(re.search(r'^\s*pin\s*\(\s*"?rst_n"?\s*\)', lib, re.M)))
        len(pins) == 1 or fail(f"rst_n is a pin of one model of {unit} only")
        read(early := results / f"{unit}_BC_early.txt").strip() or fail(f"no early arrival in {early}")
        cells, slack = find(r"^HL cells (\d+)$", text, log, int), slacks(text, log, finite=False)
        reset = resets(text, log, pins.pop())
        total += cells
        units_ok &= slack["WC"][0] >= 0 and (reset is None or reset["WC"][0] >= 0)
        reset_setup = f"{reset['WC'][0]:>8.1f} ps" if reset else "    none   "
        print(f"{label}: {unit:<14} cells {cells:>9} WC setup {slack['WC'][0]:>8.1f} ps "
              f"BC hold {slack['BC'][1]:>6.1f} ps reset WC setup {reset_setup} BC hold "
              + (f"{reset['BC'][1]:>6.1f} ps" if reset else "  none  ") + f" {how:<10}  {worst_path(text, log)}")
    print("".join(f"{label}: {unit:<14} not joined, a black box without paths\n" for unit in left_out), end="")
    text = read(log := work / "logs" / "asap7" / design / variant / "hl_sta.log")
    find(r"^HL done$", text, log, message="timing run did not finish")
    how, slack = find(r"^HL join (\S+)$", text, log, str), slacks(text, log)
    top = find(r"^HL top cells (\d+)$", text, log, int)
    classes = re.findall(r"^HL class (\S+) WC setup (\S+) BC hold (\S+)$", text, re.M)
    expected = ["unit_to_unit", "port_to_unit", "unit_to_port", "port_to_port", "reset_to_unit", "reset_to_port"]
    if [name for name, *_ in classes] != (expected if how == "models" else []) \
            or len(re.findall(r"^HL class ", text, re.M)) != len(classes):
        fail(f"unexpected path classes {classes} in {log}")
    reset = resets(text, log, True)
    for name, *figures in classes:
        if name.startswith("reset_"):
            figures = [find(r"^(-?[\d.]+)$", f, log, float, f"no timed path in class {name}") for f in figures]
            all(abs(f) < 1e20 for f in figures) or fail(f"no timed path in class {name} in {log}")
    print(f"{label}: units joined as {how}\n{label}: cells {total + top} ({total} in the units, {top} in the top)")
    if how == "models":
        print(f"{label}: {find(r'^HL early delays .*$', text, log).group(0)}")
    held = ["BC"] if how == "models" else CORNERS
    ok = slack["WC"][0] >= 0 and reset["WC"][0] >= 0 and units_ok and not left_out
    return timing(label, text, log, slack, ok, held,
                  reset_lines(reset, held)
                  + [f"{name:<13} WC setup {setup} BC hold {hold}" for name, setup, hold in classes]
                  + [f"pair {pair}" for pair in re.findall(r"^HL pair (.*)$", text, re.M)])

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, type=Path)
    parser.add_argument("stage", choices=["synth", "full", "join", "clock", "layout"])
    parser.add_argument("names", nargs="+")
    parser.add_argument("--left-out", nargs="*", default=[])
    a = parser.parse_args()
    if len(a.names) < (1 if a.stage == "layout" else 2) or a.stage in ["synth", "full", "clock"] and len(a.names) > 2:
        parser.error(f"wrong number of arguments for {a.stage}")
    stages = {"clock": lambda: clock(a.names[0], Path(a.names[1])), "layout": lambda: layout(a.work, a.names),
              "join": lambda: join(a.work, *a.names[:2], a.names[2:], a.left_out)}
    return stages.get(a.stage, lambda: synth(a.work, *a.names))()

if __name__ == "__main__":
    try:
        sys.exit(main())
    except Missing as e:
        print(f"report: FAIL {e}")
        sys.exit(1)
