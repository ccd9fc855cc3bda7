"""Replays a THP trace through a model whose FEXT takes the folded level a instead of u.

A run that really exercises the unfolded decisions must fail against that
model, so the exit code is 0 only when this model finds a mismatch.
"""

import argparse
import io
import sys

from . import adapt
from .check import TraceError, build_from, check, read_trace
from .sec_model import slice_modulo_one


def slice_folded(z, pam2=False):
    index, soft, error, _ = slice_modulo_one(z, pam2)
    return index, soft, error, 2 * index - 15


# Where a decision is taken from the design, the checker trusts its feedback
# only if the soft values agree, which a wrong FEXT term would seldom allow.
# We trust the design's level here, so the wrong model keeps predicting and
# its first wrong value is reported.
slice_checked = adapt.SegmentEngine._slice


def slice_trusting(self, b, cycle):
    slice_checked(self, b, cycle)
    n = b - self.pre
    if 0 <= n < self.decisions:
        self.hat_ok[self.pad + n] = not self.y_bad[self.pad + n]


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("trace")
    args = parser.parse_args(argv)
    try:
        trace = read_trace(args.trace)
    except (OSError, TraceError) as error:
        print(f"ERROR {error}")
        return 2
    build = build_from(trace, argparse.Namespace())
    if not build.thp:
        print("ERROR not a THP build trace")
        return 2
    adapt.slice_modulo_one = slice_folded
    adapt.SegmentEngine._slice = slice_trusting
    report = io.StringIO()
    passed, _ = check(trace, build, out=report)
    first = next((line for line in report.getvalue().splitlines() if line.startswith("MISMATCH")), None)
    if passed:
        print("FAIL the trace also matches a model that feeds folded levels to FEXT")
        return 1
    print(f"PASS folded FEXT feedback is caught: {first}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
