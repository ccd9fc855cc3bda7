"""Full-size start-up acceptance: make startup-acceptance."""

import argparse
import sys
import time
from concurrent.futures import ProcessPoolExecutor

from .params import PAIRS, Build
from .selftest_startup import CABLES, CANCEL_TARGET_DB, RATES, SYMBOLS, TWIN_SNR_SPAN_DB, model_startup, \
    same_schedule, twin_startup

FULL = Build()


def least_squares_bound(cable, rate, symbols):
    """Cancellation bound per pair for the structure over the symbols in which the cancellers adapt,
    and the raw echo over the ADC noise."""
    from .bound import cancellation_bound_db
    from .cable import echo_to_noise_db, generate

    model = generate(cable, rate)
    return cancellation_bound_db(model, symbols, FULL.echo_taps, FULL.next_taps), echo_to_noise_db(model)


def job(kind, cable, rate, symbols):
    started = time.monotonic()
    if kind == "model":
        result = model_startup(cable, rate, build=FULL, symbols=symbols, master=True, open_checks=False)
    else:
        result = twin_startup(cable, rate, build=FULL, symbols=symbols, master=True)
        result["least_squares"], result["echo_to_noise"] = least_squares_bound(cable, rate, result["cancel_symbols"])
    result["seconds"] = time.monotonic() - started
    return result


def figure(value, width=6):
    return f"{'--':>{width}s}" if value is None else f"{value:{width}.2f}"


def judge(cable, rate, model, twin, symbols):
    name = f"{cable} {rate} MBd"
    misses = []
    if model["track"] is None or model["track"] >= symbols:
        misses.append(f"{name}: TRACK not reached within {symbols} symbols, states "
                      f"{[s for _, s in model['timeline']]}")
    if model["retrain"]:
        rate_restart = twin["init_entries"][1:]
        if model["retrain"] != rate_restart:
            misses.append(f"{name}: retrain_req in cycles {model['retrain'][:6]}")
    if model["track"] is not None and not same_schedule(model, twin):
        misses.append(f"{name}: the model's state and gear timeline differs from the twin's")
    for p in range(PAIRS):
        if model["cancel"][p] < CANCEL_TARGET_DB:
            misses.append(f"{name} pair {p}: cancellation {model['cancel'][p]:.2f} dB, target {CANCEL_TARGET_DB:.0f} dB")
        if abs(model["snr"][p] - twin["snr"][p]) > TWIN_SNR_SPAN_DB:
            misses.append(f"{name} pair {p}: SNR {model['snr'][p]:.2f} dB against {twin['snr'][p]:.2f} dB in the twin")
    return misses


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=6)
    parser.add_argument("--symbols", type=int, default=SYMBOLS)
    parser.add_argument("--cables", nargs="+", default=list(CABLES))
    parser.add_argument("--rates", nargs="+", type=int, default=list(RATES))
    args = parser.parse_args(argv)
    out = sys.stdout

    cases = [(cable, rate) for cable in args.cables for rate in args.rates]
    results = {}
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        futures = {(kind, cable, rate): pool.submit(job, kind, cable, rate, args.symbols)
                   for kind in ("model", "twin") for cable, rate in cases}
        for key, future in futures.items():
            results[key] = future.result()

    print(f"start-up from reset at full size ({FULL.echo_taps} echo and {FULL.next_taps} NEXT taps), master, "
          f"{args.symbols} symbols, nothing written but CTRL.MASTER and CTRL.RATE", file=out)
    print("cancellation: echo plus NEXT left by the live coefficients against raw echo power, both from the true "
          "responses; bound: least squares for the structure", file=out)
    print("SNR over the last 4,000 decisions; errors: decisions from TRACK entry on that miss the far end", file=out)
    print(f"{'cable':6s} {'rate':>4s} {'pair':>4s} | {'cancel':>6s} {'twin':>6s} {'bound':>6s} | "
          f"{'SNR':>6s} {'twin':>6s} {'MMSE':>6s} | {'errors':>6s} {'twin':>6s} | {'TRACK':>7s}", file=out)
    misses = []
    for cable, rate in cases:
        model, twin = results[("model", cable, rate)], results[("twin", cable, rate)]
        bound = twin["least_squares"]
        print(f"{cable} {rate} MBd: raw echo {twin['echo_to_noise']:.1f} dB above the ADC noise, cancellers adapt "
              f"in {twin['cancel_symbols']} symbols", file=out)
        for p in range(PAIRS):
            print(f"{cable:6s} {rate:4d} {p:4d} | {figure(model['cancel'][p])} {figure(twin['cancel'][p])} "
                  f"{figure(bound[p])} | {figure(model['snr'][p])} "
                  f"{figure(twin['snr'][p])} {figure(twin['bound'][p])} | {str(model['track_errors'][p]):>6s} "
                  f"{str(twin['track_errors'][p]):>6s} | {str(model['track']):>7s}", file=out)
        misses += judge(cable, rate, model, twin, args.symbols)
    for (kind, cable, rate), result in results.items():
        print(f"{kind} {cable} {rate} MBd: {result['seconds']:.0f} s, "
              f"{args.symbols / result['seconds']:.0f} symbols per second", file=out)
    for miss in misses:
        print(f"MISS {miss}", file=out)
    print("FAIL startup-acceptance" if misses else "PASS startup-acceptance", file=out)
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
