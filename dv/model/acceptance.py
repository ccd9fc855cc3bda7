"""Full-size start-up acceptance: make startup-acceptance."""

import argparse
import sys
import time
from concurrent.futures import ProcessPoolExecutor

from .float_model import StepRule
from .params import PAIRS, Build
from .selftest_startup import CABLES, CANCEL_TARGET_DB, RATES, SYMBOLS, TWIN_SNR_SPAN_DB, model_startup, \
    reset_settings, same_schedule, twin_startup
from .rule_values import RULE_FFE_INIT, RULE_GAIN_GEARS, RULE_OFFSET, RULE_REGISTERS, RULE_W_CAP

FULL = Build()


def least_squares_bound(cable, rate, symbols):
    """Cancellation bound per pair for the structure over the symbols in which the cancellers adapt,
    and the raw echo over the ADC noise."""
    from .bound import cancellation_bound_db
    from .cable import echo_to_noise_db, generate

    model = generate(cable, rate)
    return cancellation_bound_db(model, symbols, FULL.echo_taps, FULL.next_taps), echo_to_noise_db(model)


# The canceller step rule the twins run, and the start-up registers beside it
EXACT_RULE = StepRule()
GEARED_RULE = StepRule(geared=True, offset=RULE_OFFSET, w_cap=RULE_W_CAP)


def rule_settings():
    return reset_settings().with_values(**RULE_REGISTERS)


def job(kind, cable, rate, symbols):
    started = time.monotonic()
    if kind == "model":
        result = model_startup(cable, rate, build=FULL, symbols=symbols, master=True, open_checks=False)
    elif kind == "twin":
        result = twin_startup(cable, rate, build=FULL, symbols=symbols, master=True)
        result["least_squares"], result["echo_to_noise"] = least_squares_bound(cable, rate, result["cancel_symbols"])
    else:
        rule = EXACT_RULE if kind == "exact" else GEARED_RULE
        result = twin_startup(cable, rate, build=FULL, symbols=symbols, master=True, settings=rule_settings(),
                              rule=rule, gain_gears=RULE_GAIN_GEARS, ffe_init=RULE_FFE_INIT, bound=False)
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


def main(argv=None, computed=None):
    """computed may hold results of earlier jobs by (kind, cable, rate), which are not run again."""
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=6)
    parser.add_argument("--symbols", type=int, default=SYMBOLS)
    parser.add_argument("--cables", nargs="+", default=list(CABLES))
    parser.add_argument("--rates", nargs="+", type=int, default=list(RATES))
    args = parser.parse_args(argv)
    out = sys.stdout

    cases = [(cable, rate) for cable in args.cables for rate in args.rates]
    kinds = ("model", "twin", "exact", "geared")
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        results = dict(computed or {})
        futures = {(kind, cable, rate): pool.submit(job, kind, cable, rate, args.symbols)
                   for kind in kinds for cable, rate in cases if (kind, cable, rate) not in results}
        for key, future in futures.items():
            results[key] = future.result()

    rule = rule_settings()
    print(f"start-up from reset at full size ({FULL.echo_taps} echo and {FULL.next_taps} NEXT taps), master, "
          f"{args.symbols} symbols, nothing written but CTRL.MASTER and CTRL.RATE", file=out)
    print("cancellation: echo plus NEXT left by the live coefficients against raw echo power, both from the true "
          "responses; model: the bit-accurate model at reset values; twin: the float twin with the step table alone",
          file=out)
    print(f"exact: the twin with the exact step rule; geared: the twin with the quarter-bit rule, offsets "
          f"{RULE_OFFSET[0]} and {RULE_OFFSET[1]}, W cap {RULE_W_CAP:g}; both with {RULE_GAIN_GEARS} gain gears, "
          f"CANCEL_LEN {rule.cancel_len}, EQUALIZE_LEN {rule.equalize_len}, GEAR_LEN {rule.gear_len}", file=out)
    print("bound: weighted least squares for the structure over the symbols adapted so far, with the ADC noise in "
          "CANCEL and the exact twin's filtered slicer error referred to the canceller input afterwards", file=out)
    print("SNR over the last 4,000 decisions; errors: decisions from TRACK entry on that miss the far end", file=out)
    phases = ("end of CANCEL", "end of EQUALIZE", f"{args.symbols} symbols")
    misses = []
    for cable, rate in cases:
        model, twin = results[("model", cable, rate)], results[("twin", cable, rate)]
        exact, geared = results[("exact", cable, rate)], results[("geared", cable, rate)]
        print(f"{cable} {rate} MBd: raw echo {twin['echo_to_noise']:.1f} dB above the ADC noise, table cancellers "
              f"adapt in {twin['cancel_symbols']} symbols, bound over them at the ADC noise "
              + " ".join(figure(b, 5) for b in twin["least_squares"]) + " dB", file=out)
        print(f"{'':16s}" + "".join(f"| {name:^27s} " for name in phases) + "|", file=out)
        print(f"{'cable':6s} {'rate':>4s} {'pair':>4s} "
              + "".join(f"| {'twin':>6s} {'exact':>6s} {'geared':>6s} {'bound':>6s} " for _ in phases[:2])
              + f"| {'model':>6s} {'twin':>6s} {'exact':>6s} {'geared':>6s} {'bound':>6s} "
              f"| {'SNR':>6s} {'twin':>6s} {'exact':>6s} {'geared':>6s} {'MMSE':>6s} "
              f"| {'errors':>6s} {'twin':>6s} {'exact':>6s} | {'TRACK':>7s}", file=out)
        for p in range(PAIRS):
            row = f"{cable:6s} {rate:4d} {p:4d} "
            for phase in range(2):
                row += (f"| {figure(twin['phase_cancel'][phase][p])} {figure(exact['phase_cancel'][phase][p])} "
                        f"{figure(geared['phase_cancel'][phase][p])} {figure(exact['phase_bound'][phase][p])} ")
            row += (f"| {figure(model['cancel'][p])} {figure(twin['cancel'][p])} {figure(exact['cancel'][p])} "
                    f"{figure(geared['cancel'][p])} {figure(exact['phase_bound'][2][p])} "
                    f"| {figure(model['snr'][p])} {figure(twin['snr'][p])} {figure(exact['snr'][p])} "
                    f"{figure(geared['snr'][p])} {figure(twin['bound'][p])} "
                    f"| {str(model['track_errors'][p]):>6s} {str(twin['track_errors'][p]):>6s} "
                    f"{str(exact['track_errors'][p]):>6s} | {str(model['track']):>7s}")
            print(row, file=out)
        print(f"{cable} {rate} MBd: W at the ends of CANCEL and EQUALIZE and at {args.symbols} symbols, exact / "
              "geared, 1/LSB^2 over every update of the pair: " + "; ".join(
                  " ".join(f"{exact['rule_weight'][k][p]:.3g}/{geared['rule_weight'][k][p]:.3g}" for k in range(3))
                  for p in range(PAIRS)), file=out)
        print(f"{cable} {rate} MBd: raw over residual power at the end of CANCEL, exact twin from cold: "
              + " ".join(figure(v, 5) for v in exact["cancel_check_db"]) + " dB", file=out)
        # The geared twin is the float twin of the structure the reset values run
        misses += judge(cable, rate, model, geared, args.symbols)
        for p in range(PAIRS):
            if exact["cancel"][p] < CANCEL_TARGET_DB:
                print(f"{cable} {rate} MBd pair {p}: the exact-rule twin reaches {exact['cancel'][p]:.2f} dB, "
                      f"bound {exact['phase_bound'][2][p]:.2f} dB, the structure's limit for this case", file=out)
    for (kind, cable, rate), result in results.items():
        print(f"{kind} {cable} {rate} MBd: {result['seconds']:.0f} s, "
              f"{args.symbols / result['seconds']:.0f} symbols per second", file=out)
    for miss in misses:
        print(f"MISS {miss}", file=out)
    print("FAIL startup-acceptance" if misses else "PASS startup-acceptance", file=out)
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
