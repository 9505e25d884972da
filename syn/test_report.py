import os
import re
import subprocess
import sys
import tempfile
import time
import unittest
from pathlib import Path

SCRIPT = Path(__file__).resolve().parent / "report.py"
TIME = "Elapsed time: 1:00.00[h:]min:sec. CPU time: user 59.00 sys 1.00 (100%). Peak memory: 1048576KB.\n"
STEPS = ["2_1_floorplan", "3_3_place_gp", "4_1_cts", "5_1_grt", "5_2_route", "6_report"]


def sta_log(cells=1000, wc=(12.5, 3.2), bc=(100.0, 1.5), unrouted=0, models=()):
    reads = "".join(f"read_liberty -corner {c} /w/results/asap7/u_{m}/pnr/{m}_{c}.lib\n"
                    for m in models for c in ["WC", "BC"])
    return (f"{reads}HL unrouted {unrouted}\nHL cells {cells}\nDesign area 123.4 u^2 40% utilization.\n"
            f"HL slack WC setup {wc[0]} hold {wc[1]} tns 0.0 hold_tns 0.0\n"
            f"HL slack BC setup {bc[0]} hold {bc[1]} tns 0.0 hold_tns 0.0\n"
            "Startpoint: a_reg/CLK\nEndpoint: b_reg/D\n")


def run_files(nick, name, block=False, models=(), **sta):
    """Files of one clean layout run, {path under the work folder: text}."""
    logs, res = f"logs/asap7/{nick}/pnr/", f"results/asap7/{nick}/pnr/"
    steps = STEPS + (["generate_abstract_WC", "generate_abstract_BC"] if block else [])
    files = {logs + s + ".log": TIME for s in steps}
    files[logs + "5_2_route.log"] = ("[INFO DRT-0199]   Number of violations = 7.\n"
                                     "[INFO DRT-0199]   Number of violations = 0.\n" + TIME)
    files[logs + "hl_sta.log"] = sta_log(models=models, **sta)
    files[logs + "1_synth.log"] = "HL interface clock pin r0/CLK spread 5 early 60\n"
    files[res + "clock_final_WC.txt"] = "r0/CLK 100.0 101.0\nr1/CLK 100.02 105.0\n"
    files[res + "clock_final_BC.txt"] = "r0/CLK 60.0 61.0\nr1/CLK 60.5 63.0\n"
    if block:
        files[res + "6_final.odb"] = ""
        files[res + f"{name}.lef"] = "VERSION 5.8 ;\n"
        for c in ["WC", "BC"]:
            files[res + f"{name}_{c}.lib"] = f"library ({name}_{c}) {{\n}}\n"
    return files


def hier_files(unit="u", blocks={"a": (300, 2), "b": (200, 1)}):
    """A hierarchical unit: block name -> (cells, instances in the unit)."""
    files = run_files(unit, unit, models=list(blocks))
    for b, (cells, _) in blocks.items():
        files.update(run_files(f"{unit}_{b}", b, block=True, cells=cells))
    files[f"results/asap7/{unit}/pnr/6_final.odb"] = ""
    files[f"results/asap7/{unit}/pnr/6_final.v"] = "module u (clk);\n" + "".join(
        f"  {b} \\u_{b}[{i}] (.clk(clk));\n" for b, (_, n) in blocks.items() for i in range(n))
    return files


class Report(unittest.TestCase):
    def setUp(self):
        tmp = tempfile.TemporaryDirectory(prefix="hl_report_")
        self.addCleanup(tmp.cleanup)
        self.work = Path(tmp.name)

    def write(self, files):
        old = time.time() - 100
        for rel, text in files.items():   # None: the file is left out
            if text is None:
                continue
            path = self.work / rel
            path.parent.mkdir(parents=True, exist_ok=True)
            path.write_text(text)
            # a block layout before its views, a unit layout after them
            if rel.endswith("6_final.odb"):
                stamp = old if "_" in rel.split("/")[2] else time.time() + 100
                os.utime(path, (stamp, stamp))

    def report(self, *args):
        p = subprocess.run([sys.executable, str(SCRIPT), "--work", str(self.work), *args],
                           capture_output=True, text=True)
        self.assertNotIn("Traceback", p.stderr)
        return p

    def passes(self, *args):
        p = self.report(*args)
        self.assertEqual(p.returncode, 0, p.stdout + p.stderr)
        return p.stdout

    def fails(self, args, message):
        p = self.report(*args)
        self.assertEqual(p.returncode, 1, p.stdout + p.stderr)
        self.assertNotIn("PASS", p.stdout)
        self.assertRegex(p.stdout + p.stderr, message)
        return p.stdout

    def layout_case(self, files, parts, message):
        """files with one fault, in a fresh work folder: exit 1 with message."""
        with tempfile.TemporaryDirectory(prefix="hl_report_") as tmp:
            self.work = Path(tmp)
            self.write(files)
            self.fails(["layout", *parts], message)

    # LAYOUT: FIGURES
    def test_flat_clean(self):
        self.write(run_files("hl_ctl", "hl_ctl"))
        out = self.passes("layout", "hl_ctl")
        self.assertIn("| `hl_ctl` | 1,000 | +12.5 ps | +3.2 ps | +100.0 ps | +1.5 ps | 0 | 6 min "
                      "| flat |", out)
        self.assertRegex(out, r"hl_ctl: hl_ctl +cells +1000 .* drc 0 unrouted 0 time 6 min peak 1.0 GB")
        self.assertTrue(out.endswith("layout: PASS\n"))

    def test_hierarchical_clean(self):
        files = hier_files()
        files["logs/asap7/u_b/pnr/hl_sta.log"] = sta_log(cells=200, bc=(90.0, 0.7))
        self.write(files)
        out = self.passes("layout", "u=a,b")
        self.assertEqual(re.findall(r"^u: (\S+) +cells", out, re.M), ["a", "b", "u"])
        # 1000 in the unit with its 3 macros, each macro replaced by its block
        cells = 1000 + 2 * (300 - 1) + (200 - 1)
        self.assertIn(f"| `u` | {cells:,} | +12.5 ps | +3.2 ps | +90.0 ps | +0.7 ps | 0 | 22 min | "
                      "hierarchical: 2 x `a` (300), `b` (200), glue 997 |", out)

    def test_bad_figures_fail(self):
        route = "logs/asap7/u/pnr/5_2_route.log"
        for sta, other in [({"wc": (-0.04, 3.2)}, {}), ({"bc": (100.0, -0.5)}, {}),
                           ({"unrouted": 2}, {}),
                           ({}, {route: "Number of violations = 0\nNumber of violations = 3\n" + TIME})]:
            with self.subTest(sta=sta, other=other):
                files = run_files("u", "u", **sta)
                files.update(other)
                self.layout_case(files, ["u"], r"(?m)^\| `u` \| 1,000 .*\nlayout: FAIL$")
        with self.subTest("block with negative slack"):
            files = hier_files()
            files["logs/asap7/u_a/pnr/hl_sta.log"] = sta_log(cells=300, wc=(-1.0, 2.0))
            self.layout_case(files, ["u=a,b"], r"\| -1\.0 ps \|.*\nlayout: FAIL")

    # LAYOUT: MISSING OR STALE REPORTS
    def test_missing_reports_fail(self):
        logs, res = "logs/asap7/u/pnr/", "results/asap7/u/pnr/"
        cases = {
            "no hl_sta.log": ({logs + "hl_sta.log": None}, "missing report .*hl_sta.log"),
            "no HL unrouted": ({logs + "hl_sta.log": sta_log().replace("HL unrouted 0\n", "")},
                               "HL unrouted"),
            "no violation count": ({logs + "5_2_route.log": TIME}, "no violation count"),
            "no BC slack": ({logs + "hl_sta.log": re.sub(r"HL slack BC.*\n", "", sta_log())},
                            "expected WC and BC slack"),
            "unparsed slack": ({logs + "hl_sta.log": sta_log(wc=("nan", 1.0))}, "no constrained path"),
            "no step time": ({logs + "5_1_grt.log": None}, "no run time of 5_1_grt"),
            "no interface line": ({logs + "1_synth.log": "HL interface clock ideal\n"},
                                  "HL interface clock pin"),
            "no routed BC clock": ({res + "clock_final_BC.txt": None}, "missing report .*clock_final_BC"),
        }
        for name, (change, message) in cases.items():
            with self.subTest(name):
                files = run_files("u", "u")
                files.update(change)
                self.layout_case(files, ["u"], "MISSING .*" + message)

    def test_block_views_fail(self):
        res, logs = "results/asap7/u_a/pnr/", "logs/asap7/u/pnr/"
        reads = sta_log(models=["a", "b"])
        cases = {
            "no layout": ({res + "6_final.odb": None}, "missing layout"),
            "no BC model": ({res + "a_BC.lib": None}, "missing report .*a_BC.lib"),
            "no abstract time": ({"logs/asap7/u_a/pnr/generate_abstract_BC.log": None},
                                 "no run time of generate_abstract_BC"),
            "old library name": ({res + "a_WC.lib": "library (a) {\n}\n"}, r"library \\\(a_WC\\\)"),
            "library of BC in WC": ({res + "a_WC.lib": "library (a_BC) {\n}\n"}, r"library \\\(a_WC\\\)"),
            "name not first": ({res + "a_BC.lib": "/* x */\nlibrary (a_BC) {\n}\n"}, r"library \\\(a_BC\\\)"),
            "WC model read at BC": ({logs + "hl_sta.log": reads.replace("b_BC.lib", "b_WC.lib")},
                                    "-corner BC .*/b_BC"),
            "no model read": ({logs + "hl_sta.log": sta_log()}, "read_liberty -corner WC"),
            "no instance": ({"results/asap7/u/pnr/6_final.v": "module u;\n  a \\u_a[0] ();\n"},
                            "no instance of b"),
        }
        for name, (change, message) in cases.items():
            with self.subTest(name):
                files = hier_files()
                files.update(change)
                self.layout_case(files, ["u=a,b"], message)
        for view in ["a.lef", "a_WC.lib", "a_BC.lib"]:
            with self.subTest(f"{view} older than the layout"), tempfile.TemporaryDirectory() as tmp:
                self.work = Path(tmp)
                self.write(hier_files())
                old = time.time() - 200
                os.utime(self.work / res / view, (old, old))
                self.fails(["layout", "u=a,b"], f"MISSING .*{view} is older than")
        for view in ["logs/asap7/u_a/pnr/hl_sta.log", "results/asap7/u_a/pnr/clock_final_BC.txt"]:
            with self.subTest(f"{view} older than the layout"), tempfile.TemporaryDirectory() as tmp:
                self.work = Path(tmp)
                self.write(hier_files())
                old = time.time() - 200
                os.utime(self.work / view, (old, old))
                self.fails(["layout", "u=a,b"], "MISSING .*is older than")
        with self.subTest("unit laid out before a block model"), tempfile.TemporaryDirectory() as tmp:
            self.work = Path(tmp)
            self.write(hier_files())
            later = time.time() + 200
            os.utime(self.work / res / "a_WC.lib", (later, later))
            self.fails(["layout", "u=a,b"], "MISSING .*is older than the block model .*a_WC.lib")
        with self.subTest("no unit layout"), tempfile.TemporaryDirectory() as tmp:
            self.work = Path(tmp)
            self.write({**hier_files(), "results/asap7/u/pnr/6_final.odb": None})
            self.fails(["layout", "u=a,b"], "MISSING missing layout .*/u/pnr/6_final.odb")

    # LAYOUT: INTERFACE CLOCK
    def test_interface_clock_optimistic(self):
        synth, wc = "logs/asap7/u/pnr/1_synth.log", "results/asap7/u/pnr/clock_final_WC.txt"
        self.write(run_files("u", "u"))
        self.assertRegex(self.passes("layout", "u"),
                         r"u: u +WC clock 100\.0 to 105\.0 ps, hold launch \+0\.0, setup launch \+1\.0, "
                         r"output capture -40\.0; BC clock 60\.0 to 63\.0 ps, hold launch \+0\.0, "
                         r"setup launch \+3\.0, output capture \+0\.0\n")
        for pin, spread, early, corner, named in [("r1/CLK", 5, 50, "WC", "hold launch"),
                                                  ("r0/CLK", 3.9, 50, "WC", "setup launch"),
                                                  ("r0/CLK", 5, 60.1, "BC", "output capture")]:
            with self.subTest(named):
                self.write({synth: f"HL interface clock pin {pin} spread {spread} early {early}\n",
                            wc: "r0/CLK 100.0 101.0\nr1/CLK 100.3 105.0\n"})
                out = self.passes("layout", "u")
                self.assertRegex(out, rf"(?m) {corner} clock [^;]*\(optimistic: {named}\)(;|$)")
                self.assertIn("layout: PASS", out)

    def test_interface_clock_reference_fails(self):
        wc = "results/asap7/u/pnr/clock_final_WC.txt"
        for text, message in [("r1/CLK 100.0 105.0\n", "reference pin r0/CLK missing from .*clock_final_WC"),
                              ("r0/CLK 100.0 101.0 block\nr1/CLK 100.2 105.0\n", "unparsed line"),
                              ("r0/CLK 100.0 101.0 macro\n", "unparsed line"), ("", "no clock pin")]:
            with self.subTest(text):
                self.layout_case({**run_files("u", "u"), wc: text}, ["u"], "MISSING .*" + message)

    def test_interface_clock_block_reference(self):
        res = "results/asap7/u/pnr/"
        self.write({**run_files("u", "u"),
                    "logs/asap7/u/pnr/1_synth.log": "HL interface clock pin b/clk spread 45 early 60 offset 20\n",
                    res + "clock_final_WC.txt": "b/clk 100.0 101.0 block 30.0 40.0\nr1/CLK 100.2 105.0\n",
                    res + "clock_final_BC.txt": "b/clk 60.0 61.0 block 25.0 30.0\nr1/CLK 60.5 63.0\n"})
        out = self.passes("layout", "u")
        # WC launch 100 - 30 + 20, setup from 101 - 40 + 45; BC launch 60 - 25 + 20
        self.assertIn("u: u              WC clock 100.0 to 105.0 ps, hold launch -10.0, setup launch +1.0, "
                      "output capture -40.0; BC clock 60.0 to 63.0 ps, hold launch -5.0, "
                      "setup launch +13.0, output capture +0.0\n", out)

    # Tcl takes "0x7" as a figure, Python does not
    def test_interface_clock_bad_figure(self):
        files = run_files("u", "u")
        files["logs/asap7/u/pnr/1_synth.log"] = "HL interface clock pin r0/CLK spread 0x7 early 100\n"
        self.layout_case(files, ["u"], "unparsed interface clock line")

    # CLOCK MODE
    def clock(self, wc, bc):
        self.write({"r/clock_cts_WC.txt": wc, "r/clock_cts_BC.txt": bc})
        return ["clock", "x", str(self.work / "r")]

    def test_clock_reference_pin(self):
        # r1 is nearest the earliest arrival at WC only, r2 at both corners
        out = self.passes(*self.clock(
            "r0/CLK 130.0 140.3\nr1/CLK 100.0 110.0\nr2$_DFF_P_/CLK 100.5 112.0\nr3/CLK 120 130\n",
            "r0/CLK 50.2 80\nr1/CLK 62.3 64.0\nr2$_DFF_P_/CLK 55.1 58.0\nr3/CLK 70 75\n"))
        self.assertIn("HL_CLOCK_PIN_x = r2$$_DFF_P_/CLK\n", out)
        self.assertIn("HL_CLOCK_SPREAD_x = 29\n", out)   # ceil of 140.3 - 112.0
        self.assertIn("HL_CLOCK_EARLY_x = 50\n", out)    # floor of 50.2
        self.assertIn("HL_CLOCK_OFFSET_x = 0\n", out)
        self.assertIn("x: WC clock pins 4 earliest 100.0 ps latest 140.3 ps, "
                      "r2$_DFF_P_/CLK launches at 100.5 ps (+0.5 ps)", out)

    def test_clock_block_reference(self):
        # the block pin launches at its own arrival plus 20 ps, the earliest
        # inside it at either corner, -20.0 ps (WC) and -0.5 ps (BC) from the
        # earliest, where r2 launches 10.5 and 4.9 ps late
        out = self.passes(*self.clock(
            "blk/clk 90.0 140.3 block 40.0 60.0\nr2/CLK 100.5 112.0\n",
            "blk/clk 50.2 80 block 20.5 30.0\nr2/CLK 55.1 58.0\n"))
        self.assertIn("HL_CLOCK_PIN_x = blk/clk\nHL_CLOCK_SPREAD_x = 60\nHL_CLOCK_EARLY_x = 50\n"
                      "HL_CLOCK_OFFSET_x = 20\n", out)
        with self.subTest("a flop rather than an optimistic block pin"):
            out = self.passes(*self.clock(
                "blk/clk 100.0 140.3 block 40.0 60.0\nr0/CLK 90.0 112.0\n",
                "blk/clk 60.0 80 block 5.0 30.0\nr0/CLK 52.0 58.0\n"))
            self.assertIn("HL_CLOCK_PIN_x = r0/CLK\n", out)
        with self.subTest("tie goes to the first name"):
            out = self.passes(*self.clock("b 1.0 2.0\na 1.0 2.5\n", "b 0.5 1.0\na 0.5 1.0\n"))
            self.assertIn("HL_CLOCK_PIN_x = a\nHL_CLOCK_SPREAD_x = 0\nHL_CLOCK_EARLY_x = 0\n", out)

    def test_clock_fails(self):
        good = "r1/CLK 100.0 110.0\nr2/CLK 101.0 112.0\n"
        for wc, bc, message in [
                (good, "r1/CLK 60.0 61.0\n", "differ between the corners"),
                (good, "r1/CLK 60.0 61.0\nr3/CLK 60.0 61.0\n", "differ between the corners"),
                (good, "r1/CLK 6O.0 61.0\nr2/CLK 60.0 61.0\n", "unparsed line 'r1/CLK 6O.0 61.0'"),
                (good, "r1/CLK 60.0 61.0 macro\nr2/CLK 60.0 61.0\n", "unparsed line"),
                (good, "r1/CLK 60.0 61.0 block x\nr2/CLK 60.0 61.0\n", "unparsed line"),
                (good, "r1/CLK 60.0\nr2/CLK 60.0 61.0\n", "unparsed line"),
                (good, "r1/CLK nan 61.0\nr2/CLK 60.0 61.0\n", "no arrival"),
                (good + "\n", good, "unparsed line ''"),
                ("", good, "no clock pin"),
                ("b/clk 1 2 block\n", "b/clk 1 2 block\n", "unparsed line"),
                ("b/clk 1 2 block 0.5\n", "b/clk 1 2 block 0.5\n", "unparsed line"),
                ("b/clk 1 2 block 0.5 x\n", "b/clk 1 2 block 0.5 1\n", "unparsed line"),
                ("b/clk 1 2 block 0.5 nan\n", "b/clk 1 2 block 0.5 1\n", "no arrival")]:
            with self.subTest(wc=wc, bc=bc), tempfile.TemporaryDirectory() as tmp:
                self.work = Path(tmp)
                out = self.fails(self.clock(wc, bc), "report: .*" + message)
                self.assertNotIn("HL_CLOCK_PIN", out)
        with self.subTest("missing file"):
            self.fails(["clock", "x", str(self.work / "none")], "missing report .*clock_cts_WC")

    def test_clock_block_pin_at_one_corner(self):
        self.fails(self.clock("a 10.0 12.0\nb 11.0 13.0\n", "a 5.0 6.0 block 1.0 2.0\nb 6.0 7.0\n"),
                   "differ between the corners")


if __name__ == "__main__":
    unittest.main()
