"""The flow summary fails on a missing section or a missed figure."""

import subprocess
import sys
import tempfile
from pathlib import Path

REPORT = Path(__file__).resolve().parents[2] / "syn" / "report.py"

STAT = """=== vb_dd ===

      13771 cells
"""

TIMING = """WC max slack 29.3 start i_port_busy end o_tm_req[157] failing 0
BC min slack -1.3 start i_car_decision[12] end decision_im[0]$_DFF_P_/D failing 98
reset tree loads 6 buffers 0 levels 0
reset BC min slack 20.7 start i_rst_n end group_r[3]$_SDFFE_PN0P_/D failing 0
reset WC max slack 440.2 start i_rst_n end written_r[11]$_SDFFE_PP0P_/D failing 0 span 100 repeaters 2
end
"""

ROUTE = """WC setup slack 57.0 failing 0 start a end b
WC hold slack 56.2 failing 0 start a end b
BC setup slack 226.5 failing 0 start a end b
BC hold slack 24.5 failing 0 start a end b
unrouted 0
cells 14530 macros 0 area 1890.8 core 4500.0
end
"""


def run(block, files, pnr=False):
    """Exit code and output of report.py over one block built from the given report texts."""
    with tempfile.TemporaryDirectory() as folder:
        out = Path(folder)
        reports = out / block / "reports" / "asap7" / block / "base"
        logs = out / block / "logs" / "asap7" / block / "base"
        reports.mkdir(parents=True)
        logs.mkdir(parents=True)
        (logs / "1_synth.log").write_text("Elapsed time: 0:10.00[h:]min:sec\n")
        for name, text in files.items():
            (reports / name).write_text(text)
        args = [sys.executable, str(REPORT)] + (["--pnr"] if pnr else []) + [str(out), block]
        result = subprocess.run(args, capture_output=True, text=True, check=False)
        return result.returncode, result.stdout


def without(text, prefix):
    return "".join(line + "\n" for line in text.splitlines() if not line.startswith(prefix))


def expect(cases):
    """Every case of (name, block, files, passes, pnr) gives the expected verdict."""
    wrong = []
    for name, block, files, passes, pnr in cases:
        code, output = run(block, files, pnr)
        print(f"{name}: exit {code}")
        if (code == 0) != passes:
            wrong.append(name)
            print(output)
    assert not wrong, f"wrong verdict: {', '.join(wrong)}"


def test_complete_reports_pass():
    expect([
        ("synthesis", "vb_dd", {"synth_stat.txt": STAT, "vb_timing.rpt": TIMING}, True, False),
        ("layout", "vb_dd", {"vb_route.rpt": ROUTE, "5_route_drc.rpt": ""}, True, True),
    ])


def test_missing_sections_fail():
    cases = []
    for prefix in ("reset tree", "reset BC", "reset WC", "WC max", "BC min", "end"):
        cases.append((f"synthesis without '{prefix}'", "vb_dd",
                      {"synth_stat.txt": STAT, "vb_timing.rpt": without(TIMING, prefix)},
                      False, False))
    cases.append(("synthesis without the cell count", "vb_dd",
                  {"synth_stat.txt": "=== vb_dd ===\n", "vb_timing.rpt": TIMING}, False, False))
    cases.append(("synthesis without the timing report", "vb_dd", {"synth_stat.txt": STAT},
                  False, False))
    cases.append(("full build without unit lines", "vb_top",
                  {"synth_stat.txt": STAT.replace("vb_dd", "vb_top"), "vb_timing.rpt": TIMING},
                  False, False))
    for prefix in ("BC hold", "unrouted", "cells", "end"):
        cases.append((f"layout without '{prefix}'", "vb_dd",
                      {"vb_route.rpt": without(ROUTE, prefix), "5_route_drc.rpt": ""},
                      False, True))
    cases.append(("layout without the DRC report", "vb_dd", {"vb_route.rpt": ROUTE}, False, True))
    expect(cases)


def test_missed_figures_fail():
    expect([
        ("reset setup missed", "vb_dd", {
            "synth_stat.txt": STAT,
            "vb_timing.rpt": TIMING.replace("reset WC max slack 440.2",
                                            "reset WC max slack -12.5")}, False, False),
        ("setup missed", "vb_dd", {
            "synth_stat.txt": STAT,
            "vb_timing.rpt": TIMING.replace("WC max slack 29.3", "WC max slack -0.1")},
         False, False),
        ("routed hold missed", "vb_dd", {
            "vb_route.rpt": ROUTE.replace("BC hold slack 24.5", "BC hold slack -0.4"),
            "5_route_drc.rpt": ""}, False, True),
        ("DRC left", "vb_dd", {
            "vb_route.rpt": ROUTE, "5_route_drc.rpt": "violation type: Short\n"}, False, True),
    ])


if __name__ == "__main__":
    sys.path.insert(0, str(Path(__file__).resolve().parent))
    from checks import run_tests

    sys.exit(run_tests(globals()))
