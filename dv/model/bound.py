"""Least-squares bound on echo and NEXT cancellation for the canceller structure.

Run as python3 -m dv.model.bound [--cancel-symbols K] to print it for the
three cables at both rates, full size.
"""

import argparse
import sys

import numpy as np

from .cable import CABLES, RATES, RESPONSE_SHIFT, SYMBOL_VARIANCE, echo_to_noise_db, generate, quantized
from .params import PAIRS, Build, sec

# Each canceller tap is updated on one error in eight
UPDATE_SHARE = 1.0 / sec("UPDATE_GROUPS")
# Echo and NEXT coefficient LSB, Q7.11 in trimmed-sample units
COEF_LSB = 2.0 ** -11


def cancellation_bound_db(model, cancel_symbols, echo_taps, next_taps):
    """Best cancellation per pair that the structure allows, in dB below raw echo.

    A least-squares fit of N taps from K residual samples with noise variance
    s2 and white symbols leaves an error power of N * s2 / K. Every tap here
    sees only one residual in eight, so K is cut to K / 8. The tap error of
    rounding the coefficient to 18 bits adds N * a2 * lsb^2 / 12, and the echo
    and NEXT energy past the spans stays whole.
    """
    taps = echo_taps + 3 * next_taps
    effective = cancel_symbols * UPDATE_SHARE
    true_echo = quantized(model.echo) / 2.0 ** RESPONSE_SHIFT
    true_next = quantized(model.next) / 2.0 ** RESPONSE_SHIFT
    result = []
    for p in range(PAIRS):
        raw = SYMBOL_VARIANCE * np.sum(true_echo[p] ** 2)
        tail = np.sum(true_echo[p, echo_taps:] ** 2)
        tail += sum(np.sum(true_next[3 * p + s, next_taps:] ** 2) for s in range(3))
        floor = (taps * model.noise_variance / effective
                 + taps * SYMBOL_VARIANCE * COEF_LSB ** 2 / 12.0
                 + SYMBOL_VARIANCE * tail)
        result.append(10 * np.log10(raw / floor))
    return result


def weighted_bound_db(model, weight, echo_taps, next_taps):
    """Cancellation bound per pair after updates whose error powers sum to weight.

    weight holds, per pair, the sum of 1 / sigma^2 over the updates of one tap,
    sigma^2 the power of the error the cancellers saw in that update, referred
    to the canceller input. Weighted least squares then leaves N / weight of
    tap error power, and the rounding and the energy past the spans are as in
    cancellation_bound_db."""
    taps = echo_taps + 3 * next_taps
    true_echo = quantized(model.echo) / 2.0 ** RESPONSE_SHIFT
    true_next = quantized(model.next) / 2.0 ** RESPONSE_SHIFT
    result = []
    for p in range(PAIRS):
        raw = SYMBOL_VARIANCE * np.sum(true_echo[p] ** 2)
        tail = np.sum(true_echo[p, echo_taps:] ** 2)
        tail += sum(np.sum(true_next[3 * p + s, next_taps:] ** 2) for s in range(3))
        floor = (taps / max(weight[p], 1e-30)
                 + taps * SYMBOL_VARIANCE * COEF_LSB ** 2 / 12.0
                 + SYMBOL_VARIANCE * tail)
        result.append(10 * np.log10(raw / floor))
    return result


def main(argv=None):
    parser = argparse.ArgumentParser(description="Print the least-squares cancellation bound.")
    parser.add_argument("--cancel-symbols", type=int, default=None,
                        help="symbols in which the cancellers adapt (CANCEL_LEN after reset)")
    args = parser.parse_args(argv)
    build = Build()
    symbols = args.cancel_symbols
    if symbols is None:
        from .regs import RegisterFile

        regs = RegisterFile(build)
        regs.reset()
        symbols = regs.words[sec("REG_CANCEL_LEN")]
    for spec in CABLES:
        for rate in RATES:
            model = generate(spec.name, rate)
            bound = cancellation_bound_db(model, symbols, build.echo_taps, build.next_taps)
            print(f"{spec.name:5} {rate} MBd: raw echo {echo_to_noise_db(model):5.1f} dB above the ADC noise, "
                  f"bound over {symbols} symbols " + " ".join(f"{b:5.1f}" for b in bound) + " dB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
