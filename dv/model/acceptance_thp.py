"""Full-size start-up acceptance of the THP build: make startup-acceptance-thp."""

import argparse
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

from .params import PAIRS, Build, sec
from .selftest_startup import (CABLES, CANCEL_TARGET_DB, INIT_ENTRY, RATE_RESTART, RATES, SYMBOLS,
                               TWIN_SNR_SPAN_DB, beat_cycles, canceller_symbols, cancellation_db, pair_snr,
                               reset_settings, same_schedule, schedule_function, snr_window, symbol_errors,
                               track_errors, track_symbol)
from .sequencer import CANCEL, EQUALIZE, EXCHANGE, IDLE, INIT, QUIET, STEP_ROW, TRACK

FULL = Build(thp=1)
CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"
THP_TAPS = sec("THP_TAPS")
GUARD = sec("GUARD_W")
COEF_MASK = (1 << sec("COEF_W")) - 1
EXCHANGE_LEN = sec("EXCHANGE_LEN_RESET")
# Software's exchange writes start this many beats into EXCHANGE
EXCHANGE_WRITES_AT = 64


def phase_starts(build, settings, exchange):
    """First beat of each phase of a master start-up that passes every check."""
    init = sec("INIT_BEATS") + build.flush
    cancel = settings.cancel_len
    equalize = init + 2 * cancel
    return dict(cancel=init, quiet=init + cancel, equalize=equalize, exchange=equalize + settings.equalize_len,
                track=equalize + settings.equalize_len + exchange)


def thp_schedule(build, settings, exchange, beats, init_at):
    """(state, gear) change points of the THP master start-up, EXCHANGE between EQUALIZE and TRACK."""
    starts = phase_starts(build, settings, exchange)
    order = [(INIT, 0), (CANCEL, starts["cancel"]), (QUIET, starts["quiet"]), (EQUALIZE, starts["equalize"]),
             (EXCHANGE, starts["exchange"]), (TRACK, starts["track"])]
    ends = [first for _, first in order[1:]] + [len(beats)]
    states = [(0, IDLE), (init_at, INIT)]
    gears = [(0, 0)]
    for (state, first), stop in zip(order, ends):
        if first >= len(beats):
            break
        if state != INIT:
            states.append((int(beats[first - 1]) + 1, state))
            gears.append((int(beats[first - 1]) + 1, 0))
        row = STEP_ROW.get(state)
        gear_len = settings.gear_len[row] if row is not None else 0
        limit = stop - first + (state == TRACK)
        if gear_len:
            for gear in range(1, 8):
                start = gear_len * ((1 << gear) - 1)
                if start < limit:
                    gears.append((int(beats[first + start - 1]) + 1, gear))
    return states, gears


def read_partner(path):
    """The partner's precoder set (Q4.14 codes by pair and tap) from a partner_thp case."""
    taps = np.zeros((PAIRS, THP_TAPS), dtype=np.int64)
    for line in Path(path).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            pair, tap, code = (int(word) for word in line.split())
            taps[pair, tap - 1] = code
    return taps


def precode_from(codes, levels, taps, start):
    """Line codes (Q5.5) with every beat from start precoded by taps, the codes before it as history."""
    from .sec_model import precode

    out = codes.copy()
    for q in range(PAIRS):
        history = np.zeros(len(out) + THP_TAPS, dtype=np.int64)
        history[THP_TAPS:] = out[:, q]
        for m in range(start, len(out)):
            value = precode(levels[m, q], taps[q], history[THP_TAPS + m - 1::-1])
            out[m, q] = value
            history[THP_TAPS + m] = value
    return out


def simulate_codes(model, far, line, noise=None, seed=1):
    """cable.simulate on line values already in Q5.5 codes."""
    from .cable import ADC_NOISE, RESPONSE_SHIFT, ROUND_TRIP, quantized
    from .params import AGGRESSORS

    noise = ADC_NOISE if noise is None else noise
    count = far.shape[0]
    il, fext = quantized(model.il), quantized(model.fext)
    echo, nxt = quantized(model.echo), quantized(model.next)
    delayed = np.zeros_like(line)
    delayed[ROUND_TRIP:] = line[:count - ROUND_TRIP]
    analog = np.zeros((count, PAIRS), dtype=np.int64)
    for p in range(PAIRS):
        total = np.convolve(far[:, p], il[p, 0])[:count]
        total += np.convolve(delayed[:, p], echo[p])[:count]
        for s, q in enumerate(AGGRESSORS[p]):
            total += np.convolve(far[:, q], fext[3 * p + s, 0])[:count]
            total += np.convolve(delayed[:, q], nxt[3 * p + s])[:count]
        analog[:, p] = total
    shift = RESPONSE_SHIFT + sec("TXDAC_FRAC")
    code = (analog + (1 << (shift - 1))) >> shift
    if noise:
        code += np.random.default_rng(seed).integers(-noise, noise + 1, size=code.shape)
    top = (1 << (sec("SAMPLE_W") - 1)) - 1
    return np.clip(code, -top - 1, top)


def line_signals(model, count, build, settings, partner, ours, seed=5):
    """ADC samples, our symbols, our line codes and the far-end levels.

    The partner follows our timeline. It sends PAM2 through EQUALIZE and
    EXCHANGE and precodes with ours (our training feedback set) from TRACK, and
    our own precoder carries partner from TRACK."""
    from .sec_model import level

    frac = sec("TXDAC_FRAC")
    starts = phase_starts(build, settings, EXCHANGE_LEN)
    cancel, track = settings.cancel_len, starts["track"]
    rng = np.random.default_rng(seed)
    txsym = rng.integers(0, 16, (count, PAIRS))
    far = rng.integers(0, 16, (count, PAIRS))

    sent = level(far)
    sent[:starts["cancel"]] = 0
    sent[starts["cancel"]:starts["cancel"] + cancel] = 0
    sent[starts["equalize"]:track] = np.where(far[starts["equalize"]:track] >= 8, 9, -9)
    far_codes = precode_from(sent << frac, sent, ours, min(track, count))

    levels = level(txsym)
    levels[starts["quiet"]:starts["quiet"] + cancel] = 0
    line_codes = precode_from(levels << frac, levels, partner, min(track, count))
    x = simulate_codes(model, far_codes, line_codes)
    return x, txsym, line_codes, sent, starts


def model_trace(build, beats, x, txsym, rate, exchange_at=None, partner=None):
    from .selftest_adapt import add_beats, add_writes, ctrl_word, new_trace

    trace = new_trace(build)
    add_writes(trace, 3, [(sec("REG_CTRL"), ctrl_word(MASTER=True, RATE=rate == 200))])
    if exchange_at is not None:
        from .coef import encode

        items = [(sec("SHADOW_BASE") | encode(build, "thp", p, k), int(partner[p, k]) & COEF_MASK)
                 for p in range(PAIRS) for k in range(THP_TAPS)]
        items += [(sec("REG_CMD"), 1 << sec("CMD_ARM")), (sec("REG_LINK"), 1)]
        add_writes(trace, exchange_at, items)
    add_beats(trace, beats, x, txsym)
    trace.end = int(beats[-1]) + 20
    return trace


def replay(trace, build):
    from .check import Run

    run = Run(trace, build)
    run.replay()
    run.expected()
    return run


def training_set(run):
    """Our training feedback set as software reads it (Q4.14 codes by pair and tap)."""
    known = run.live.known["tfb"]
    if not known.all():
        raise RuntimeError("the training feedback set is not known at the end of EXCHANGE")
    codes = (run.live.values["tfb"].T >> GUARD) & COEF_MASK
    return np.where(codes >> (sec("COEF_W") - 1), codes - (1 << sec("COEF_W")), codes)


def prepare(cable, rate, symbols):
    from .cable import generate

    model = generate(cable, rate, echo_taps=FULL.echo_taps, next_taps=FULL.next_taps)
    return model, beat_cycles(rate, symbols), read_partner(CASES / f"partner_thp_{cable}_{rate}.txt")


def first_pass(cable, rate, symbols):
    """The start-up through the model into EXCHANGE, for the set the partner loads."""
    started = time.monotonic()
    settings = reset_settings(thp=True)
    model, beats, partner = prepare(cable, rate, symbols)
    starts = phase_starts(FULL, settings, EXCHANGE_LEN)
    stop = starts["exchange"] + EXCHANGE_WRITES_AT
    zero = np.zeros((PAIRS, THP_TAPS), dtype=np.int64)
    x, txsym, _, _, _ = line_signals(model, symbols, FULL, settings, partner, zero)
    run = replay(model_trace(FULL, beats[:stop], x[:stop], txsym[:stop], rate), FULL)
    return dict(ours=training_set(run), prefix=x[:starts["track"]], seconds=time.monotonic() - started)


def model_job(cable, rate, symbols, ours, prefix):
    started = time.monotonic()
    settings = reset_settings(thp=True)
    model, beats, partner = prepare(cable, rate, symbols)
    x, txsym, _, sent, starts = line_signals(model, symbols, FULL, settings, partner, ours)
    if not np.array_equal(x[:len(prefix)], prefix):
        raise RuntimeError(f"{cable} {rate} MBd: the samples before TRACK differ from the first pass")
    exchange_at = int(beats[starts["exchange"] + EXCHANGE_WRITES_AT])
    run = replay(model_trace(FULL, beats, x, txsym, rate, exchange_at, partner), FULL)
    engine = run.engines[0]

    scale = 2.0 ** sec("CANCEL_FRAC")
    echo = (run.live.values["echo"].T >> GUARD) / scale
    nxt = (run.live.values["next"].T >> GUARD) / scale
    errors = engine.error[engine.pad:engine.pad + engine.decisions] / 256.0
    track = track_symbol(engine.timeline, beats)
    levels = 2 * engine.index - 15
    return dict(timeline=engine.timeline, gears=engine.gears, init_entries=engine.init_entries,
                retrain=list(engine.retrain), cancel=cancellation_db(model, echo, nxt),
                snr=pair_snr(errors[snr_window(FULL, symbols)]),
                symbol_errors=symbol_errors(levels, sent, FULL, symbols),
                track=track, track_errors=track_errors(levels, sent, track),
                frozen=bool(np.array_equal(training_set(run), ours)),
                seconds=time.monotonic() - started)


def run_twin(cable, rate, symbols, ours, stop=None, rule=None, settings=None, gain_gears=0, ffe_init=None):
    """The same start-up through the float twin, on the schedule the sequencer
    follows when every check passes, to beat stop or to the end, with the
    step table or a step rule for the cancellers."""
    from .float_thp import ThpTwin

    settings = settings or reset_settings(thp=True)
    model, beats, partner = prepare(cable, rate, symbols)
    x, _, line_codes, sent, _ = line_signals(model, symbols, FULL, settings, partner, ours)
    stop = stop or symbols
    init_entries = [INIT_ENTRY] if rate == 400 else [INIT_ENTRY, RATE_RESTART]
    states, gears = thp_schedule(FULL, settings, EXCHANGE_LEN, beats, INIT_ENTRY)
    twin = ThpTwin(FULL, settings.step_table(), schedule_function(states, gears), filtered=True, master=True,
                   rule=rule, gain_gears=gain_gears, noise_variance=model.noise_variance, ffe_init=ffe_init)
    starts = phase_starts(FULL, settings, EXCHANGE_LEN)
    error, _ = twin.run(x[:stop], line_codes[:stop] / 2.0 ** sec("TXDAC_FRAC"), beats[:stop], init_entries,
                        [starts["quiet"], starts["track"]])
    return twin, error, model, beats, sent, states, gears, init_entries


def rule_job(kind, cable, rate, symbols):
    """Both passes of the twin with the exact or the geared step rule and the rule's registers."""
    from .acceptance import EXACT_RULE, GEARED_RULE
    from .bound import weighted_bound_db
    from .selftest_startup import check_ratio_db
    from .rule_values import RULE_FFE_INIT, RULE_GAIN_GEARS, RULE_REGISTERS

    started = time.monotonic()
    rule = EXACT_RULE if kind == "exact" else GEARED_RULE
    settings = reset_settings(thp=True).with_values(**RULE_REGISTERS)
    options = dict(rule=rule, settings=settings, gain_gears=RULE_GAIN_GEARS, ffe_init=RULE_FFE_INIT)
    starts = phase_starts(FULL, settings, EXCHANGE_LEN)
    zero = np.zeros((PAIRS, THP_TAPS), dtype=np.int64)
    first = run_twin(cable, rate, symbols, zero, starts["exchange"] + EXCHANGE_WRITES_AT, **options)[0]
    limit = 1 << (sec("COEF_W") - 1)
    ours = np.clip(np.round(first.coefficients.dfe * (1 << sec("FB_COEF_FRAC"))), -limit, limit - 1)
    twin, error, model, beats, sent, states, gears, init_entries = run_twin(cable, rate, symbols,
                                                                            ours.astype(np.int64), **options)
    ends = [starts["quiet"], starts["track"]]
    track = track_symbol(states, beats)
    weights = [twin.bound_weight.get(b) for b in ends] + [twin.bound_weight["end"]]
    return dict(cancel=cancellation_db(model, twin.coefficients.echo, twin.coefficients.next),
                phase_cancel=[cancellation_db(model, *twin.snapshots[b]) if b in twin.snapshots else None
                              for b in ends],
                phase_bound=[None if w is None else weighted_bound_db(model, w, FULL.echo_taps, FULL.next_taps)
                             for w in weights],
                rule_weight=[twin.rule_weight.get(b) for b in ends] + [twin.rule_weight["end"]],
                cancel_check_db=check_ratio_db(model, *twin.snapshots[ends[0]]) if ends[0] in twin.snapshots
                else None,
                snr=pair_snr(error[snr_window(FULL, symbols)]), track=track,
                track_errors=track_errors(twin.levels, sent, track), seconds=time.monotonic() - started)


def twin_first_pass(cable, rate, symbols):
    """The twin's own training feedback set, rounded to the codes the partner loads."""
    started = time.monotonic()
    starts = phase_starts(FULL, reset_settings(thp=True), EXCHANGE_LEN)
    zero = np.zeros((PAIRS, THP_TAPS), dtype=np.int64)
    twin = run_twin(cable, rate, symbols, zero, starts["exchange"] + EXCHANGE_WRITES_AT)[0]
    limit = 1 << (sec("COEF_W") - 1)
    codes = np.clip(np.round(twin.coefficients.dfe * (1 << sec("FB_COEF_FRAC"))), -limit, limit - 1)
    return dict(ours=codes.astype(np.int64), seconds=time.monotonic() - started)


def twin_job(cable, rate, symbols, ours):
    from .bound import cancellation_bound_db
    from .cable import echo_to_noise_db, generate
    from .mmse import solve

    started = time.monotonic()
    twin, error, model, beats, sent, states, gears, init_entries = run_twin(cable, rate, symbols, ours)
    settings = reset_settings(thp=True)
    track = track_symbol(states, beats)
    cancel_symbols = canceller_symbols(settings, schedule_function(states, gears), beats)
    coefficients = twin.coefficients
    full = generate(cable, rate)
    # The MMSE bound of an ideal DFE with the same FFE and 24 feedback taps
    return dict(states=states, gears=gears, init_entries=init_entries, cancel_symbols=cancel_symbols,
                cancel=cancellation_db(model, coefficients.echo, coefficients.next),
                snr=pair_snr(error[snr_window(FULL, symbols)]),
                symbol_errors=symbol_errors(twin.levels, sent, FULL, symbols),
                track=track, track_errors=track_errors(twin.levels, sent, track),
                bound=solve(model, build=Build()).pair_snr_db,
                least_squares=cancellation_bound_db(full, cancel_symbols, FULL.echo_taps, FULL.next_taps),
                echo_to_noise=echo_to_noise_db(full),
                seconds=time.monotonic() - started)


def figure(value, width=6):
    return f"{'--':>{width}s}" if value is None else f"{value:{width}.2f}"


def judge(cable, rate, model, twin, symbols):
    name = f"{cable} {rate} MBd"
    misses = []
    if model["track"] is None or model["track"] >= symbols:
        misses.append(f"{name}: TRACK not reached within {symbols} symbols, states "
                      f"{[s for _, s in model['timeline']]}")
    if model["retrain"] and model["retrain"] != twin["init_entries"][1:]:
        misses.append(f"{name}: retrain_req in cycles {model['retrain'][:6]}")
    if model["track"] is not None and not same_schedule(model, twin):
        misses.append(f"{name}: the model's state and gear timeline differs from the twin's")
    if not model["frozen"]:
        misses.append(f"{name}: the training feedback set moved after the partner loaded it")
    for p in range(PAIRS):
        if model["cancel"][p] < CANCEL_TARGET_DB:
            misses.append(f"{name} pair {p}: cancellation {model['cancel'][p]:.2f} dB, target {CANCEL_TARGET_DB:.0f} dB")
        if abs(model["snr"][p] - twin["snr"][p]) > TWIN_SNR_SPAN_DB:
            misses.append(f"{name} pair {p}: SNR {model['snr'][p]:.2f} dB against {twin['snr'][p]:.2f} dB in the twin")
        if max(model["snr"][p], twin["snr"][p]) > twin["bound"][p] + TWIN_SNR_SPAN_DB:
            misses.append(f"{name} pair {p}: an adapted SNR beats the MMSE bound {twin['bound'][p]:.2f} dB")
    return misses


def print_rule(out, cable, rate, twin, exact, geared):
    """Cancellation of the twins with the step rule at the phase ends, beside the table twin and the bound."""
    from .rule_values import RULE_OFFSET, RULE_W_CAP

    print(f"{cable} {rate} MBd, step rule (offsets {RULE_OFFSET[0]} and {RULE_OFFSET[1]}, W cap {RULE_W_CAP:g}): "
          "cancellation exact / geared / bound at the ends of CANCEL and EQUALIZE and at the end, table twin at "
          "the end; SNR exact / geared; errors from TRACK entry exact / geared; raw over residual at the end of "
          "CANCEL (exact)", file=out)
    for p in range(PAIRS):
        row = f"{cable:6s} {rate:4d} {p:4d} "
        for k in range(2):
            row += (f"| {figure(exact['phase_cancel'][k][p])} {figure(geared['phase_cancel'][k][p])} "
                    f"{figure(exact['phase_bound'][k][p])} ")
        row += (f"| {figure(exact['cancel'][p])} {figure(geared['cancel'][p])} {figure(exact['phase_bound'][2][p])} "
                f"{figure(twin['cancel'][p])} | {figure(exact['snr'][p])} {figure(geared['snr'][p])} "
                f"| {str(exact['track_errors'][p]):>6s} {str(geared['track_errors'][p]):>6s} "
                f"| {figure(exact['cancel_check_db'][p])}")
        print(row, file=out)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--symbols", type=int, default=SYMBOLS)
    parser.add_argument("--cables", nargs="+", default=list(CABLES))
    parser.add_argument("--rates", nargs="+", type=int, default=list(RATES))
    args = parser.parse_args(argv)
    out = sys.stdout

    cases = [(cable, rate) for cable in args.cables for rate in args.rates]
    results = {}
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        firsts = {}
        for case in cases:
            firsts[("first",) + case] = pool.submit(first_pass, *case, args.symbols)
            firsts[("twin first",) + case] = pool.submit(twin_first_pass, *case, args.symbols)
        futures = {}
        for case in cases:
            first = results[("first",) + case] = firsts[("first",) + case].result()
            futures[("model",) + case] = pool.submit(model_job, *case, args.symbols, first["ours"], first["prefix"])
            first = results[("twin first",) + case] = firsts[("twin first",) + case].result()
            futures[("twin",) + case] = pool.submit(twin_job, *case, args.symbols, first["ours"])
        for kind in ("exact", "geared"):
            for case in cases:
                futures[(kind,) + case] = pool.submit(rule_job, kind, *case, args.symbols)
        for key, future in futures.items():
            results[key] = future.result()

    print(f"THP build start-up from reset at full size ({FULL.echo_taps} echo and {FULL.next_taps} NEXT taps), "
          f"master, {args.symbols} symbols, nothing written but CTRL.MASTER and CTRL.RATE and the exchange "
          f"({EXCHANGE_WRITES_AT} beats into EXCHANGE: the partner set into our shadow precoder, CMD.ARM, "
          "LINK.PARTNER_ARMED); the partner precodes with our training feedback set from TRACK, the model's set "
          "for the model and the twin's own set, rounded to Q4.14, for the twin", file=out)
    print("cancellation: echo plus NEXT left by the live coefficients against raw echo power, both from the true "
          "responses; bound: least squares for the structure", file=out)
    print("SNR over the last 4,000 decisions against the MMSE bound of a 24-tap DFE; errors: folded decisions "
          "from TRACK entry on that miss the far end", file=out)
    print(f"{'cable':6s} {'rate':>4s} {'pair':>4s} | {'cancel':>6s} {'twin':>6s} {'bound':>6s} | "
          f"{'SNR':>6s} {'twin':>6s} {'MMSE':>6s} | {'errors':>6s} {'twin':>6s} | {'TRACK':>7s}", file=out)
    misses = []
    for cable, rate in cases:
        model, twin = results[("model", cable, rate)], results[("twin", cable, rate)]
        ours, twins = results[("first", cable, rate)]["ours"], results[("twin first", cable, rate)]["ours"]
        print(f"{cable} {rate} MBd: raw echo {twin['echo_to_noise']:.1f} dB above the ADC noise, cancellers adapt "
              f"in {twin['cancel_symbols']} symbols; training feedback tap 1 (Q4.14) of the model "
              + " ".join(str(int(ours[p, 0])) for p in range(PAIRS)) + " and of the twin "
              + " ".join(str(int(twins[p, 0])) for p in range(PAIRS)), file=out)
        for p in range(PAIRS):
            print(f"{cable:6s} {rate:4d} {p:4d} | {figure(model['cancel'][p])} {figure(twin['cancel'][p])} "
                  f"{figure(twin['least_squares'][p])} | {figure(model['snr'][p])} "
                  f"{figure(twin['snr'][p])} {figure(twin['bound'][p])} | {str(model['track_errors'][p]):>6s} "
                  f"{str(twin['track_errors'][p]):>6s} | {str(model['track']):>7s}", file=out)
        print_rule(out, cable, rate, twin, results[("exact", cable, rate)], results[("geared", cable, rate)])
        # The SNR target is judged against the geared twin, the float twin of the structure the reset values run
        misses += judge(cable, rate, model, dict(twin, snr=results[("geared", cable, rate)]["snr"]), args.symbols)
    for (kind, cable, rate), result in results.items():
        print(f"{kind} {cable} {rate} MBd: {result['seconds']:.0f} s", file=out)
    for miss in misses:
        print(f"MISS {miss}", file=out)
    print("FAIL startup-acceptance-thp" if misses else "PASS startup-acceptance-thp", file=out)
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
