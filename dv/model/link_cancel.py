"""Cancellation of the echo and NEXT sets read back from the linked ports: make startup-rtl-full."""

import argparse
import sys

import numpy as np

from .params import PAIRS, PATHS, sec
from .selftest_startup import CANCEL_TARGET_DB, cancellation_db


def load(path):
    """Header and per-port echo and NEXT coefficients of a read-back file.

    Every word must be there exactly once, because a missing word would read
    as a zero tap and understate the cancellation."""
    header, words = {}, {}
    with open(path) as lines:
        for line in lines:
            fields = line.split()
            if fields[0] in ("cable", "taps", "beats"):
                header[fields[0]] = fields[1:]
                continue
            port, kind, row, tap, value = fields
            key = (port, kind, int(row), int(tap))
            if key in words:
                raise ValueError(f"{path}: {port} {kind} {row} {tap} read twice")
            words[key] = int(value)
    for name in ("cable", "taps", "beats"):
        if name not in header:
            raise ValueError(f"{path}: no {name} line")

    echo_taps, next_taps = (int(v) for v in header["taps"])
    scale = 2.0 ** sec("CANCEL_FRAC")
    ports = {}
    for port in sorted({key[0] for key in words}):
        echo = np.zeros((PAIRS, echo_taps))
        nxt = np.zeros((PATHS, next_taps))
        for kind, array in (("echo", echo), ("next", nxt)):
            for row in range(array.shape[0]):
                for tap in range(array.shape[1]):
                    key = (port, kind, row, tap)
                    if key not in words:
                        raise ValueError(f"{path}: {port} {kind} {row} {tap} missing")
                    array[row, tap] = words.pop(key) / scale
        ports[port] = (echo, nxt)
    if words:
        raise ValueError(f"{path}: {len(words)} words outside the taps of the header")
    return header, ports


def main(argv=None):
    from .cable import generate

    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("path", help="read-back file the link testbench wrote with +coef_file")
    args = parser.parse_args(argv)

    header, ports = load(args.path)
    cable, rate = header["cable"][0], int(header["cable"][1])
    track, read_start, read_end = (int(v) for v in header["beats"])
    if "master" not in ports:
        print(f"{args.path}: no master coefficients")
        return 1

    model = generate(cable, rate)
    print(f"{cable} cable, {rate} MBd: master in TRACK at beat {track}, live sets read from beat {read_start} "
          f"to {read_end} ({read_start - track} to {read_end - track} beats into TRACK)")
    print("cancellation: echo plus NEXT left by the read-back coefficients against raw echo power, both from the "
          "true responses of the cable model")
    misses = []
    for port, (echo, nxt) in ports.items():
        figures = cancellation_db(model, echo, nxt)
        print(f"{port:6s} " + " ".join(f"pair {p}: {v:.2f} dB" for p, v in enumerate(figures)))
        misses += [f"{port} pair {p}: {v:.2f} dB" for p, v in enumerate(figures) if v < CANCEL_TARGET_DB]
    if misses:
        print(f"FAIL: below the {CANCEL_TARGET_DB:.0f} dB target: " + ", ".join(misses))
        return 1
    print(f"PASS: every pair at or above {CANCEL_TARGET_DB:.0f} dB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
