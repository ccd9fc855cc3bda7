"""Start-phase sweep of two linked ports, one line per case.

Usage: python3 dv/tb/link_sweep.py --out DIR --dfe BIN --thp BIN --cases DIR
       [--offsets "-56 -48 ..."] [--rates "400 200"] [--builds "dfe thp"]
       [--ppm N] [--jobs N] [--check-jobs N] [--startup-limit BEATS] [--sim-prefix CMD]
"""

import argparse
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

PORTS = ("master", "slave")


def test_name(build, rate):
    base = "top_link_thp" if build == "thp" else "top_link"
    return base if rate == 400 else f"{base}_mid_{rate}"


def run_sim(args, build, rate, offset):
    name = f"sweep_{build}_{rate}_{offset:+d}".replace("+", "p").replace("-", "m")
    case_dir = Path(args.out) / name
    case_dir.mkdir(parents=True, exist_ok=True)
    for port in PORTS:
        (case_dir / f"{name}_{port}.trace").unlink(missing_ok=True)
    binary = Path(args.dfe if build == "dfe" else args.thp).resolve()
    command = args.sim_prefix.split() + [
        "nice", str(binary), f"+test={test_name(build, rate)}", f"+trace_name={name}",
        f"+slave_offset={offset}", f"+ppm={args.ppm}", f"+startup_limit={args.startup_limit}",
        f"+cases={Path(args.cases).resolve()}",
        "+verilator+seed+1"]
    with open(case_dir / "sim.log", "w") as log:
        sim = subprocess.run(command, cwd=case_dir, stdout=log, stderr=subprocess.STDOUT)
    return build, rate, offset, name, case_dir, sim.returncode


def check_case(build, rate, offset, name, case_dir, returncode):
    text = (case_dir / "sim.log").read_text(errors="replace")

    # Trace of each port replayed through the model, also after a failed run
    checks = []
    for port in PORTS:
        trace = case_dir / f"{name}_{port}.trace"
        if not trace.is_file() or trace.stat().st_size == 0:
            checks.append("none")
            continue
        with open(case_dir / f"check_{port}.log", "w") as log:
            check = subprocess.run(["nice", sys.executable, "-m", "dv.model.check", str(trace)],
                                   stdout=log, stderr=subprocess.STDOUT)
        checks.append("exact" if check.returncode == 0 else "FAIL")

    row = {"offset": offset, "build": build, "rate": rate, "dir": case_dir}
    track = {port: re.search(rf"^{port} in TRACK at beat (\d+)", text, re.M) for port in PORTS}
    row["track"] = "/".join(m.group(1) if m else "-" for m in track.values())
    lock = re.search(r"^slave lock read (-?\d+) beats into TRACK", text, re.M)
    row["lock"] = lock.group(1) if lock and int(lock.group(1)) >= 0 else "-"
    errors = []
    for port in PORTS:
        line = re.search(rf"^{port} decisions against the \w+ levels over \d+ beats:(.*)$", text,
                         re.M)
        errors.append(",".join(re.findall(r"(\d+) errors", line.group(1))) if line else "-")
    row["errors"] = "/".join(errors)
    moved = re.search(r"phase_code moved (-?\d+) codes", text)
    row["phase"] = moved.group(1) if moved else "-"
    row["check"] = "/".join(checks)
    passed = (returncode == 0 and re.search(r"^PASS ", text, re.M) is not None
              and checks == ["exact", "exact"])
    row["verdict"] = "PASS" if passed else "FAIL"
    first_error = re.search(r"^ERROR cycle \d+: (.*)$", text, re.M)
    row["reason"] = first_error.group(1) if first_error and not passed else ""
    return row


def row_text(row):
    return (f"{row['offset']:>6} {row['build']:5} {row['rate']:>4} {row['track']:>15} "
            f"{row['lock']:>5} {row['errors']:>31} {row['phase']:>6} {row['check']:>11} "
            f"{row['verdict']}" + (f"  ({row['reason']})" if row["reason"] else ""))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--dfe", required=True)
    parser.add_argument("--thp", required=True)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--offsets", default="-56 -48 -40 -32 -24 -16 -8 0 8 16 24 32 40 48 56 64")
    parser.add_argument("--rates", default="400 200")
    parser.add_argument("--builds", default="dfe thp")
    parser.add_argument("--ppm", type=int, default=0)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--check-jobs", type=int, default=2)
    parser.add_argument("--startup-limit", type=int, default=400000,
                        help="beats within which both ports must reach TRACK, restarts included")
    parser.add_argument("--sim-prefix", default="", help="command put before each simulation")
    args = parser.parse_args()

    cases = [(build, int(rate), int(offset)) for rate in args.rates.split()
             for offset in args.offsets.split() for build in args.builds.split()]

    # Simulations and model checks run in pools of their own, each case
    # printed once its checks end, then the whole table in order
    checks = []
    with ThreadPoolExecutor(max_workers=args.jobs) as sims, \
            ThreadPoolExecutor(max_workers=args.check_jobs) as checkers:
        for sim in as_completed([sims.submit(run_sim, args, *case) for case in cases]):
            check = checkers.submit(check_case, *sim.result())
            check.add_done_callback(
                lambda done: print(row_text(done.result()), file=sys.stderr, flush=True))
            checks.append(check)
        rows = [check.result() for check in checks]
    rows.sort(key=lambda row: (row["build"], -row["rate"], row["offset"]))

    # Beats are counted from the first beat, errors over the second half of
    # the TRACK window, phase movement in codes
    print(f"{'offset':>6} {'build':5} {'rate':>4} {'TRACK m/s':>15} {'lock':>5} "
          f"{'errors per pair m/s':>31} {'phase':>6} {'trace m/s':>11} verdict")
    for row in rows:
        print(row_text(row))
    failed = sum(row["verdict"] != "PASS" for row in rows)
    print(f"{len(rows) - failed} passed, {failed} failed (logs: {args.out}/<case>/sim.log)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
