import argparse
import math
import re
import sys
from pathlib import Path

CORNERS = ["WC", "BC"]
FLOW_STEPS = ["2_1_floorplan", "3_3_place_gp", "4_1_cts", "5_1_grt", "5_2_route", "6_report"]
ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\. .*Peak memory: (\d+)KB")
SLACK = re.compile(r"^HL slack (\S+) setup (\S+) hold (\S+) tns (\S+) hold_tns (\S+)$", re.M)
INTERFACE = r"^HL interface clock pin (\S+) spread (\S+) early (\S+)(?: offset (\S+))?$"


class Missing(Exception):
    pass


def fail(message):
    raise Missing(message)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text(errors="replace")


def stamp(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.stat().st_mtime


def find(pattern, text, where, message=None, kind=None):
    match = re.search(pattern, text, re.M)
    if not match:
        fail(f"{message} in {where}" if message else f"no match for '{pattern}' in {where}")
    try:
        return kind(match.group(1)) if kind else match
    except ValueError:
        fail(f"unparsed figure in '{match.group(0)}' in {where}")


# STA LOGS
# An infinite slack means that no path was constrained, so no check ran.
def slacks(text, where, finite=True):
    found = {}
    for match in SLACK.finditer(text):
        try:
            values = tuple(float(v) for v in match.groups()[1:])
        except ValueError:
            fail(f"unparsed slack line '{match.group(0)}' in {where}")
        if finite and not all(math.isfinite(v) and abs(v) < 1e20 for v in values):
            fail(f"no constrained path behind '{match.group(0)}' in {where}")
        found[match.group(1)] = values
    if len(re.findall(r"^HL slack ", text, re.M)) != len(found) or set(found) != set(CORNERS):
        fail(f"expected one WC and one BC slack line in {where}")
    return found


def sta_log(path):
    text = read(path)
    for line in re.findall(r"^HL .*$", text, re.M):
        if not re.match(r"HL (cells \d+|unrouted \d+|slack .*)$", line):
            fail(f"unparsed line '{line}' in {path}")
    return text, find(r"^HL cells (\d+)", text, path, kind=int), slacks(text, path)


def worst_path(text, where):
    return " -> ".join(find(rf"^{end}: (.*)$", text, where).group(1) for end in ["Startpoint", "Endpoint"])


# CLOCK ARRIVALS
# The clock pin of a block in a unit carries the earliest and latest arrival
# inside the block (syn/clock_arrival.tcl), and its own arrival is less those.
def clock_arrivals(path):
    pins = {}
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
        pins[fields[0]] = (early, late, inside)
    return pins or fail(f"no clock pin in {path}")


def own_arrival(arrival):
    early, late, inside = arrival
    return (early - inside[0], late - inside[1]) if inside else (early, late)


def clock(name, results):
    arrivals = {c: clock_arrivals(results / f"clock_cts_{c}.txt") for c in CORNERS}
    if len({frozenset((p, bool(a[2])) for p, a in arrivals[c].items()) for c in CORNERS}) != 1:
        fail(f"the clock pins of {name} differ between the corners")
    earliest = {c: min(a[0] for a in arrivals[c].values()) for c in CORNERS}
    latest = {c: max(a[1] for a in arrivals[c].values()) for c in CORNERS}

    # A block pin launches at the earliest arrival inside the block at either corner.
    def offset(pin):
        return math.floor(min(arrivals[c][pin][2][0] for c in CORNERS)) if arrivals["WC"][pin][2] else 0

    def launch(pin, corner):
        return own_arrival(arrivals[corner][pin])[0] + offset(pin) - earliest[corner]

    # least late at its worse corner, then nearest, then first name
    pin = min(arrivals["WC"], key=lambda p: (max(max(launch(p, c), 0.0) for c in CORNERS),
                                             max(abs(launch(p, c)) for c in CORNERS), p))
    spread = max(latest[c] - own_arrival(arrivals[c][pin])[1] for c in CORNERS)
    for c in CORNERS:
        print(f"{name}: {c} clock pins {len(arrivals[c])} earliest {earliest[c]:.1f} ps "
              f"latest {latest[c]:.1f} ps, {pin} launches at {launch(pin, c) + earliest[c]:.1f} ps "
              f"({launch(pin, c):+.1f} ps)")
    print(f"HL_CLOCK_PIN_{name} = {pin.replace('$', '$$')}")
    print(f"HL_CLOCK_SPREAD_{name} = {math.ceil(spread)}")
    print(f"HL_CLOCK_EARLY_{name} = {math.floor(min(earliest.values()))}")
    if arrivals["WC"][pin][2]:
        print(f"HL_CLOCK_OFFSET_{name} = {offset(pin)}")
    return 0


# The hold launch and output capture of the SDC against the routed tree. A
# part that comes out late is named, and does not fail the report.
def interface_clock(results, synth_log):
    match = find(INTERFACE, read(synth_log), synth_log)
    try:
        pin, early, offset = match.group(1), float(match.group(3)), float(match.group(4) or 0)
        float(match.group(2))
    except ValueError:
        fail(f"unparsed interface clock line '{match.group(0)}' in {synth_log}")
    parts = []
    for c in CORNERS:
        path = results / f"clock_final_{c}.txt"
        arrivals = clock_arrivals(path)
        if pin not in arrivals:
            fail(f"reference pin {pin} missing from {path}")
        first, last = min(a[0] for a in arrivals.values()), max(a[1] for a in arrivals.values())
        hold, capture = own_arrival(arrivals[pin])[0] + offset - first, early - first
        late = [n for n, v in [("hold launch", hold), ("output capture", capture)] if v > 0.05]
        parts.append(f"{c} clock {first:.1f} to {last:.1f} ps, hold launch {hold:+.1f}, "
                     f"output capture {capture:+.1f}" + (f" (optimistic: {', '.join(late)})" if late else ""))
    return "; ".join(parts)


# LAYOUT
# A block must have its abstract (LEF and a model per corner) written after
# its final layout, and its unit must read each model at its own corner.
class Run:
    def __init__(self, work, nickname, name, models=(), block=False):
        logs, self.results = [work / kind / "asap7" / nickname / "pnr" for kind in ["logs", "results"]]
        self.name, self.layout, sta = name, self.results / "6_final.odb", logs / "hl_sta.log"
        text, self.cells, self.slack = sta_log(sta)
        self.unrouted = find(r"^HL unrouted (\d+)", text, sta, kind=int)
        counts = re.findall(r"Number of violations = (\d+)", read(logs / "5_2_route.log"))
        self.drc = int(counts[-1]) if counts else fail(f"no violation count in {logs / '5_2_route.log'}")

        self.seconds, steps = 0.0, set()
        for log in sorted(logs.glob("*.log")):
            for line in re.findall(r"^Elapsed time:.*$", read(log), re.M):
                match = ELAPSED.match(line) or fail(f"unparsed time line '{line}' in {log}")
                hours, minutes, seconds, _ = match.groups()
                self.seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
                steps.add(log.stem)
        abstract = [f"generate_abstract_{c}" for c in CORNERS if block]
        missing = [step for step in FLOW_STEPS + abstract if step not in steps]
        if missing:
            fail(f"no run time of {' '.join(missing)} in {logs}")

        for model in models:
            for c in CORNERS:
                find(rf"^read_liberty -corner {c} \S*/{re.escape(model)}_{c}\.lib$", text, sta)
        if block:
            views = [self.results / f"{name}.lef", sta]
            for c in CORNERS:
                lib = self.results / f"{name}_{c}.lib"
                find(rf"\Alibrary \({re.escape(name)}_{c}\) {{$", read(lib), lib)
                views += [lib, self.results / f"clock_final_{c}.txt"]
            for path in views:
                if stamp(path) < stamp(self.layout):
                    fail(f"{path} is older than {self.layout}")
        self.clock = interface_clock(self.results, logs / "1_synth.log")
        self.ok = self.drc == 0 and self.unrouted == 0 and min(min(s[:2]) for s in self.slack.values()) >= 0


def row(name, runs, cells, how):
    worst = " | ".join(f"{min(r.slack[c][i] for r in runs):+,.1f} ps" for c in CORNERS for i in (0, 1))
    return (f"| `{name}` | {cells:,} | {sum(r.unrouted for r in runs)} | {sum(r.drc for r in runs)} | "
            f"{worst} | {sum(r.seconds for r in runs) / 60:.0f} min | {how} |")


# A unit counts each block instance with the instances of its block.
def unit_row(top, blocks):
    netlist, cells, macros, split = read(top.results / "6_final.v"), top.cells, 0, []
    for run in blocks:
        model = run.results / f"{run.name}_WC.lib"
        if stamp(model) > stamp(top.layout):
            fail(f"{top.layout} is older than the block model {model}")
        count = len(re.findall(rf"^\s*{re.escape(run.name)}\s+(?:\\\S+|\S+)\s*\(", netlist, re.M))
        if count == 0:
            fail(f"no instance of {run.name} in {top.results / '6_final.v'}")
        macros, cells = macros + count, cells + count * (run.cells - 1)
        split.append(f"{f'{count} x ' if count > 1 else ''}`{run.name}` ({run.cells:,})")
    split.append(f"glue {top.cells - macros:,}")
    return row(top.name, [top] + blocks, cells, f"hierarchical: {', '.join(split)}")


def layout(work, parts):
    rows, notes, ok = [], [], True
    for unit, _, names in [part.partition("=") for part in parts]:
        blocks, runs = names.split(",") if names else [], {}
        for name in blocks + [unit]:
            try:
                if name != unit:
                    runs[name] = Run(work, f"{unit}_{name}", name, block=True)
                    rows.append(row(name, [runs[name]], runs[name].cells, f"block of `{unit}`"))
                else:
                    runs[unit] = Run(work, unit, unit, models=blocks)
                    if len(runs) != len(blocks) + 1:
                        fail("no figures without every block")
                    rows.append(unit_row(runs[unit], [runs[b] for b in blocks]) if blocks
                                else row(unit, [runs[unit]], runs[unit].cells, "flat"))
                notes.append(f"{name}: {runs[name].clock}")
                ok = ok and runs[name].ok
            except Missing as e:
                runs.pop(name, None)
                rows.append(f"| `{name}` | missing | | | | | | | | |")
                notes.append(f"{name}: MISSING {e}")
                ok = False
    print("| partition | instances | unrouted | DRC | WC setup | WC hold | BC setup | BC hold | run time | "
          "layout |\n" + "|---" * 10 + "|")
    print("\n".join(rows + notes + [f"layout: {'PASS' if ok else 'FAIL'}"]))
    return 0 if ok else 1


# SYNTHESIS
def verdict(label, ok):
    print(f"{label}: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


def synth(work, design, variant):
    path, label = work / "logs" / "asap7" / design / variant / "hl_sta.log", f"{design} {variant}"
    text, cells, slack = sta_log(path)
    area = find(r"^Design area ([\d.]+)", text, path, kind=float)
    print(f"{label}: cells {cells} area {area:.1f} um2")
    for c, (setup, hold, tns, hold_tns) in sorted(slack.items()):
        print(f"{label}: {c} setup {setup:.2f} ps (tns {tns:.2f}) hold {hold:.2f} ps (tns {hold_tns:.2f})")
    print(f"{label}: worst path {worst_path(text, path)}")
    return verdict(label, slack["WC"][0] >= 0)


# The models of a unit come from its buffered timing run or, where that did
# not fit in memory, from its unbuffered netlist, whichever wrote them last.
def join(work, design, variant, units, left_out):
    label, total = f"{design} {variant}", 0
    for unit in units:
        logs = work / "logs" / "asap7" / unit / variant
        log, how, unbuffered = logs / "hl_sta.log", "buffered", logs / "hl_sta_unbuffered.log"
        if unbuffered.is_file() and (not log.is_file() or stamp(unbuffered) > stamp(log)):
            log, how = unbuffered, "unbuffered"
        text = read(log)
        find(r"^HL model BC ", text, log, "no BC model written")
        cells, slack = find(r"^HL cells (\d+)", text, log, kind=int), slacks(text, log, finite=False)
        total += cells
        print(f"{label}: {unit:<14} cells {cells:>9} WC setup {slack['WC'][0]:>8.1f} ps "
              f"BC hold {slack['BC'][1]:>6.1f} ps {how:<10}  {worst_path(text, log)}")
    for unit in left_out:
        print(f"{label}: {unit:<14} not joined, a black box without paths")

    log = work / "logs" / "asap7" / design / variant / "hl_sta.log"
    text = read(log)
    find(r"^HL done$", text, log, "timing run did not finish")
    how, slack = find(r"^HL join (\S+)$", text, log, kind=str), slacks(text, log)
    top = find(r"^HL top cells (\d+)", text, log, kind=int)
    print(f"{label}: units joined as {how}")
    print(f"{label}: cells {total + top} ({total} in the units, {top} in the top)")
    # A model carries late delays only, and the join corrects the early ones
    # at BC alone, so a WC hold figure against models would be optimistic.
    if how == "models":
        print(f"{label}: {find(r'^HL early delays .*$', text, log).group(0)}")
    for c, (setup, hold, tns, hold_tns) in sorted(slack.items()):
        held = f" hold {hold:.2f} ps (tns {hold_tns:.2f})" if c == "BC" or how != "models" else ""
        print(f"{label}: {c} setup {setup:.2f} ps (tns {tns:.2f}){held}")
    classes = re.findall(r"^HL class (\S+) WC setup (\S+) BC hold (\S+)$", text, re.M)
    if len(classes) != (4 if how == "models" else 0):
        fail(f"unexpected path classes {classes} in {log}")
    for name, setup, hold in classes:
        print(f"{label}: {name:<12} WC setup {setup} BC hold {hold}")
    for pair in re.findall(r"^HL pair (.*)$", text, re.M):
        print(f"{label}: pair {pair}")
    print(f"{label}: worst path {worst_path(text, log)}")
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
    fixed = a.stage in ["synth", "full", "clock"]
    if len(a.names) < (1 if a.stage == "layout" else 2) or fixed and len(a.names) > 2:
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
