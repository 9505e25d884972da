import argparse
import math
import re
import sys
from pathlib import Path


# A missing report or an unparsed line is an error, never a zero.
class Missing(Exception):
    pass


def fail(msg):
    raise Missing(msg)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text(errors="replace")


def find(pattern, text, where):
    m = re.search(pattern, text, re.M)
    if not m:
        fail(f"no match for '{pattern}' in {where}")
    return m


# STA LOG
def sta_figures(text, where):
    cells = int(find(r"^HL cells (\d+)", text, where).group(1))
    area = float(find(r"^Design area ([\d.]+)", text, where).group(1))
    slack = {}
    hold_tnss = {}
    for m in re.finditer(r"^HL slack (\S+) setup (\S+) hold (\S+) tns (\S+)"
                         r"(?: hold_tns (\S+))?$", text, re.M):
        try:
            values = tuple(float(v) for v in m.group(2, 3, 4))
            hold_tns = float(m.group(5)) if m.group(5) is not None else None
        except ValueError:
            fail(f"unparsed slack line '{m.group(0)}' in {where}")
        # STA gives an infinite slack when no path is constrained: no check ran.
        if not all(math.isfinite(v) and abs(v) < 1e20 for v in values):
            fail(f"no constrained path behind '{m.group(0)}' in {where}")
        slack[m.group(1)] = values
        if hold_tns is not None:
            hold_tnss[m.group(1)] = hold_tns
    lines = re.findall(r"^HL slack .*$", text, re.M)
    if len(lines) != len(slack):
        fail(f"unparsed or repeated slack lines {lines} in {where}")
    for line in re.findall(r"^HL .*$", text, re.M):
        if not re.match(r"HL (cells \d+|unrouted \d+|slack .*)$", line):
            fail(f"unparsed line '{line}' in {where}")
    if "WC" not in slack:
        fail(f"no WC slack in {where}")
    start = find(r"^Startpoint: (.*)$", text, where).group(1)
    end = find(r"^Endpoint: (.*)$", text, where).group(1)
    return cells, area, slack, start, end, hold_tnss


# FLOW LOGS
ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\. .*"
                     r"Peak memory: (\d+)KB")
FLOW_STEPS = ["2_1_floorplan", "3_3_place_gp", "4_1_cts", "5_1_grt", "5_2_route", "6_report"]
CORNERS = ["WC", "BC"]


def run_time(log_dir, steps):
    seconds = 0.0
    peak = 0
    seen = set()
    for log in sorted(log_dir.glob("*.log")):
        lines = [line for line in read(log).splitlines() if line.startswith("Elapsed time:")]
        for line in lines:
            m = ELAPSED.match(line)
            if not m:
                fail(f"unparsed time line '{line}' in {log}")
            hours, minutes, secs, kb = m.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak = max(peak, int(kb))
        if lines:
            seen.add(log.stem)
    missing = [step for step in steps if step not in seen]
    if missing:
        fail(f"no run time of {' '.join(missing)} in {log_dir}")
    return seconds, peak


# LAYOUT RUN
# A block is a leaf of a hierarchical unit. It must have its abstract (LEF
# and a timing model per corner) written from its final layout, and the
# timing of the unit must have read each model at its own corner.
class Run:
    def __init__(self, work, nickname, design, block=False, models=()):
        logs = work / "logs" / "asap7" / nickname / "pnr"
        self.name = design
        self.results = work / "results" / "asap7" / nickname / "pnr"
        sta_log = logs / "hl_sta.log"
        text = read(sta_log)
        self.cells, _, self.slack, _, _, _ = sta_figures(text, sta_log)
        if set(self.slack) != {"WC", "BC"}:
            fail(f"expected WC and BC slack in {sta_log}")
        route_log = logs / "5_2_route.log"
        counts = re.findall(r"Number of violations = (\d+)", read(route_log))
        if not counts:
            fail(f"no violation count in {route_log}")
        self.drc = int(counts[-1])
        self.unrouted = int(find(r"^HL unrouted (\d+)", text, sta_log).group(1))
        steps = FLOW_STEPS + ([f"generate_abstract_{c}" for c in CORNERS] if block else [])
        self.seconds, self.peak = run_time(logs, steps)
        if block:
            layout = self.results / "6_final.odb"
            if not layout.is_file():
                fail(f"missing layout {layout}")
            for view in [f"{design}.lef"] + [f"{design}_{c}.lib" for c in CORNERS]:
                path = self.results / view
                view_text = read(path)
                if path.stat().st_mtime < layout.stat().st_mtime:
                    fail(f"{path} is older than {layout}")
                if view.endswith(".lib"):
                    find(rf"\Alibrary \({re.escape(view[:-4])}\) {{$", view_text, path)
            for path in [sta_log] + [self.results / f"clock_final_{c}.txt" for c in CORNERS]:
                if path.is_file() and path.stat().st_mtime < layout.stat().st_mtime:
                    fail(f"{path} is older than {layout}")
        for model in models:
            for corner in CORNERS:
                find(rf"^read_liberty -corner {corner} \S*/{re.escape(model)}_{corner}\.lib$",
                     text, sta_log)
        self.clock = interface_clock(self.results, read(logs / "1_synth.log"), logs)

    def ok(self):
        return (self.drc == 0 and self.unrouted == 0
                and all(s >= 0 and h >= 0 for s, h, _ in self.slack.values()))

    def line(self, unit):
        wc, bc = self.slack["WC"], self.slack["BC"]
        return (f"{unit}: {self.name:<14} cells {self.cells:>7} "
                f"WC setup {wc[0]:8.2f} hold {wc[1]:7.2f} BC setup {bc[0]:8.2f} hold {bc[1]:7.2f} ps "
                f"drc {self.drc} unrouted {self.unrouted} "
                f"time {self.seconds / 60:.0f} min peak {self.peak / 1048576:.1f} GB\n"
                f"{unit}: {self.name:<14} {self.clock}")


# The interface clock of the SDC against the routed tree: the hold launch
# sits at the reference pin, which should be the earliest clock pin, and the
# setup launch at least at the latest. A part of the model that comes out
# optimistic on the routed tree is named on the line, and does not fail it.
def interface_clock(results, synth_log, logs):
    # runs before the offset have none
    m = find(r"^HL interface clock pin (\S+) spread (\S+) early (\S+)(?: offset (\S+))?$", synth_log,
             logs / "1_synth.log")
    try:
        pin, spread, early = m.group(1), float(m.group(2)), float(m.group(3))
        offset = float(m.group(4) or 0)
    except ValueError:
        fail(f"unparsed interface clock line '{m.group(0)}' in {logs / '1_synth.log'}")
    parts = []
    for corner in CORNERS:
        path = results / f"clock_final_{corner}.txt"
        arrivals = clock_arrivals(path)
        if pin not in arrivals:
            fail(f"reference pin {pin} missing from {path}")
        first = min(a[0] for a in arrivals.values())
        last = max(a[1] for a in arrivals.values())
        at, at_late = pin_arrival(arrivals[pin])
        hold, setup, capture = at + offset - first, at_late + spread - last, early - first
        optimistic = [name for name, late in [("hold launch", hold > 0.05),
                                               ("setup launch", setup < -0.05),
                                               ("output capture", capture > 0.05)] if late]
        parts.append(f"{corner} clock {first:.1f} to {last:.1f} ps, hold launch {hold:+.1f}, "
                     f"setup launch {setup:+.1f}, output capture {capture:+.1f}"
                     + (f" (optimistic: {', '.join(optimistic)})" if optimistic else ""))
    return "; ".join(parts)


# A unit is laid out against the models of its blocks as they were then.
def stale_unit(top, blocks):
    if not blocks:
        return
    layout = top.results / "6_final.odb"
    if not layout.is_file():
        fail(f"missing layout {layout}")
    for run in blocks:
        model = run.results / f"{run.name}_WC.lib"
        if model.stat().st_mtime > layout.stat().st_mtime:
            fail(f"{layout} is older than the block model {model}")


def macro_count(netlist, master):
    pattern = rf"^\s*{re.escape(master)}\s+(?:\\\S+|\S+)\s*\("
    n = len(re.findall(pattern, read(netlist), re.M))
    if n == 0:
        fail(f"no instance of {master} in {netlist}")
    return n


def ps(value):
    return f"{value:+,.1f} ps"


# One row per unit; a hierarchical unit adds its blocks to its own glue.
def layout(work, parts):
    rows = []
    ok = True
    for part in parts:
        unit, _, blocks = part.partition("=")
        blocks = blocks.split(",") if blocks else []
        # Every block and unit is read, so that one missing report does not
        # hide the others; the partition then has no row of figures.
        found = {}
        for name in blocks + [unit]:
            try:
                if name == unit:
                    found[name] = Run(work, unit, unit, models=blocks)
                else:
                    found[name] = Run(work, f"{unit}_{name}", name, block=True)
            except Missing as e:
                print(f"{unit}: {name:<14} MISSING {e}")
        for name in blocks + [unit]:
            if name in found:
                print(found[name].line(unit))
        if len(found) != len(blocks) + 1:
            rows.append(f"| `{unit}` | missing | | | | | | | |")
            ok = False
            continue
        top = found[unit]
        runs = [top]
        try:
            stale_unit(top, [found[block] for block in blocks])
        except Missing as e:
            print(f"{unit}: {unit:<14} MISSING {e}")
            rows.append(f"| `{unit}` | missing | | | | | | | |")
            ok = False
            continue
        cells = top.cells
        split = []
        macros = 0
        if blocks:
            netlist = top.results / "6_final.v"
            for block in blocks:
                run = found[block]
                n = macro_count(netlist, block)
                runs.append(run)
                macros += n
                cells += n * (run.cells - 1)
                split.append(f"{n} x `{block}` ({run.cells:,})" if n > 1
                             else f"`{block}` ({run.cells:,})")
            split.append(f"glue {top.cells - macros:,}")
        worst = {key: min(r.slack[key[0]][key[1]] for r in runs)
                 for key in [("WC", 0), ("WC", 1), ("BC", 0), ("BC", 1)]}
        drc = sum(r.drc for r in runs)
        minutes = sum(r.seconds for r in runs) / 60
        how = "hierarchical: " + ", ".join(split) if blocks else "flat"
        rows.append(f"| `{unit}` | {cells:,} | {ps(worst['WC', 0])} | {ps(worst['WC', 1])} | "
                    f"{ps(worst['BC', 0])} | {ps(worst['BC', 1])} | {drc} | {minutes:.0f} min | {how} |")
        ok = ok and all(r.ok() for r in runs)
    print("| partition | instances | WC setup | WC hold | BC setup | BC hold | DRC | run time | layout |")
    print("|---|---|---|---|---|---|---|---|---|")
    for row in rows:
        print(row)
    print(f"layout: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


# INTERFACE CLOCK
# One pin stands for the launch at both corners, so it is the pin closest to
# the earliest arrival at its worse corner. The spread then reaches the latest
# arrival from that pin at either corner. The clock pin of a block of a
# hierarchical unit is listed with the registers behind the block's own tree
# (syn/clock_arrival.tcl, marked "block" and followed by the earliest and
# latest arrival inside the block). Taken as the reference pin, it launches
# HL_CLOCK_OFFSET later than its own arrival, the earliest inside the block at
# either corner.
def clock_arrivals(path):
    pins = {}
    for line in read(path).splitlines():
        fields = line.split()
        try:
            name, early, late = fields[0], float(fields[1]), float(fields[2])
            if len(fields) == 3:
                inside = None
            elif len(fields) == 6 and fields[3] == "block":
                inside = (float(fields[4]), float(fields[5]))
            else:
                raise ValueError
        except (IndexError, ValueError):
            fail(f"unparsed line '{line}' in {path}")
        if not all(math.isfinite(x) for x in (early, late) + (inside or ())):
            fail(f"no arrival in '{line}' in {path}")
        pins[name] = (early, late, inside)
    if not pins:
        fail(f"no clock pin in {path}")
    return pins


def pin_arrival(arrival):
    early, late, inside = arrival
    return (early - inside[0], late - inside[1]) if inside else (early, late)


def clock(name, results):
    arrivals = {c: clock_arrivals(results / f"clock_cts_{c}.txt") for c in CORNERS}
    if ({p: a[2] is None for p, a in arrivals["WC"].items()}
            != {p: a[2] is None for p, a in arrivals["BC"].items()}):
        fail(f"the clock pins of {name} differ between the corners")
    earliest = {c: min(a[0] for a in arrivals[c].values()) for c in CORNERS}
    latest = {c: max(a[1] for a in arrivals[c].values()) for c in CORNERS}

    def offset_of(p):
        inside = [arrivals[c][p][2] for c in CORNERS]
        return math.floor(min(i[0] for i in inside)) if inside[0] else 0

    def launch(p, c):
        return pin_arrival(arrivals[c][p])[0] + offset_of(p) - earliest[c]

    # least optimistic first, then nearest
    pin = min(arrivals["WC"], key=lambda p: (max(max(launch(p, c), 0.0) for c in CORNERS),
                                             max(abs(launch(p, c)) for c in CORNERS), p))
    spread = max(latest[c] - pin_arrival(arrivals[c][pin])[1] for c in CORNERS)
    early = min(earliest.values())
    for c in CORNERS:
        print(f"{name}: {c} clock pins {len(arrivals[c])} earliest {earliest[c]:.1f} ps "
              f"latest {latest[c]:.1f} ps, {pin} launches at {launch(pin, c) + earliest[c]:.1f} ps "
              f"({launch(pin, c):+.1f} ps)")
    print(f"HL_CLOCK_PIN_{name} = {pin.replace('$', '$$')}")
    print(f"HL_CLOCK_SPREAD_{name} = {math.ceil(spread)}")
    print(f"HL_CLOCK_EARLY_{name} = {math.floor(early)}")
    print(f"HL_CLOCK_OFFSET_{name} = {offset_of(pin)}")
    return 0


# TOP AGAINST UNIT MODELS
# The models of a unit come from its buffered timing run (hl_sta.log), or,
# where that run did not fit in memory, from its unbuffered netlist
# (hl_sta_unbuffered.log), whichever wrote them last.
def unit_run(work, block, variant):
    logs = work / "logs" / "asap7" / block / variant
    buffered = logs / "hl_sta.log"
    unbuffered = logs / "hl_sta_unbuffered.log"
    if unbuffered.is_file() and (not buffered.is_file()
                                 or unbuffered.stat().st_mtime > buffered.stat().st_mtime):
        log, how = unbuffered, "unbuffered"
    else:
        log, how = buffered, "buffered"
    text = read(log)
    if not re.search(r"^HL model BC ", text, re.M):
        fail(f"no BC model written in {log}")
    cells = int(find(r"^HL cells (\d+)", text, log).group(1))
    slack = {}
    for m in re.finditer(r"^HL slack (\S+) setup (\S+) hold (\S+) tns", text, re.M):
        try:
            slack[m.group(1)] = (float(m.group(2)), float(m.group(3)))
        except ValueError:
            fail(f"unparsed slack line '{m.group(0)}' in {log}")
    if set(slack) != {"WC", "BC"}:
        fail(f"expected WC and BC slack in {log}")
    start = find(r"^Startpoint: (.*)$", text, log).group(1)
    end = find(r"^Endpoint: (.*)$", text, log).group(1)
    return cells, slack, start, end, how


def join(work, design, variant, blocks, left_out):
    total = 0
    for block in blocks:
        n, bslack, bstart, bend, how = unit_run(work, block, variant)
        total += n
        print(f"{design} {variant}: {block:<14} cells {n:>9} WC setup {bslack['WC'][0]:>8.1f} ps "
              f"BC hold {bslack['BC'][1]:>6.1f} ps {how:<10}  {bstart} -> {bend}")
    for block in left_out:
        print(f"{design} {variant}: {block:<14} not joined, a black box without paths")

    sta_log = work / "logs" / "asap7" / design / variant / "hl_sta.log"
    text = read(sta_log)
    if not re.search(r"^HL done$", text, re.M):
        fail(f"timing run did not finish in {sta_log}")
    join = find(r"^HL join (\S+)$", text, sta_log).group(1)
    top = int(find(r"^HL top cells (\d+)", text, sta_log).group(1))
    slack = {}
    for m in re.finditer(r"^HL slack (\S+) setup (\S+) hold (\S+) tns (\S+) hold_tns (\S+)$",
                         text, re.M):
        try:
            values = tuple(float(v) for v in m.group(2, 3, 4, 5))
        except ValueError:
            fail(f"unparsed slack line '{m.group(0)}' in {sta_log}")
        if not all(math.isfinite(v) and abs(v) < 1e20 for v in values):
            fail(f"no constrained path behind '{m.group(0)}' in {sta_log}")
        slack[m.group(1)] = values
    if set(slack) != {"WC", "BC"}:
        fail(f"expected WC and BC slack in {sta_log}")
    print(f"{design} {variant}: units joined as {join}")
    print(f"{design} {variant}: cells {total + top} ({total} in the units, {top} in the top)")
    # A model carries only late delays; the join corrects the early ones at
    # BC alone, so a WC hold figure against models would be optimistic.
    if join == "models":
        print(f"{design} {variant}: {find(r'^HL early delays .*$', text, sta_log).group(0)}")
    for corner, (setup, hold, tns, hold_tns) in sorted(slack.items()):
        line = f"{design} {variant}: {corner} setup {setup:.2f} ps (tns {tns:.2f})"
        if corner == "BC" or join != "models":
            line += f" hold {hold:.2f} ps (tns {hold_tns:.2f})"
        print(line)
    classes = re.findall(r"^HL class (\S+) WC setup (\S+) BC hold (\S+)$", text, re.M)
    if len(classes) != (4 if join == "models" else 0):
        fail(f"unexpected path classes {classes} in {sta_log}")
    for name, setup, hold in classes:
        print(f"{design} {variant}: {name:<12} WC setup {setup} BC hold {hold}")
    for line in re.findall(r"^HL pair (.*)$", text, re.M):
        print(f"{design} {variant}: pair {line}")
    start = find(r"^Startpoint: (.*)$", text, sta_log).group(1)
    end = find(r"^Endpoint: (.*)$", text, sta_log).group(1)
    print(f"{design} {variant}: worst path {start} -> {end}")

    # A join with a unit left out is a partial figure and never a pass.
    ok = slack["WC"][0] >= 0 and not left_out
    print(f"{design} {variant}: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--work", required=True)
    sub = ap.add_subparsers(dest="stage", required=True)
    for stage in ["synth", "full", "join"]:
        p = sub.add_parser(stage)
        p.add_argument("design")
        p.add_argument("variant")
        p.add_argument("blocks", nargs="*")
        if stage == "join":
            p.add_argument("--left-out", nargs="*", default=[])
    p = sub.add_parser("clock")
    p.add_argument("name")
    p.add_argument("results")
    p = sub.add_parser("layout")
    p.add_argument("parts", nargs="+", help="unit, or unit=block,block for a hierarchical unit")
    a = ap.parse_args()
    try:
        return run_stage(a)
    except Missing as e:
        print(f"report: {e}", file=sys.stderr)
        return 1


def run_stage(a):
    work = Path(a.work)

    if a.stage == "clock":
        return clock(a.name, Path(a.results))
    if a.stage == "layout":
        return layout(work, a.parts)
    if a.stage == "join":
        return join(work, a.design, a.variant, a.blocks, a.left_out)

    tail = Path("asap7") / a.design / a.variant
    sta_log = work / "logs" / tail / "hl_sta.log"
    text = read(sta_log)
    cells, area, slack, start, end, hold_tnss = sta_figures(text, sta_log)

    if a.stage == "full":
        # Each block was synthesized and timed alone; its own figures first.
        total = 0
        for block in a.blocks:
            block_log = work / "logs" / "asap7" / block / a.variant / "hl_sta.log"
            n, ar, bslack, bstart, bend, _ = sta_figures(read(block_log), block_log)
            total += n
            print(f"{a.design} {a.variant}: {block:<14} cells {n:>9} area {ar:>11.1f} um2 "
                  f"WC setup {bslack['WC'][0]:>8.1f} ps  {bstart} -> {bend}")
        print(f"{a.design} {a.variant}: {'sum of blocks':<14} cells {total:>9}")

    print(f"{a.design} {a.variant}: cells {cells} area {area:.1f} um2")
    for corner, (setup, hold, tns) in sorted(slack.items()):
        htns = f" (tns {hold_tnss[corner]:.2f})" if corner in hold_tnss else ""
        print(f"{a.design} {a.variant}: {corner} setup {setup:.2f} ps "
              f"(tns {tns:.2f}) hold {hold:.2f} ps{htns}")
    print(f"{a.design} {a.variant}: worst path {start} -> {end}")

    ok = slack["WC"][0] >= 0
    print(f"{a.design} {a.variant}: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
