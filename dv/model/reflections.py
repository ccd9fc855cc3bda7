"""Cable reflections located in the channel model and in echo snapshot packets.

Usage: python3 -m dv.model.reflections TRACE --cable mid --rate 200
"""

import argparse
import sys

import numpy as np

from .cable import CABLE_BY_NAME, generate
from .fixed import sign_extend
from .params import PAIRS, sec
from .trace import TraceError
from .trace import read as read_trace

# A reflection is a local peak of |h| past the hybrid leakage that reaches
# this share of the largest such peak. Each reflection's tail decays
# monotonically, so it adds no peak of its own.
PEAK_SHARE = 0.25
# The hybrid ends at the first tap past its peak below this share of it
HYBRID_SHARE = 0.01
TOLERANCE = 1


def hybrid_end(response):
    magnitude = np.abs(np.asarray(response, dtype=float))
    peak = int(np.argmax(magnitude))
    below = np.nonzero(magnitude[peak:] < HYBRID_SHARE * magnitude[peak])[0]
    return peak + int(below[0]) if len(below) else len(magnitude)


def reflection_peaks(response, start):
    """Taps of the reflection peaks in an echo response, from tap start on."""
    magnitude = np.abs(np.asarray(response, dtype=float))
    tail = magnitude[start:]
    if len(tail) < 3 or tail.max() == 0:
        return []
    floor = PEAK_SHARE * tail.max()
    peaks = []
    for k in range(start + 1, len(magnitude) - 1):
        if magnitude[k] >= floor and magnitude[k] >= magnitude[k - 1] and magnitude[k] > magnitude[k + 1]:
            peaks.append(k)
    return peaks


def estimate(cable, rate, echo_taps, pair=0):
    """NumPy estimate from the channel model: (modeled taps, estimated taps, hybrid end).

    The model is generated at full size, so a modeled tap at or past echo_taps
    shows a reflection the snapshot span cannot hold."""
    model = generate(cable, rate)
    response = model.echo[pair][:echo_taps]
    start = hybrid_end(response)
    return model.reflection_taps, reflection_peaks(response, start), start


def snapshots(trace, echo_taps):
    """Full-span echo snapshots by pair from the trace's m_diag packets (the last one of each pair)."""
    found = {}
    for packet in trace.packets():
        header = packet[0][1] >> 96
        pair, count, first = header >> 28 & 3, header >> 16 & 0x1FF, header & 0x1FF
        if not packet[0][2] or count != echo_taps or len(packet) != 1 + (count + 3) // 4:
            continue
        words = []
        for _, data, _, _, _ in packet[1:]:
            words += [data >> (32 * (3 - s)) & 0xFFFFFFFF for s in range(4)]
        taps = np.zeros(echo_taps, dtype=np.int64)
        for c in range(count):
            taps[(first + c) % echo_taps] = int(sign_extend(words[c], 32))
        found[pair] = taps
    return found


def compare(modeled, estimated, start, snapshot):
    """(snapshot peaks, problems) for one pair."""
    seen = reflection_peaks(snapshot, start)
    problems = []
    if len(estimated) != len(modeled):
        problems.append(f"the estimate finds {len(estimated)} reflections, the model has {len(modeled)}")
    for tap in estimated:
        if not any(abs(tap - peak) <= TOLERANCE for peak in seen):
            problems.append(f"no snapshot peak within {TOLERANCE} tap of estimated tap {tap}")
    for peak in seen:
        if not any(abs(tap - peak) <= TOLERANCE for tap in estimated):
            problems.append(f"snapshot peak at tap {peak} matches no modeled reflection")
    return seen, problems


def main(argv=None):
    parser = argparse.ArgumentParser(description="Locate cable reflections in echo snapshot packets.")
    parser.add_argument("trace")
    parser.add_argument("--cable", default="mid", choices=sorted(CABLE_BY_NAME))
    parser.add_argument("--rate", type=int, default=400, choices=(400, 200))
    args = parser.parse_args(argv)
    try:
        trace = read_trace(args.trace)
    except (OSError, TraceError) as error:
        print(f"ERROR {error}")
        return 2
    echo_taps = trace.params.get("ECHO_TAPS", sec("ECHO_TAPS"))
    spec = CABLE_BY_NAME[args.cable]
    found = snapshots(trace, echo_taps)
    failed = False
    print(f"cable {args.cable}, {args.rate} MBd, {echo_taps} echo taps")
    print("pair  distance  modeled tap  estimate  snapshot peak")
    for pair in range(PAIRS):
        modeled, estimated, start = estimate(args.cable, args.rate, echo_taps, pair)
        # the last tap cannot show a peak
        if max(modeled) >= echo_taps - 1:
            print(f"MISMATCH pair {pair}: a reflection lies outside the {echo_taps}-tap span")
            failed = True
        if pair not in found:
            print(f"MISMATCH pair {pair}: no full-span snapshot packet")
            failed = True
            continue
        seen, problems = compare(modeled, estimated, start, found[pair])
        for index, (distance, _) in enumerate(spec.reflections):
            tap = estimated[index] if index < len(estimated) else None
            near = [p for p in seen if tap is not None and abs(p - tap) <= TOLERANCE]
            shown = str(near[0]) if near else "-"
            print(f"{pair:4d}  {distance:6.1f} m  {modeled[index]:11d}  {tap if tap is not None else '-':>8}  "
                  f"{shown:>13}")
        for problem in problems:
            print(f"MISMATCH pair {pair}: {problem}")
            failed = True
    print("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
