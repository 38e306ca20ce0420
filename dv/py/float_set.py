"""Float-model bounds over the random channel set: run the recorded tests and judge them together.

Usage: float_set.py --build DIR [--jobs N] [--seed S] [--known "NAMES"] [--keep] [--report]
                    [--rst] TEST...
"""

import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.dont_write_bytecode = True
ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(Path(__file__).resolve().parent))
import top_float  # noqa: E402

# Wall-clock limit of one run, as for make long
TIMEOUT_S = 3600

NAME = re.compile(r"^rand_(?P<mode>2k|8k|any)_(?P<channel>[a-z0-9]+)(?:_(?P<snr>\d+))?"
                  r"(?P<est>_1d)?(?P<path>_taps(?:_dd)?)?$")
PATHS = {None: "interpolated", "_taps": "taps", "_taps_dd": "taps and pass"}


def configuration(name, summary):
    """Mode, estimation and estimate path of a run, from its name and its recorded mode."""
    match = NAME.match(name)
    if not match:
        return None
    mode = summary["mode"].upper() if summary else match["mode"].upper()
    return (mode, "1D" if match["est"] else "2D", PATHS[match["path"]])


def read_summary(folder):
    path = folder / "float_summary.txt"
    if not path.exists():
        return None
    header, line = path.read_text().splitlines()[:2]
    return dict(zip(header.split(), line.split()))


def run_one(name, build, seed):
    folder = build / "tests" / name
    log = build / "results" / f"{name}.log"
    (folder / "float_summary.txt").unlink(missing_ok=True)
    (build / "results" / name).unlink(missing_ok=True)
    start = time.time()
    with open(log, "w") as out:
        status = subprocess.call(["bash", str(ROOT / "scripts" / "run_test.sh"), name, str(folder), str(seed)],
                                 stdout=out, stderr=subprocess.STDOUT, cwd=ROOT,
                                 env=dict(os.environ, VB_TEST_TIMEOUT=str(TIMEOUT_S)))
    (build / "results" / name).write_text(f"{status}\n")
    print(f"{'PASS' if status == 0 else 'FAIL'} {name} ({time.time() - start:.0f} s)", flush=True)
    return status


def finished(name, build):
    """A run counts as done when its status is newer than the shared simulator."""
    status = build / "results" / name
    sim = build / "tests" / "tb_top_build" / "sim"
    return status.exists() and sim.exists() and status.stat().st_mtime > sim.stat().st_mtime


def run_all(names, build, seed, jobs, keep):
    (build / "results").mkdir(parents=True, exist_ok=True)
    first = build / "tests" / names[0]
    built = subprocess.call(["bash", str(ROOT / "scripts" / "run_test.sh"), "--build-only", names[0], str(first),
                             str(seed)], cwd=ROOT)
    if built != 0:
        print("FAIL tb_top build")
        return False
    todo = [n for n in names if not (keep and finished(n, build))]
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        list(pool.map(lambda n: run_one(n, build, seed), todo))
    return True


def judge(name, build):
    """Figures and failure lines of one run, or why it has none."""
    status_file = build / "results" / name
    if not status_file.exists():
        return None, ["not run"]
    summary = read_summary(build / "tests" / name)
    log = build / "results" / f"{name}.log"
    text = log.read_text(errors="replace") if log.exists() else ""
    failures = [line.split(": ", 2)[-1] for line in text.splitlines() if line.startswith("FAIL: ")]
    for marker in ("TIMED OUT", "SIM FAILED", "NO PASS LINE", "BUILD FAILED"):
        if marker in text:
            failures.append(marker.lower())
    if status_file.read_text().strip() != "0" and not failures:
        failures.append(f"exit {status_file.read_text().strip()}")
    if summary is None:
        failures.append("no float summary")
    return summary, failures


def over_bound(summary):
    return summary is not None and (abs(float(summary["mse_delta_db"])) > top_float.BOUND_DB or
                                    abs(float(summary["mer_delta_db"])) > top_float.BOUND_DB)


def report(names, build, known, rst):
    rows = {}
    failed, listed, missing = [], [], []
    for name in names:
        summary, failures = judge(name, build)
        if failures == ["not run"]:
            missing.append(name)
            continue
        if over_bound(summary) and not any("against the float model" in f for f in failures):
            failures.append("MSE or MER over the bound")
        if failures:
            (listed if name in known else failed).append((name, failures))
        if summary is None:
            continue
        config = configuration(name, summary)
        rows.setdefault(config, []).append((name, summary, failures))

    print("Configuration, runs, worst MSE delta (run), worst MER delta (run), runs over 0.5 dB")
    for config in sorted(rows, key=str):
        entries = rows[config]
        mse = max(entries, key=lambda e: abs(float(e[1]["mse_delta_db"])))
        mer = max(entries, key=lambda e: abs(float(e[1]["mer_delta_db"])))
        over = sum(over_bound(e[1]) for e in entries)
        print(f"{config[0]} {config[1]} {config[2]}: {len(entries)} runs, "
              f"MSE {float(mse[1]['mse_delta_db']):+.2f} dB ({mse[0]}), "
              f"MER {float(mer[1]['mer_delta_db']):+.2f} dB ({mer[0]}), {over} over")
    print()
    print("Per SNR: configuration, SNR, runs, worst MSE delta (run), worst MER delta (run)")
    for config in sorted(rows, key=str):
        by_snr = {}
        for entry in rows[config]:
            by_snr.setdefault(round(float(entry[1]["snr_db"])), []).append(entry)
        for snr in sorted(by_snr):
            entries = by_snr[snr]
            mse = max(entries, key=lambda e: abs(float(e[1]["mse_delta_db"])))
            mer = max(entries, key=lambda e: abs(float(e[1]["mer_delta_db"])))
            print(f"{config[0]} {config[1]} {config[2]} {snr} dB: {len(entries)} runs, "
                  f"MSE {float(mse[1]['mse_delta_db']):+.2f} ({mse[0]}), "
                  f"MER {float(mer[1]['mer_delta_db']):+.2f} ({mer[0]})")
    if rst:
        print_rst(rows)
    print()
    for name, failures in listed:
        print(f"KNOWN {name}: {'; '.join(failures)}")
    for name, failures in failed:
        print(f"FAIL {name}: {'; '.join(failures)}")
    for name in missing:
        print(f"NOT RUN {name}")
    judged = len(names) - len(missing)
    print(f"{judged} of {len(names)} runs judged, {len(failed)} failed, {len(listed)} known failures, "
          f"{len(missing)} not run")
    return not failed and not missing


def print_rst(rows):
    print()
    print(".. list-table::\n   :header-rows: 1\n")
    print("   * - Mode\n     - Estimation\n     - Estimate\n     - SNR (dB)\n     - Runs\n"
          "     - Worst MSE difference (dB)\n     - Worst MER difference (dB)")
    for config in sorted(rows, key=str):
        by_snr = {}
        for entry in rows[config]:
            by_snr.setdefault(round(float(entry[1]["snr_db"])), []).append(entry)
        for snr in sorted(by_snr):
            entries = by_snr[snr]
            mse = max(entries, key=lambda e: abs(float(e[1]["mse_delta_db"])))
            mer = max(entries, key=lambda e: abs(float(e[1]["mer_delta_db"])))
            print(f"   * - {config[0]}\n     - {config[1]}\n     - {config[2]}\n     - {snr}\n"
                  f"     - {len(entries)}\n"
                  f"     - {float(mse[1]['mse_delta_db']):+.2f} (``{mse[0]}``)\n"
                  f"     - {float(mer[1]['mer_delta_db']):+.2f} (``{mer[0]}``)")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, type=Path)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--known", default="")
    parser.add_argument("--keep", action="store_true", help="reuse runs newer than the simulator")
    parser.add_argument("--report", action="store_true", help="judge finished runs only")
    parser.add_argument("--rst", action="store_true", help="also print the results table for the document")
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()
    build = args.build.resolve()
    if not args.report and not run_all(args.tests, build, args.seed, args.jobs, args.keep):
        return 1
    return 0 if report(args.tests, build, set(args.known.split()), args.rst) else 1


if __name__ == "__main__":
    sys.exit(main())
