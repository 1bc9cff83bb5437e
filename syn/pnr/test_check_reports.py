#!/usr/bin/env python3
# ============================================================================
# test_check_reports.py
# Feeds the report reader whole, cut and broken reports
# ============================================================================

import json
import subprocess
import sys
import tempfile
import unittest
from pathlib import Path

READER = Path(__file__).resolve().parent / "check_reports.py"
UNIT = "unit"
DESIGN = f"bqt_{UNIT}"

SIGNOFF = """design bqt_unit
section max WC
Group                                  Slack
--------------------------------------------
asynchronous                         1577.51
path delay                           2593.25
clk                                   744.94
pclk                                 3574.63

section min WC
Group                                  Slack
--------------------------------------------
asynchronous                          136.56
clk                                    67.23
pclk                                   67.23

section max BC
Group                                  Slack
--------------------------------------------
clk                                  1200.00
pclk                                 5000.00

section min BC
Group                                  Slack
--------------------------------------------
clk                                    20.10
pclk                                   30.00

section wiring
nets 1200
unrouted 0
end
"""

NETLIST = """module bqt_unit (clk, pclk, rst_n, valid, data, ready);
 input clk;
 input pclk;
 input rst_n;
 input valid;
 input [1:0] data;
 output ready;
endmodule
"""


def port_delays(kind, clock, ports):
    lines = []
    for port in ports:
        for delay, value in (("min", 55.54), ("max", 833.1)):
            lines.append(f"set_{kind}_delay {value:.4f} -clock [get_clocks {{{clock}}}] "
                         f"-{delay} -add_delay [get_ports {{{port}}}]")
    return "\n".join(lines) + "\n"


SDC = ("create_clock -name clk -period 2777.0000 [get_ports {clk}]\n"
       "create_clock -name pclk -period 10000.0000 [get_ports {pclk}]\n"
       + port_delays("input", "clk", ["rst_n", "valid", "data[0]", "data[1]"])
       + port_delays("output", "clk", ["ready"]))

ROUTE_LOG = """[INFO DRT-0195] Start detail routing.
Number of violations = 12.
Number of violations = 0.
"""

REPORT = {
    "finish__design__instance__count__stdcell": 1500,
    "finish__design__instance__count__macros": 2,
    "finish__design__instance__count__class:tap_cell": 100,
    "finish__design__instance__area__stdcell": 300.0,
    "finish__design__instance__area__macros": 200.0,
    "finish__design__core__area": 1200.0,
}

FLOORPLAN = {"floorplan__design__instance__count__stdcell": 1350}


class ReaderTest(unittest.TestCase):

    def setUp(self):
        self.folder = tempfile.TemporaryDirectory()
        self.work = Path(self.folder.name)
        base = ("asap7", DESIGN, "base")
        self.reports = self.work.joinpath("reports", *base)
        self.logs = self.work.joinpath("logs", *base)
        self.results = self.work.joinpath("results", *base)
        self.equiv = self.work / "equiv" / DESIGN
        for folder in (self.reports, self.logs, self.results, self.equiv):
            folder.mkdir(parents=True)
        self.signoff = self.reports / "bqt_signoff.rpt"
        self.signoff.write_text(SIGNOFF)
        (self.reports / "5_route_drc.rpt").write_text("")
        (self.results / "6_final.sdc").write_text(SDC)
        (self.results / "6_final.v").write_text(NETLIST)
        (self.logs / "5_2_route.log").write_text(ROUTE_LOG)
        (self.logs / "6_report.json").write_text(json.dumps(REPORT))
        (self.logs / "2_1_floorplan.json").write_text(json.dumps(FLOORPLAN))
        (self.equiv / "exit_code").write_text("0\n")

    def tearDown(self):
        self.folder.cleanup()

    def run_reader(self):
        return subprocess.run([sys.executable, str(READER), "--work", str(self.work), UNIT],
                              capture_output=True, text=True, check=False)

    def assert_fails(self, words):
        result = self.run_reader()
        self.assertEqual(result.returncode, 1, result.stdout + result.stderr)
        self.assertIn(words, result.stdout)

    def cut_signoff(self, before):
        text = SIGNOFF
        self.signoff.write_text(text[:text.index(before)])

    # ==========================================================================
    # Whole reports
    # ==========================================================================

    def test_whole_reports_pass(self):
        result = self.run_reader()
        self.assertEqual(result.returncode, 0, result.stdout + result.stderr)
        self.assertIn("pnr: pass, 1 units", result.stdout)

    # ==========================================================================
    # Missing and cut reports
    # ==========================================================================

    def test_missing_signoff(self):
        self.signoff.unlink()
        self.assert_fails("missing report")

    def test_missing_drc_report(self):
        (self.reports / "5_route_drc.rpt").unlink()
        self.assert_fails("missing report")

    def test_missing_equivalence_code(self):
        (self.equiv / "exit_code").unlink()
        self.assert_fails("missing report")

    def test_cut_before_end(self):
        self.cut_signoff("end\n")
        self.assert_fails("no end line")

    def test_cut_in_timing(self):
        self.cut_signoff("section min BC")
        self.assert_fails("no end line")

    def test_cut_metrics(self):
        text = json.dumps(REPORT)
        (self.logs / "6_report.json").write_text(text[:len(text) // 2])
        self.assert_fails("6_report.json")

    # ==========================================================================
    # Missing sections and lines
    # ==========================================================================

    def test_missing_corner_section(self):
        start = SIGNOFF.index("section min BC")
        stop = SIGNOFF.index("section wiring")
        self.signoff.write_text(SIGNOFF[:start] + SIGNOFF[stop:])
        self.assert_fails("no section 'min BC'")

    def test_missing_clock_group(self):
        self.signoff.write_text(SIGNOFF.replace("pclk                                 5000.00\n", ""))
        self.assert_fails("no pclk slack at max BC")

    def test_missing_minimum_delay(self):
        line = "set_input_delay 55.5400 -clock [get_clocks {clk}] -min -add_delay [get_ports {data[1]}]\n"
        self.assertIn(line, SDC)
        (self.results / "6_final.sdc").write_text(SDC.replace(line, ""))
        self.assert_fails("1 port delays missing, such as data[1] (input min)")

    def test_missing_output_delays(self):
        (self.results / "6_final.sdc").write_text(SDC.replace("ready", "other"))
        self.assert_fails("2 port delays missing, such as ready (output max)")

    def test_missing_netlist(self):
        (self.results / "6_final.v").unlink()
        self.assert_fails("missing report")

    def test_missing_unrouted_line(self):
        self.signoff.write_text(SIGNOFF.replace("unrouted 0\n", ""))
        self.assert_fails("no 'unrouted' line")

    def test_missing_violation_count(self):
        (self.logs / "5_2_route.log").write_text("[INFO DRT-0195] Start detail routing.\n")
        self.assert_fails("no violation count")

    # ==========================================================================
    # Unparsed lines
    # ==========================================================================

    def test_unparsed_signoff_line(self):
        self.signoff.write_text(SIGNOFF.replace("clk                                  1200.00",
                                                "clk                                  inf"))
        self.assert_fails("unparsed line")

    def test_unparsed_drc_line(self):
        (self.reports / "5_route_drc.rpt").write_text("something else\n")
        self.assert_fails("unparsed line")

    def test_unparsed_port_delay(self):
        (self.results / "6_final.sdc").write_text(SDC + "set_input_delay 5 [get_ports valid]\n")
        self.assert_fails("unparsed line")

    def test_unparsed_exit_code(self):
        (self.equiv / "exit_code").write_text("\n")
        self.assert_fails("unparsed exit code")

    # ==========================================================================
    # Missed targets
    # ==========================================================================

    def test_negative_hold(self):
        self.signoff.write_text(SIGNOFF.replace("20.10", "-0.50"))
        self.assert_fails("hold slack -0.5 ps on clk at BC")

    def test_unrouted_net(self):
        self.signoff.write_text(SIGNOFF.replace("unrouted 0", "unrouted 3"))
        self.assert_fails("3 unrouted nets")

    def test_router_violations(self):
        (self.reports / "5_route_drc.rpt").write_text("violation type: Short\n")
        self.assert_fails("router DRC violations")

    def test_equivalence_without_answer(self):
        (self.equiv / "exit_code").write_text("2\n")
        self.assert_fails("exit code 2")


if __name__ == "__main__":
    unittest.main()
