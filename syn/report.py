import argparse
import math
import re
import sys
from pathlib import Path

CORNERS = ["WC", "BC"]
FLOW_STEPS = ["2_1_floorplan", "3_3_place_gp", "4_1_cts", "5_1_grt", "5_2_route", "6_report"]
ELAPSED = r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\. .*Peak memory: \d+KB"
SLACK = r"^HL slack (\S+) setup (\S+) hold (\S+) tns (\S+) hold_tns (\S+)$"


class Missing(Exception):
    pass

def fail(message):
    raise Missing(message)

def read(path, stamp=False):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.stat().st_mtime if stamp else path.read_text(errors="replace")

def find(pattern, text, where, kind=None, message=None):
    message = message or f"no match for '{pattern}'"
    match = re.search(pattern, text, re.M) or fail(f"{message} in {where}")
    try:
        return kind(*match.groups()) if kind else match
    except ValueError:
        fail(f"unparsed figure in '{match.group(0)}' in {where}")


# STA LOGS
# An infinite slack means that no path was constrained, so no check ran.
def slacks(text, where, finite=True):
    found = {}
    for line in re.findall(r"^HL slack .*$", text, re.M):
        corner, *values = find(SLACK, line, where, lambda corner, *values: (corner, *map(float, values)))
        if finite and not all(math.isfinite(v) and abs(v) < 1e20 for v in values):
            fail(f"no constrained path behind '{line}' in {where}")
        found[corner] = tuple(values)
    if len(re.findall(r"^HL slack ", text, re.M)) != len(found) or set(found) != set(CORNERS):
        fail(f"expected one WC and one BC slack line in {where}")
    return found

def sta_log(path):
    text = read(path)
    for line in re.findall(r"^HL .*$", text, re.M):
        re.match(r"HL (cells \d+|unrouted \d+|slack .*)$", line) or fail(f"unparsed line '{line}' in {path}")
    return text, find(r"^HL cells (\d+)", text, path, int), slacks(text, path)

def worst_path(text, where):
    return " -> ".join(find(rf"^{end}: (.*)$", text, where, str) for end in ["Startpoint", "Endpoint"])


# CLOCK ARRIVALS
# The clock pin of a block in a unit carries the earliest and latest arrival
# inside the block (syn/clock_arrival.tcl), and its own arrival is less those.
def clock_arrivals(results, stage):
    pins = {c: {} for c in CORNERS}
    for c, path in [(c, results / f"clock_{stage}_{c}.txt") for c in CORNERS]:
        for line in read(path).splitlines():
            fields = line.split()
            try:
                if len(fields) not in (3, 6) or fields[3:4] not in ([], ["block"]):
                    raise ValueError
                early, late, *inside = [float(f) for f in fields[1:3] + fields[4:]]
            except ValueError:
                fail(f"unparsed line '{line}' in {path}")
            if not all(math.isfinite(x) for x in [early, late] + inside):
                fail(f"no arrival in '{line}' in {path}")
            pins[c][fields[0]] = (early, late, inside)
        pins[c] or fail(f"no clock pin in {path}")
    first = {c: min(a[0] for a in pins[c].values()) for c in CORNERS}
    return pins, first, {c: max(a[1] for a in pins[c].values()) for c in CORNERS}

def own_arrival(arrival):
    early, late, inside = arrival
    return (early - inside[0], late - inside[1]) if inside else (early, late)

def clock(name, results):
    arrivals, earliest, latest = clock_arrivals(results, "cts")
    if len({frozenset((p, bool(a[2])) for p, a in arrivals[c].items()) for c in CORNERS}) != 1:
        fail(f"the clock pins of {name} differ between the corners")
    # A block pin launches at the earliest arrival inside the block at either corner.
    def offset(pin):
        return math.floor(min(arrivals[c][pin][2][0] for c in CORNERS)) if arrivals["WC"][pin][2] else 0

    def launch(pin, corner):
        return own_arrival(arrivals[corner][pin])[0] + offset(pin) - earliest[corner]

    # least late at its worse corner, then nearest, then first name
    pin = min(arrivals["WC"], key=lambda p: (max(max(launch(p, c), 0.0) for c in CORNERS),
                                             max(abs(launch(p, c)) for c in CORNERS), p))
    for c in CORNERS:
        print(f"{name}: {c} clock pins {len(arrivals[c])} earliest {earliest[c]:.1f} ps "
              f"latest {latest[c]:.1f} ps, {pin} launches at {launch(pin, c) + earliest[c]:.1f} ps "
              f"({launch(pin, c):+.1f} ps)")
    print(f"HL_CLOCK_PIN_{name} = {pin.replace('$', '$$')}")
    print(f"HL_CLOCK_SPREAD_{name} = {math.ceil(max(latest[c] - own_arrival(arrivals[c][pin])[1] for c in CORNERS))}")
    print(f"HL_CLOCK_EARLY_{name} = {math.floor(min(earliest.values()))}")
    if arrivals["WC"][pin][2]:
        print(f"HL_CLOCK_OFFSET_{name} = {offset(pin)}")
    return 0

# The hold launch and output capture of the SDC against the routed tree. A
# part that comes out late is named, and does not fail the report.
def interface_clock(results, synth_log):
    pin, _, early, offset = find(r"^HL interface clock pin (\S+) spread (\S+) early (\S+)(?: offset (\S+))?$",
                                 read(synth_log), synth_log, lambda pin, *f: (pin, *[float(x or 0) for x in f]))
    arrivals, first, last = clock_arrivals(results, "final")
    parts = []
    for c in CORNERS:
        if pin not in arrivals[c]:
            fail(f"reference pin {pin} missing from {results / f'clock_final_{c}.txt'}")
        hold, capture = own_arrival(arrivals[c][pin])[0] + offset - first[c], early - first[c]
        late = [n for n, v in [("hold launch", hold), ("output capture", capture)] if v > 0.05]
        parts.append(f"{c} clock {first[c]:.1f} to {last[c]:.1f} ps, hold launch {hold:+.1f}, output "
                     f"capture {capture:+.1f}" + (f" (optimistic: {', '.join(late)})" if late else ""))
    return "; ".join(parts)


# LAYOUT
# A block must have its abstract (LEF and a model per corner) written after
# its final layout, and its unit must read each model at its own corner.
class Run:
    def __init__(self, work, nickname, name, models=(), block=False):
        logs, self.results = [work / kind / "asap7" / nickname / "pnr" for kind in ["logs", "results"]]
        self.name, self.layout, sta = name, self.results / "6_final.odb", logs / "hl_sta.log"
        text, self.cells, self.slack = sta_log(sta)
        self.unrouted = find(r"^HL unrouted (\d+)", text, sta, int)
        counts = re.findall(r"Number of violations = (\d+)", read(logs / "5_2_route.log"))
        self.drc = int(counts[-1]) if counts else fail(f"no violation count in {logs / '5_2_route.log'}")
        times = {log: re.findall(r"^Elapsed time:.*$", read(log), re.M) for log in sorted(logs.glob("*.log"))}
        self.seconds = sum(int(h or 0) * 3600 + int(m) * 60 + float(s) for log, lines in times.items() for h, m, s in
                           [find(ELAPSED, t, log, lambda *g: g, f"unparsed time line '{t}'") for t in lines])
        steps = FLOW_STEPS + [f"generate_abstract_{c}" for c in CORNERS if block]
        missing = [s for s in steps if not times.get(logs / f"{s}.log")]
        if missing:
            fail(f"no run time of {' '.join(missing)} in {logs}")
        for model, c in [(m, c) for m in models for c in CORNERS]:
            find(rf"^read_liberty -corner {c} \S*/{re.escape(model)}_{c}\.lib$", text, sta)
        for c in CORNERS if block else []:
            lib = self.results / f"{name}_{c}.lib"
            find(rf"\Alibrary \({re.escape(name)}_{c}\) {{$", read(lib), lib)
        views = [f"{name}.lef", f"{name}_WC.lib", f"{name}_BC.lib", "clock_final_WC.txt", "clock_final_BC.txt"]
        for path in [self.results / view for view in views] + [sta] if block else []:
            if read(path, stamp=True) < read(self.layout, stamp=True):
                fail(f"{path} is older than {self.layout}")
        self.clock = interface_clock(self.results, logs / "1_synth.log")
        self.ok = self.drc == 0 and self.unrouted == 0 and min(min(s[:2]) for s in self.slack.values()) >= 0

    def row(self, runs, cells, how):
        worst = " | ".join(f"{min(r.slack[c][i] for r in runs):+,.1f} ps" for c in CORNERS for i in (0, 1))
        return (f"| `{self.name}` | {cells:,} | {sum(r.unrouted for r in runs)} | {sum(r.drc for r in runs)} | "
                f"{worst} | {sum(r.seconds for r in runs) / 60:.0f} min | {how} |")

# A unit counts each block instance with the instances of its block.
def unit_row(top, blocks):
    netlist, cells, macros, split = read(top.results / "6_final.v"), top.cells, 0, []
    for run in blocks:
        model = run.results / f"{run.name}_WC.lib"
        if read(model, stamp=True) > read(top.layout, stamp=True):
            fail(f"{top.layout} is older than the block model {model}")
        count = len(re.findall(rf"^\s*{re.escape(run.name)}\s+(?:\\\S+|\S+)\s*\(", netlist, re.M))
        count or fail(f"no instance of {run.name} in {top.results / '6_final.v'}")
        macros, cells = macros + count, cells + count * (run.cells - 1)
        split.append(f"{f'{count} x ' if count > 1 else ''}`{run.name}` ({run.cells:,})")
    return top.row([top] + blocks, cells, f"hierarchical: {', '.join(split)}, glue {top.cells - macros:,}")

def layout(work, parts):
    rows, notes, ok = [], [], True
    for unit, _, names in [part.partition("=") for part in parts]:
        blocks, runs = names.split(",") if names else [], {}
        for name in blocks + [unit]:
            try:
                if name != unit:
                    run = runs[name] = Run(work, f"{unit}_{name}", name, block=True)
                    rows.append(run.row([run], run.cells, f"block of `{unit}`"))
                else:
                    run = Run(work, unit, unit, models=blocks)
                    len(runs) == len(blocks) or fail("no figures without every block")
                    rows.append(unit_row(run, [runs[b] for b in blocks]) if blocks
                                else run.row([run], run.cells, "flat"))
                notes.append(f"{name}: {run.clock}")
                ok = ok and run.ok
            except Missing as e:
                rows.append(f"| `{name}` | missing | | | | | | | | |")
                notes.append(f"{name}: MISSING {e}")
                ok = False
    print("| partition | instances | unrouted | DRC | WC setup | WC hold | BC setup | BC hold | run time | "
          "layout |\n" + "|---" * 10 + "|")
    print("\n".join(rows + notes + [f"layout: {'PASS' if ok else 'FAIL'}"]))
    return 0 if ok else 1


# SYNTHESIS
# A model carries late delays only, and the join corrects the early ones at
# BC alone, so a WC hold figure against models would be optimistic.
def timing(label, text, where, slack, held=CORNERS, extra=()):
    for c, (setup, hold, tns, hold_tns) in sorted(slack.items()):
        print(f"{label}: {c} setup {setup:.2f} ps (tns {tns:.2f})"
              + (f" hold {hold:.2f} ps (tns {hold_tns:.2f})" if c in held else ""))
    for line in extra:
        print(f"{label}: {line}")
    print(f"{label}: worst path {worst_path(text, where)}")

def verdict(label, ok):
    print(f"{label}: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1

def synth(work, design, variant):
    path, label = work / "logs" / "asap7" / design / variant / "hl_sta.log", f"{design} {variant}"
    text, cells, slack = sta_log(path)
    print(f"{label}: cells {cells} area {find(r'^Design area ([0-9.]+)', text, path, float):.1f} um2")
    timing(label, text, path, slack)
    return verdict(label, slack["WC"][0] >= 0)

# The models of a unit come from its buffered timing run or, where that did
# not fit in memory, from its unbuffered netlist, whichever wrote them last.
def join(work, design, variant, units, left_out):
    label, total = f"{design} {variant}", 0
    for unit in units:
        logs = work / "logs" / "asap7" / unit / variant
        log, how, unbuffered = logs / "hl_sta.log", "buffered", logs / "hl_sta_unbuffered.log"
        if unbuffered.is_file() and (not log.is_file() or unbuffered.stat().st_mtime > log.stat().st_mtime):
            log, how = unbuffered, "unbuffered"
        text = read(log)
        find(r"^HL model BC ", text, log, message="no BC model written")
        cells, slack = find(r"^HL cells (\d+)", text, log, int), slacks(text, log, finite=False)
        total += cells
        print(f"{label}: {unit:<14} cells {cells:>9} WC setup {slack['WC'][0]:>8.1f} ps "
              f"BC hold {slack['BC'][1]:>6.1f} ps {how:<10}  {worst_path(text, log)}")
    for unit in left_out:
        print(f"{label}: {unit:<14} not joined, a black box without paths")

    log = work / "logs" / "asap7" / design / variant / "hl_sta.log"
    text = read(log)
    find(r"^HL done$", text, log, message="timing run did not finish")
    how, slack = find(r"^HL join (\S+)$", text, log, str), slacks(text, log)
    top = find(r"^HL top cells (\d+)", text, log, int)
    classes = re.findall(r"^HL class (\S+) WC setup (\S+) BC hold (\S+)$", text, re.M)
    if len(classes) != (4 if how == "models" else 0) or len(re.findall(r"^HL class ", text, re.M)) != len(classes):
        fail(f"unexpected path classes {classes} in {log}")
    print(f"{label}: units joined as {how}")
    print(f"{label}: cells {total + top} ({total} in the units, {top} in the top)")
    if how == "models":
        print(f"{label}: {find(r'^HL early delays .*$', text, log).group(0)}")
    timing(label, text, log, slack, ["BC"] if how == "models" else CORNERS,
           [f"{name:<12} WC setup {setup} BC hold {hold}" for name, setup, hold in classes]
           + [f"pair {pair}" for pair in re.findall(r"^HL pair (.*)$", text, re.M)])
    # a join with a unit left out is a partial figure, never a pass
    return verdict(label, slack["WC"][0] >= 0 and not left_out)

def main():
    parser = argparse.ArgumentParser(usage="%(prog)s --work DIR {synth,full} DESIGN VARIANT | join DESIGN "
                                     "VARIANT UNIT... [--left-out UNIT...] | clock NAME RESULTS | "
                                     "layout UNIT[=BLOCK,BLOCK]...")
    parser.add_argument("--work", required=True, type=Path)
    parser.add_argument("stage", choices=["synth", "full", "join", "clock", "layout"])
    parser.add_argument("names", nargs="+")
    parser.add_argument("--left-out", nargs="*", default=[])
    a = parser.parse_args()
    if len(a.names) < (1 if a.stage == "layout" else 2) or a.stage in ["synth", "full", "clock"] and len(a.names) > 2:
        parser.error(f"wrong number of arguments for {a.stage}")
    try:
        if a.stage == "clock":
            return clock(a.names[0], Path(a.names[1]))
        if a.stage == "layout":
            return layout(a.work, a.names)
        if a.stage == "join":
            return join(a.work, a.names[0], a.names[1], a.names[2:], a.left_out)
        return synth(a.work, *a.names)
    except Missing as e:
        print(f"report: {e}", file=sys.stderr)
        return 1


if __name__ == "__main__":
    sys.exit(main())
