"""Start-phase and round-trip sweep of two linked ports, one line per case.

Usage: python3 dv/tb/link_sweep.py --out DIR --dfe BIN --thp BIN --cases DIR
       [--offsets "-56 -48 ..."] [--round-trips "0 16 ..."] [--product]
       [--cables "short mid long"] [--rates "400 200"] [--builds "dfe thp"]
       [--ppm N] [--jobs N] [--check-jobs N] [--startup-limit BEATS] [--sim-prefix CMD]
"""

import argparse
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

from link_phase_snr import master_phase, phase_curve

PORTS = ("master", "slave")


def test_name(build, cable, rate):
    base = "top_link_thp" if build == "thp" else "top_link"
    return f"{base}_{cable}_{rate}"


def case_name(build, cable, rate, offset, round_trip):
    offset_text = f"{offset:+d}".replace("+", "p").replace("-", "m")
    return f"sweep_{build}_{cable}_{rate}_{offset_text}_rt{round_trip}"


def run_sim(args, case):
    build, cable, rate, offset, round_trip = case
    name = case_name(*case)
    case_dir = Path(args.out) / name
    case_dir.mkdir(parents=True, exist_ok=True)
    for port in PORTS:
        (case_dir / f"{name}_{port}.trace").unlink(missing_ok=True)
    binary = Path(args.dfe if build == "dfe" else args.thp).resolve()
    command = args.sim_prefix.split() + [
        "nice", str(binary), f"+test={test_name(build, cable, rate)}", f"+trace_name={name}",
        f"+slave_offset={offset}", f"+round_trip_codes={round_trip}", f"+ppm={args.ppm}",
        f"+startup_limit={args.startup_limit}", f"+cases={Path(args.cases).resolve()}",
        "+verilator+seed+1"]
    start = time.monotonic()
    with open(case_dir / "sim.log", "w") as log:
        sim = subprocess.run(command, cwd=case_dir, stdout=log, stderr=subprocess.STDOUT)
    return case, name, case_dir, sim.returncode, time.monotonic() - start


def worst_pair(line):
    """Largest error count of the pairs on one decisions line."""
    if not line:
        return "-"
    return str(max(int(count) for count in re.findall(r"(\d+) errors", line.group(1))))


def check_case(case, name, case_dir, returncode, seconds):
    build, cable, rate, offset, round_trip = case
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

    row = {"build": build, "cable": cable, "rate": rate, "offset": offset,
           "round_trip": round_trip, "minutes": seconds / 60}
    track = {port: re.search(rf"^{port} in TRACK at beat (\d+)", text, re.M) for port in PORTS}
    row["track"] = "/".join(m.group(1) if m else "-" for m in track.values())
    lock = re.search(r"^slave lock read (-?\d+) beats into TRACK", text, re.M)
    row["lock"] = lock.group(1) if lock and int(lock.group(1)) >= 0 else "-"
    row["errors"] = "/".join(
        worst_pair(re.search(rf"^{port} decisions against the \w+ levels over \d+ beats:(.*)$",
                             text, re.M)) for port in PORTS)
    moved = re.search(r"phase_code moved (-?\d+) codes", text)
    row["moved"] = moved.group(1) if moved else "-"

    # The master's sampling phase and the MMSE SNR of the cable there
    seen = master_phase(text)
    if seen:
        row["master"] = f"{seen[0]} {phase_curve(cable, rate)[seen[0]]:.1f}"
    else:
        row["master"] = "-"

    # Link restarts the testbench's PCS made, and acquisition retries where
    # the run prints them
    restarts = len(re.findall(r"^PCS: \w+ restarts", text, re.M))
    retries = re.findall(r"retries\D{0,3}(\d+)", text)
    row["restarts"] = f"{restarts}" + (f"/{retries[-1]}" if retries else "")

    row["check"] = "/".join(checks)
    passed = (returncode == 0 and re.search(r"^PASS ", text, re.M) is not None
              and checks == ["exact", "exact"])
    row["verdict"] = "PASS" if passed else "FAIL"
    # The first error or link restart, whichever came first
    first = re.search(r"^(?:ERROR cycle \d+: (.*)|PCS: (.*), \w+ taken along)$", text, re.M)
    row["reason"] = (first.group(1) or first.group(2)) if first and not passed else ""
    if not passed and not row["reason"]:
        row["reason"] = f"exit {returncode}" if returncode else "trace check"
    row["dir"] = case_dir
    return row


HEADER = (f"{'build':5} {'cable':5} {'rate':>4} {'offset':>6} {'trip':>4} {'TRACK m/s':>15} "
          f"{'lock':>5} {'errors m/s':>10} {'moved':>5} {'master SNR':>10} {'restarts':>8} "
          f"{'trace m/s':>11} {'min':>4} verdict")


def row_text(row):
    return (f"{row['build']:5} {row['cable']:5} {row['rate']:>4} {row['offset']:>6} "
            f"{row['round_trip']:>4} {row['track']:>15} {row['lock']:>5} {row['errors']:>10} "
            f"{row['moved']:>5} {row['master']:>10} {row['restarts']:>8} {row['check']:>11} "
            f"{row['minutes']:4.0f} {row['verdict']}"
            + (f"  ({row['reason']})" if row["reason"] else ""))


def sweep_cases(args):
    offsets = [int(word) for word in args.offsets.split()]
    round_trips = [int(word) for word in args.round_trips.split()]
    if args.product:
        points = [(offset, trip) for offset in offsets for trip in round_trips]
    else:
        points = [(offset, 0) for offset in offsets]
        points += [(0, trip) for trip in round_trips if (0, trip) not in points]
    return [(build, cable, int(rate), offset, trip) for build in args.builds.split()
            for cable in args.cables.split() for rate in args.rates.split()
            for offset, trip in points]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--dfe", required=True)
    parser.add_argument("--thp", required=True)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--offsets", default="-56 -48 -40 -32 -24 -16 -8 0 8 16 24 32 40 48 56 64",
                        help="slave start offsets in codes")
    parser.add_argument("--round-trips", default="0 16 32 48 64 80 96 112",
                        help="fractions of a symbol the round trip leaves, in codes")
    parser.add_argument("--product", action="store_true",
                        help="every offset at every round trip, not the offsets at round trip 0 "
                             "and the round trips at offset 0")
    parser.add_argument("--cables", default="short mid long")
    parser.add_argument("--rates", default="400 200")
    parser.add_argument("--builds", default="dfe thp")
    parser.add_argument("--ppm", type=int, default=0)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--check-jobs", type=int, default=2)
    parser.add_argument("--startup-limit", type=int, default=400000,
                        help="beats within which both ports must reach TRACK, restarts included")
    parser.add_argument("--sim-prefix", default="", help="command put before each simulation")
    args = parser.parse_args()

    cases = sweep_cases(args)
    for case in cases:
        if not 0 <= case[4] < 128:
            parser.error(f"round trip {case[4]} outside 0 to 127 codes")
    print(f"{len(cases)} cases", file=sys.stderr, flush=True)

    # Simulations and model checks run in pools of their own, each case
    # printed once its checks end, then the whole table in order
    checks = []
    with ThreadPoolExecutor(max_workers=args.jobs) as sims, \
            ThreadPoolExecutor(max_workers=args.check_jobs) as checkers:
        for sim in as_completed([sims.submit(run_sim, args, case) for case in cases]):
            check = checkers.submit(check_case, *sim.result())
            check.add_done_callback(
                lambda done: print(row_text(done.result()), file=sys.stderr, flush=True))
            checks.append(check)
        rows = [check.result() for check in checks]
    rows.sort(key=lambda row: (row["build"], row["cable"], -row["rate"], row["round_trip"],
                               row["offset"]))

    # Beats are counted from the first beat, errors are the worst pair's over
    # the last 2,048 TRACK beats, moved is the slave's phase_code in codes,
    # master SNR the master's sampling phase and the cable's MMSE SNR there,
    # restarts those of the link (and the slave's retries where printed), min
    # the simulation's wall-clock minutes
    print(HEADER)
    for row in rows:
        print(row_text(row))
    failed = sum(row["verdict"] != "PASS" for row in rows)
    print(f"{len(rows) - failed} passed, {failed} failed (logs: {args.out}/<case>/sim.log)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
