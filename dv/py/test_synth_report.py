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


def main():
    failures = []

    def expect(name, block, files, passes, pnr=False):
        code, output = run(block, files, pnr)
        verdict = "PASS" if code == 0 else "FAIL"
        print(f"{name}: exit {code}, summary {verdict}")
        if (code == 0) != passes:
            failures.append(name)
            print(output)

    # Complete reports
    expect("complete synthesis", "vb_dd", {"synth_stat.txt": STAT, "vb_timing.rpt": TIMING}, True)
    expect("complete layout", "vb_dd", {"vb_route.rpt": ROUTE, "5_route_drc.rpt": ""}, True, True)

    # Missing sections
    for prefix in ("reset tree", "reset BC", "reset WC", "WC max", "BC min", "end"):
        expect(f"synthesis without '{prefix}'", "vb_dd",
               {"synth_stat.txt": STAT, "vb_timing.rpt": without(TIMING, prefix)}, False)
    expect("synthesis without the cell count", "vb_dd",
           {"synth_stat.txt": "=== vb_dd ===\n", "vb_timing.rpt": TIMING}, False)
    expect("full build without unit lines", "vb_top",
           {"synth_stat.txt": STAT.replace("vb_dd", "vb_top"), "vb_timing.rpt": TIMING}, False)
    for prefix in ("BC hold", "unrouted", "cells", "end"):
        expect(f"layout without '{prefix}'", "vb_dd",
               {"vb_route.rpt": without(ROUTE, prefix), "5_route_drc.rpt": ""}, False, True)
    expect("layout without the DRC report", "vb_dd", {"vb_route.rpt": ROUTE}, False, True)

    # Missed figures
    expect("reset setup missed", "vb_dd", {
        "synth_stat.txt": STAT,
        "vb_timing.rpt": TIMING.replace("reset WC max slack 440.2", "reset WC max slack -12.5")},
        False)
    expect("routed hold missed", "vb_dd", {
        "vb_route.rpt": ROUTE.replace("BC hold slack 24.5", "BC hold slack -0.4"),
        "5_route_drc.rpt": ""}, False, True)
    expect("DRC left", "vb_dd", {
        "vb_route.rpt": ROUTE, "5_route_drc.rpt": "violation type: Short\n"}, False, True)

    if failures:
        print(f"FAIL: {len(failures)} cases: {', '.join(failures)}")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
