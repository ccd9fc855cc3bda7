"""MMSE SNR at the phase where the master of a linked run samples the slave.

Usage: python3 dv/tb/link_phase_snr.py [--expect worst|between] LOG...
       python3 dv/tb/link_phase_snr.py --curve CABLE RATE
"""

import argparse
import re
import sys
from functools import lru_cache
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.model.cable import PHASES, generate  # noqa: E402
from dv.model.mmse import solve  # noqa: E402

MASTER_PHASE = re.compile(
    r"^master samples the slave at phase (\d+) of the (\w+) cable at (\d+) MBd, round trip (\d+)", re.M)


@lru_cache(maxsize=None)
def phase_curve(cable, rate):
    """Worst pair's MMSE SNR in dB at every phase of the cable's grid."""
    model = generate(cable, rate)
    return tuple(solve(model, phase).snr_db for phase in range(PHASES))


def master_phase(text):
    """(phase, cable, rate, round trip codes) from a run's output, or None."""
    found = MASTER_PHASE.search(text)
    if not found:
        return None
    return int(found.group(1)), found.group(2), int(found.group(3)), int(found.group(4))


# A run whose master lands further than this from the SNR it was chosen for
# tests another phase than its name says
EXPECT_SPAN_DB = 0.5


def report(text, expect=None):
    """(line, failure) for a run's output, or None if it printed no phase."""
    seen = master_phase(text)
    if seen is None:
        return None
    phase, cable, rate, round_trip = seen
    curve = phase_curve(cable, rate)
    best = max(range(PHASES), key=curve.__getitem__)
    worst = min(range(PHASES), key=curve.__getitem__)
    line = (f"master at phase {phase} (round trip {round_trip} codes): MMSE SNR {curve[phase]:.1f} dB, "
            f"{cable} cable at {rate} MBd best {curve[best]:.1f} dB at phase {best}, "
            f"worst {curve[worst]:.1f} dB at phase {worst}")
    failure = None
    if expect is not None:
        # Halfway is taken in dB
        target = curve[worst] if expect == "worst" else (curve[best] + curve[worst]) / 2
        if abs(curve[phase] - target) > EXPECT_SPAN_DB:
            what = "the worst phase" if expect == "worst" else "halfway between worst and best"
            failure = f"master SNR {curve[phase]:.1f} dB, more than {EXPECT_SPAN_DB} dB from {what} ({target:.1f} dB)"
    return line, failure


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("logs", nargs="*")
    parser.add_argument("--curve", nargs=2, metavar=("CABLE", "RATE"))
    parser.add_argument("--expect", choices=("worst", "between"),
                        help="fail unless the master samples at the worst phase in SNR, or halfway "
                             "between the worst and the best")
    args = parser.parse_args()

    if args.curve:
        curve = phase_curve(args.curve[0], int(args.curve[1]))
        for phase, snr in enumerate(curve):
            print(f"{phase:3d} {snr:5.1f}")
        return 0

    # A run that never reached its TRACK checks prints no phase, which fails
    if not args.logs:
        parser.error("no log given")
    status = 0
    for log in args.logs:
        result = report(Path(log).read_text(errors="replace"), args.expect)
        if result is None:
            print(f"{log}: no master sampling phase printed")
            status = 1
            continue
        line, failure = result
        print(line)
        if failure:
            print(f"FAIL {log}: {failure}")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
