"""Self-tests of the sequencer and adaptation: model_train, model_adapt and model_filtered."""

import io

import numpy as np

from .check import Run, check
from .coef import window_words
from .fixed import pack
from .params import PAIRS, Build, sec
from .regs import OKAY, REG_FFE_INIT, REG_FILT_CFG, SLVERR
from .sec_model import random_coefficients
from .sequencer import CANCEL, CLASSES, EQUALIZE, GEAR_LEN_ADDRESSES, IDLE, INIT, QUIET, TRACK, step_address
from .trace import Trace, format_trace, parse

TINY = Build(echo_taps=8, next_taps=4, fext_taps=2, ffe_taps=4, ffe_pre=2, dfe_taps=6)
CMD = sec("REG_CMD")
CTRL = sec("REG_CTRL")
START = 1 << sec("CMD_START")
HALT = 1 << sec("CMD_HALT")
SWAP_RX = 1 << sec("CMD_SWAP") | sec("SWAP_RX") << sec("CMD_CLASS_LSB")
SWAP_BOTH = 1 << sec("CMD_SWAP") | sec("SWAP_BOTH") << sec("CMD_CLASS_LSB")


class Failure(Exception):
    pass


def expect(condition, message):
    if not condition:
        raise Failure(message)


def ctrl_word(**bits):
    word = sec("CTRL_RESET")
    for name, value in bits.items():
        bit = 1 << sec("CTRL_" + name)
        word = word | bit if value else word & ~bit
    return word


def step_items(name, row, shifts):
    """Writes of both STEP words of a class and row; a short list repeats its last shift."""
    if isinstance(shifts, int):
        shifts = [shifts]
    shifts = list(shifts) + [shifts[-1]] * (8 - len(shifts))
    index = CLASSES.index(name)
    return [(step_address(index, row, word), sum(s << (8 * g) for g, s in enumerate(shifts[4 * word:4 * word + 4])))
            for word in range(2)]


def step_table(words):
    """{(class, row): eight shifts} from register words."""
    return {(name, row): [words[step_address(c, row, g >> 2)] >> (8 * (g & 3)) & 31 for g in range(8)]
            for c, name in enumerate(CLASSES) for row in range(3)}


def new_trace(build):
    trace = Trace(params={"THP": build.thp, "ECHO_TAPS": build.echo_taps, "NEXT_TAPS": build.next_taps,
                          "FEXT_TAPS": build.fext_taps, "FFE_TAPS": build.ffe_taps, "FFE_PRE": build.ffe_pre,
                          "DFE_TAPS": build.dfe_taps})
    trace.resets = [0, 1, 2]
    return trace


def add_writes(trace, cycle, items):
    """Write beats taken on consecutive cycles from cycle; returns the cycle after the last."""
    for address, data in items:
        trace.writes.append((cycle, address, data & 0xFFFFFFFF, 0xF))
        cycle += 1
    trace.writes.sort(key=lambda w: w[0])
    return cycle


def load_shadow(trace, build, cycle, coefs):
    items = [(sec("SHADOW_BASE") + offset, value & 0x3FFFF) for offset, value in window_words(build, coefs.values)]
    return add_writes(trace, cycle, items)


def add_beats(trace, cycles, x, txsym):
    for cycle, sample, symbols in zip(cycles, x, txsym):
        trace.inputs.append((int(cycle), 1, pack(sample, 10), 1, pack(symbols, 4)))


def fill_outputs(trace, build):
    """Decision and line-driver beats from the model, so only the records under test are judged."""
    run = Run(trace, build)
    run.replay()
    decisions, txdac = run.expected()
    trace.decisions = {c: w for c, (w, _, _) in decisions.items()}
    trace.txdac = {c: w for c, (w, _, _) in txdac.items()}
    return run


def run_check(trace, build):
    report = io.StringIO()
    passed, run = check(parse(format_trace(trace).splitlines()), build, out=report)
    return passed, report.getvalue(), run


def mutants_fail(trace, build, out, mutants):
    for name, mutate in mutants.items():
        mutant = parse(format_trace(trace).splitlines())
        mutate(mutant)
        passed, report, _ = run_check(mutant, build)
        first = report.strip().splitlines()[0]
        print(f"  mutant '{name}': {'passed' if passed else 'failed'} ({first})", file=out)
        expect(not passed, f"mutant '{name}' was not caught")


# model_train: sequencer timelines worked out by hand from the specification

def master_case(out):
    """Master order at 400 MBd with passing checks, the first precursor hold once
    MASTER is cleared in TRACK, then divergence on a lowered DIV_COUNT."""
    build = TINY
    trace = new_trace(build)
    enable = 1 << sec("IRQ_TRAIN_DONE") | 1 << sec("IRQ_DIVERGE") | 1 << sec("IRQ_TRAIN_FAIL")
    # unity main tap from INIT, written before INIT takes it in cycle 8, so the
    # partner's PAM2 reaches the slicer at full size
    items = [(CTRL, ctrl_word(MASTER=1)), (REG_FFE_INIT, 1 << sec("FFE_COEF_FRAC")),
             (sec("REG_CANCEL_LEN"), 400), (sec("REG_EQUALIZE_LEN"), 200),
             (GEAR_LEN_ADDRESSES[0], 150), *step_items("echo", 0, [7, 8, 9, 10])]
    items += [item for name in ("echo", "next", "fext", "ffe", "dfe")
              for row in (1, 2) for item in step_items(name, row, 31)]
    items += [(sec("REG_MSE_EQ"), 0x400000), (sec("REG_MSE_DIV"), 0x400000), (sec("REG_DIV_COUNT"), 0x100),
              (sec("REG_MSE_CFG"), 6), (sec("REG_CANCEL_CHECK"), 2), (sec("REG_IRQ_ENABLE"), enable)]
    add_writes(trace, 3, items)

    # By hand: IDLE in cycle 3, INIT from 4. Beat i is in cycle 40 + i. INIT takes
    # 8 + SEC_FLUSH = 208 beats (0 to 207), CANCEL 400, QUIET 400, EQUALIZE 200.
    first = 40
    init_len = 8 + build.flush
    cancel_from = first + init_len - 1 + 1
    quiet_from = cancel_from + 400
    equalize_from = quiet_from + 400
    track_from = equalize_from + 200
    quiet_beats = range(init_len + 400, init_len + 800)
    far_from = init_len + 800
    jump = far_from + 200 + 50
    count = jump + 120

    # echo of tap 0 at two ADC LSB per level, PAM2 from the partner in EQUALIZE and
    # TRACK, then a step far outside the constellation
    rng = np.random.default_rng(21)
    txsym = rng.integers(0, 16, (count, PAIRS))
    levels = 2 * txsym - 15
    levels[list(quiet_beats)] = 0
    x = np.zeros((count, PAIRS), dtype=np.int64)
    x[8:] = 2 * levels[:-8]
    far = 9 * (2 * rng.integers(0, 2, (count, PAIRS)) - 1)
    x[far_from:jump] += far[far_from:jump]
    x[jump:] += 200
    add_beats(trace, first + np.arange(count), x, txsym)

    # LEAK 0 in TRACK, so MSE_p is the square of the last error
    add_writes(trace, track_from + 12, [(sec("REG_MSE_CFG"), 0)])
    # TRAIN_DONE cleared in TRACK, irq falls two cycles later
    clear = track_from + 32
    add_writes(trace, clear, [(sec("REG_IRQ_STATUS"), 1 << sec("IRQ_TRAIN_DONE"))])
    pre = build.ffe_pre

    # slave from track_from + 39, with SOURCE cleared by the write, which acts
    # in hold + 3. The hold of VALUE is then on in hold + 4, sets the tap at the
    # end of hold + 4, and shows from hold + 5. Until then the tap keeps 0,
    # because no class adapts.
    add_writes(trace, track_from + 36, [(CTRL, ctrl_word())])
    hold = track_from + 40
    add_writes(trace, hold, [(sec("REG_FFE_HOLD"), 0x1234 | 1 << 31)])
    tap = sec("LIVE_BASE") + sec("OFS_FFE") + pre - 1
    probe(trace, hold + 4, tap, 0)
    probe(trace, hold + 5, tap, 0x1234)

    # Decisions from the jump on count from cycle T0(jump + pre) + 15, one a
    # cycle. DIV_COUNT drops from 256 to 3 in the cycle the seventh counts,
    # which is past it, so the count reaches it there.
    diverge = first + jump + pre + 15 + 6
    add_writes(trace, diverge - 3, [(sec("REG_DIV_COUNT"), 3)])
    trace.end = first + count + 30
    fill_outputs(trace, build)

    # the timing loop runs as a slave in TRACK, and phase_code holds through INIT
    trace.phases = [(3, 0)] + timing_records(trace, build, track_from + 39, diverge)
    expect(len(trace.phases) > 3, "the timing loop hardly moved phase_code")
    probe(trace, diverge + 20, sec("REG_PHASE"), trace.phases[-1][1])
    trace.states = [(3, IDLE), (4, INIT), (cancel_from, CANCEL), (quiet_from, QUIET), (equalize_from, EQUALIZE),
                    (track_from, TRACK), (diverge + 1, INIT)]
    trace.retrain = [diverge + 1]
    trace.irq = [(0, 0), (track_from + 2, 1), (clear + 2, 0), (diverge + 3, 1)]
    status = sec("REG_STATUS")
    for state_from, state in ((quiet_from + 40, QUIET), (track_from + 40, TRACK)):
        trace.reads.append((state_from, status, 1))
        trace.read_data.append((state_from + 3, status, state << sec("STAT_STATE_LSB"), 0))
    trace.read_beats = [c for c, *_ in trace.read_data]
    return trace


def slave_case(out):
    """Slave order at 200 MBd: a failed check, START, START during INIT, a rate
    change refused during a swap and a START held behind a swap."""
    build = TINY
    trace = new_trace(build)
    # The rate write acts in cycle 6 while INIT runs, which restarts INIT from 7
    # with retrain_req. AUTO_RETRAIN is cleared only after that.
    items = [(CTRL, ctrl_word(RATE=1, FREEZE=1)), (sec("REG_CANCEL_LEN"), 50),
             (GEAR_LEN_ADDRESSES[0], 0), (sec("REG_IRQ_ENABLE"), 1 << sec("IRQ_TRAIN_FAIL")),
             (CTRL, ctrl_word(RATE=1, AUTO_RETRAIN=0, FREEZE=1))]
    add_writes(trace, 3, items)
    first = 40
    count = 900
    rng = np.random.default_rng(22)
    cycles = first + 2 * np.arange(count)
    add_beats(trace, cycles, rng.integers(-100, 100, (count, PAIRS)), rng.integers(0, 16, (count, PAIRS)))

    def beat_from(cycle):
        return int(np.searchsorted(cycles, cycle))

    # By hand: INIT from 4 holds beats 0 to 207 (last in cycle 454), QUIET beats
    # 208 to 257, CANCEL beats 258 to 307 (last in 654). Frozen cancellers leave
    # the residual power equal to the raw power, so the check fails.
    init_len = 8 + build.flush
    quiet_from = int(cycles[init_len - 1]) + 1
    cancel_from = int(cycles[init_len + 49]) + 1
    failed = int(cycles[init_len + 99]) + 1
    add_writes(trace, 680, [(sec("REG_CANCEL_LEN"), 400)])
    add_writes(trace, 700, [(CMD, START)])
    add_writes(trace, 750, [(CMD, START)])
    init_again = 754
    quiet_again = int(cycles[beat_from(init_again) + init_len - 1]) + 1

    # swap in QUIET, then a rate write while it is pending, which is refused
    # and leaves the state alone
    coefs = random_coefficients(build, np.random.default_rng(5), scale=0.05)
    load_shadow(trace, build, quiet_again + 1, coefs)
    swap_write = quiet_again + 160
    add_writes(trace, swap_write, [(CMD, SWAP_RX)])
    rate_write = swap_write + 10
    add_writes(trace, rate_write, [(CTRL, ctrl_word(RATE=0, AUTO_RETRAIN=1, FREEZE=1))])
    i0 = beat_from(swap_write + 2)
    switch = i0 + sec("SWAP_DRAIN") + build.echo_taps + sec("SWAP_LEAD")
    swap_end = int(cycles[switch + build.ffe_pre]) + sec("LAT_CYCLES")
    halt = swap_end + 8
    add_writes(trace, halt, [(CMD, HALT)])

    # a START that meets a swap acts in the cycle SWAP_PENDING falls
    second_swap = halt + 10
    add_writes(trace, second_swap, [(CMD, SWAP_RX)])
    add_writes(trace, second_swap + 10, [(CMD, START)])
    i0 = beat_from(second_swap + 2)
    switch = i0 + sec("SWAP_DRAIN") + build.echo_taps + sec("SWAP_LEAD")
    second_end = int(cycles[switch + build.ffe_pre]) + sec("LAT_CYCLES")
    trace.end = int(cycles[-1]) + 20
    expect(second_end < trace.end - 20, "the second swap must end inside the run")
    fill_outputs(trace, build)

    trace.states = [(3, IDLE), (4, INIT), (quiet_from, QUIET), (cancel_from, CANCEL), (failed, IDLE),
                    (704, INIT), (quiet_again, QUIET), (halt + 4, IDLE), (second_end + 1, INIT)]
    trace.retrain = [7, failed]
    trace.irq = [(0, 0), (failed + 2, 1)]

    # every write a single command answered three cycles on, OKAY but for the refused rate change
    trace.params["WRITE_RESPONSES"] = 1
    trace.write_commands = [(c, 1) for c, *_ in trace.writes]
    trace.write_answers = [(c + 3, SLVERR if c == rate_write else OKAY) for c, *_ in trace.writes]
    return trace


def capture_case(out):
    """An echo snapshot of a swapped-in set, taken in IDLE, with its packet built by hand."""
    build = Build(echo_taps=16, next_taps=8)
    trace = new_trace(build)
    cycle = add_writes(trace, 3, [(CMD, HALT)])
    coefs = random_coefficients(build, np.random.default_rng(9), scale=0.5)
    cycle = load_shadow(trace, build, cycle + 1, coefs)
    add_writes(trace, cycle + 1, [(CMD, SWAP_RX)])
    first = cycle + 20
    count = 400
    rng = np.random.default_rng(10)
    add_beats(trace, first + np.arange(count), rng.integers(-50, 50, (count, PAIRS)),
              rng.integers(0, 16, (count, PAIRS)))

    # FIRST 5, COUNT 10, pair 2. The group read for sample j comes in cycle
    # T0(j + 31) + 16, and j0 is the first j with j mod 8 = 5 whose read comes
    # in cycle e + 4 or later.
    taps, pair, count_taps = 5, 2, 10
    add_writes(trace, first + 200, [(sec("REG_CAPTURE_CFG"), pair << 28 | count_taps << 16 | taps)])
    command = first + 210
    add_writes(trace, command, [(CMD, 1 << sec("CMD_CAPTURE"))])
    act = command + 3
    j0 = next(j for j in range(count) if j % 8 == taps % 8 and first + j + 31 + 16 >= act + 4)
    words = [int(coefs.echo[pair][(taps + c) % build.echo_taps]) & 0xFFFFFFFF for c in range(count_taps)]
    beats = [[pair << 28 | count_taps << 16 | taps, j0, 0, 0], words[0:4], words[4:8], words[8:10] + [0, 0]]
    send = first + j0 + count_taps + 31 + 30
    for number, symbols in enumerate(beats):
        data = 0
        for symbol in symbols:
            data = data << 32 | symbol
        last = number == len(beats) - 1
        trace.diag.append((send + 2 * number, data, int(number == 0), int(last), 2 if last else 0))
    trace.end = send + 5000
    fill_outputs(trace, build)
    trace.states = [(3, IDLE), (4, INIT), (7, IDLE)]
    return trace, build


def snr_case(out):
    """SNR_p against 10 log10(85 / MSE). Five mantissa bits cut off up to log2(33 / 32), about 0.13 dB."""
    import math

    from .sequencer import snr_code

    worst = 0.0
    for mse in list(range(1, 4096)) + [int(1.07 ** k) for k in range(120, 245)]:
        mse = min(mse, (1 << 24) - 1)
        exact = 10 * math.log10(85 / (mse / 65536))
        value = snr_code(mse) / 256
        if 0.2 < exact < 255:
            worst = max(worst, abs(value - exact))
    expect(snr_code(0) == 0xFFFF and snr_code(1 << 16) == 4939, "SNR of MSE 0 or 1.0")
    expect(snr_code((1 << 24) - 1) == 0, "SNR of a saturated MSE")
    print(f"SNR_p within {worst:.3f} dB of 10 log10(85 / MSE)", file=out)
    expect(worst < 0.15, f"SNR_p off the exact value by {worst:.3f} dB")


def probe(trace, cycle, address, data):
    """A read taken and returned in one cycle, so it samples exactly that cycle."""
    trace.reads.append((cycle, address, 1))
    trace.read_data.append((cycle, address, data & 0xFFFFFFFF, 0))
    trace.read_beats = sorted(c for c, *_ in trace.read_data)


def restart_case(out):
    """Restarts against a swap, START and HALT replacing them, HALT in IDLE and a lowered LEN.

    Master at 400 MBd, frozen and with a check shift of 24, so every CANCEL
    check fails. Beat i is in cycle 40 + i, an INIT holds 208 beats and
    CANCEL 30. A swap taken in cycle w keeps SWAP_PENDING high from w + 1
    until T0(i0 + 34) + 12, with i0 the first beat from w + 2."""
    build = TINY
    trace = new_trace(build)
    fail_bit = 1 << sec("IRQ_TRAIN_FAIL")
    frozen = ctrl_word(MASTER=1, FREEZE=1)
    cycle = add_writes(trace, 3, [(CTRL, frozen), (sec("REG_CANCEL_LEN"), 30), (GEAR_LEN_ADDRESSES[0], 12),
                                  (sec("REG_CANCEL_CHECK"), 24), (sec("REG_IRQ_ENABLE"), fail_bit)])
    load_shadow(trace, build, cycle, random_coefficients(build, np.random.default_rng(31), scale=0.05))
    count = 1660
    rng = np.random.default_rng(32)
    add_beats(trace, 40 + np.arange(count), rng.integers(-60, 60, (count, PAIRS)), rng.integers(0, 16, (count, PAIRS)))

    def clear(at):
        add_writes(trace, at, [(sec("REG_IRQ_STATUS"), fail_bit)])

    # INIT 4 to 247, CANCEL 248 to 277. A swap taken in 277, the event cycle
    # of the failed check, is not yet pending there, so INIT shows from 278.
    add_writes(trace, 277, [(CMD, SWAP_RX)])
    clear(300)

    # INIT 278 to 485, CANCEL 486 to 515. The check fails in 515 while the
    # swap taken in 505 runs (pending 506 to 552); START in 523 waits for
    # the swap as well and wins in 553, so there is no retrain_req, and
    # TRAIN_FAIL is set with the INIT that follows.
    add_writes(trace, 505, [(CMD, SWAP_RX)])
    add_writes(trace, 520, [(CMD, START)])
    clear(580)

    # INIT 554 to 761, CANCEL 762 to 791. The check fails in 791 during the
    # swap taken in 781 (pending 782 to 828). START waits and HALT acts in
    # 829 as well, which gives IDLE.
    add_writes(trace, 781, [(CMD, SWAP_RX)])
    add_writes(trace, 795, [(CMD, START)])
    add_writes(trace, 826, [(CMD, HALT)])
    clear(835)

    # INIT 844 to 1051, CANCEL 1052 to 1081, swap taken in 1071 (pending to
    # 1118). HALT acts in 1093 while the restart waits. A second HALT in 1133
    # starts IDLE anew, and IDLE keeps gear 0 throughout.
    add_writes(trace, 840, [(CMD, START)])
    add_writes(trace, 1071, [(CMD, SWAP_RX)])
    add_writes(trace, 1090, [(CMD, HALT)])
    clear(1100)
    add_writes(trace, 1130, [(CMD, HALT)])

    # INIT 1144 to 1351, CANCEL 1352 to 1381, and START acts in 1381, the
    # event cycle of the failed check.
    add_writes(trace, 1140, [(CMD, START)])
    add_writes(trace, 1378, [(CMD, START)])
    clear(1390)

    # Slave from here: INIT 1382 to 1589, QUIET from 1590. CANCEL_LEN 10
    # acts in 1610 with beat 20 of QUIET, which ends the phase there. CANCEL
    # 1611 to 1620 then fails with a retrain_req.
    add_writes(trace, 1400, [(CTRL, ctrl_word(FREEZE=1))])
    add_writes(trace, 1607, [(sec("REG_CANCEL_LEN"), 10)])
    trace.end = 40 + count + 20
    run = fill_outputs(trace, build)

    trace.states = [(3, IDLE), (4, INIT), (248, CANCEL), (278, INIT), (486, CANCEL), (554, INIT), (762, CANCEL),
                    (830, IDLE), (844, INIT), (1052, CANCEL), (1094, IDLE), (1144, INIT), (1352, CANCEL),
                    (1382, INIT), (1590, QUIET), (1611, CANCEL), (1621, INIT)]
    trace.retrain = [278, 1621]
    trace.irq = [(0, 0), (280, 1), (303, 0), (556, 1), (583, 0), (832, 1), (838, 0), (1096, 1), (1103, 0),
                 (1384, 1), (1393, 0), (1623, 1)]

    # gear 2 from beat 36 of CANCEL (cycle 522) although the restart waits
    gears = dict(run.engines[0].gears)
    expect(gears.get(522) == 2, "the gear stopped while the restart waited")
    timeline = run.engines[0].gears

    def gear_at(cycle):
        return [g for c, g in timeline if c <= cycle][-1]
    expect(all(gear_at(c) == 0 for c in range(1094, 1144)), "IDLE did not keep gear 0")
    return trace


def monitor_case(out):
    """MSE_CFG.LEAK as it stands the cycle before the update lands, and SNR_p two cycles behind MSE_p.

    IDLE from cycle 7 with the INIT set (it is written although HALT ends
    INIT early). The error of the decision on m_decision in cycle d lands at
    the end of d + 2 and shows in MSE_p from d + 3. LEAK is 0 until it turns
    15 in cycle E, so MSE_p(E + 1) is the square of the error of decision
    E - 2 alone, and the next one barely moves it."""
    build = TINY
    trace = new_trace(build)
    add_writes(trace, 3, [(CMD, HALT), (sec("REG_MSE_CFG"), 0)])
    count = 700
    rng = np.random.default_rng(33)
    add_beats(trace, 40 + np.arange(count), rng.integers(-400, 400, (count, PAIRS)),
              rng.integers(0, 16, (count, PAIRS)))
    trace.end = 40 + count + 20
    fill_outputs(trace, build)

    def error(cycle):
        word = trace.decisions[cycle] & 0xFFFFF
        soft = word & 0xFFFF
        soft -= (soft >> 15) << 16
        return max(-32768, min(32767, soft - (2 * (word >> 16) - 15) * 256))

    from .sequencer import snr_code

    def squared(cycle):
        return min(error(cycle) ** 2, (1 << 24) - 1)

    # a cycle E where neighbouring errors differ enough to tell the cycles apart
    leak_at = next(e for e in range(500, 650)
                   if squared(e - 2) and snr_code(squared(e - 3)) != snr_code(squared(e - 2))
                   and abs(squared(e - 1) - squared(e - 2)) >> 15)
    add_writes(trace, leak_at - 3, [(sec("REG_MSE_CFG"), 15)])
    first = squared(leak_at - 2)
    second = first + ((error(leak_at - 1) ** 2 - first) >> 15)
    mse0, snr0 = sec("REG_MSE0"), sec("REG_SNR0")
    probe(trace, 3, snr0, 0)
    probe(trace, 3, mse0, 0)
    probe(trace, leak_at + 1, mse0, first)
    probe(trace, leak_at + 2, mse0, second)
    probe(trace, leak_at + 2, snr0, snr_code(squared(leak_at - 3)))
    probe(trace, leak_at + 3, snr0, snr_code(first))
    trace.states = [(3, IDLE), (4, INIT), (7, IDLE)]
    return trace, dict(leak_at=leak_at, first=first, second=second,
                       old_second=squared(leak_at - 1), late_snr=snr_code(squared(leak_at - 2)))


def reduced_lead_case(out):
    """A build with FFE_PRE 2 decides echo updates in cycle T0(j + 31) + 15, as the full size does.

    Master, CANCEL from cycle 248, everything frozen except cycle 303. The
    update decided there is for beat 248 less 31, sample 217, group 1, so
    only echo tap 1 moves, by the level of beat 208 times 2^(17 - 7), which
    is the level times 16 in the upper 18 bits. The residual is positive."""
    build = TINY
    trace = new_trace(build)
    frozen = ctrl_word(MASTER=1, FREEZE=1)
    add_writes(trace, 3, [(CTRL, frozen), (sec("REG_CANCEL_LEN"), 1000), *step_items("echo", 0, 7),
                          *step_items("next", 0, 31)])
    add_writes(trace, 300, [(CTRL, ctrl_word(MASTER=1)), (CTRL, frozen)])
    count = 400
    txsym = np.random.default_rng(34).integers(0, 16, (count, PAIRS))
    add_beats(trace, 40 + np.arange(count), np.full((count, PAIRS), 10), txsym)
    trace.end = 40 + count + 20
    fill_outputs(trace, build)
    level = 2 * int(txsym[208, 0]) - 15
    trace.reads.append((320, sec("LIVE_BASE"), build.echo_taps))
    for k in range(build.echo_taps):
        trace.read_data.append((323 + k, sec("LIVE_BASE") + k, (level << 4 if k == 1 else 0) & 0xFFFFFFFF, 0))
    trace.read_beats = [c for c, *_ in trace.read_data]
    trace.states = [(3, IDLE), (4, INIT), (248, CANCEL)]
    return trace


def drain_case(out):
    """A reset_req pulse freezes adaptation from its first cycle until reset, not only while high.

    Master, CANCEL from cycle 248, echo adapting from 253 on. reset_req is
    high from 270 to 275, and the expected outputs come from the same run
    with FREEZE set again in 270 instead."""
    build = TINY

    def trace_with(refreeze):
        trace = new_trace(build)
        add_writes(trace, 3, [(CTRL, ctrl_word(MASTER=1, FREEZE=1)), (sec("REG_CANCEL_LEN"), 1000),
                              *step_items("echo", 0, 7), *step_items("next", 0, 31)])
        add_writes(trace, 250, [(CTRL, ctrl_word(MASTER=1))])
        if refreeze:
            add_writes(trace, 267, [(CTRL, ctrl_word(MASTER=1, FREEZE=1))])
        count = 400
        rng = np.random.default_rng(37)
        add_beats(trace, 40 + np.arange(count), rng.integers(-60, 60, (count, PAIRS)),
                  rng.integers(0, 16, (count, PAIRS)))
        trace.end = 40 + count + 20
        trace.states = [(3, IDLE), (4, INIT), (248, CANCEL)]
        return trace

    reference = trace_with(refreeze=True)
    fill_outputs(reference, build)
    trace = trace_with(refreeze=False)
    trace.reset_req = [(270, 1), (276, 0)]
    trace.decisions, trace.txdac = dict(reference.decisions), dict(reference.txdac)
    adapting = trace_with(refreeze=False)
    fill_outputs(adapting, build)
    changed = sum(adapting.decisions[c] != trace.decisions[c] for c in trace.decisions)
    expect(changed > 0, "adapting on after the pulse changed no decision")
    return trace, adapting.decisions


def capture_init_case(out):
    """CAPTURE_BUSY through the last transfer, CAPTURE_DONE from two cycles later, and a
    snapshot that meets the INIT zero writes.

    The second capture reads pair 1 from sample j0 on, one tap a cycle, and
    INIT writes its zeros over the same cycles, so each tap may hold its old
    value or zero."""
    build = Build(echo_taps=16, next_taps=8)
    trace = new_trace(build)
    done = 1 << sec("IRQ_CAPTURE_DONE")
    cycle = add_writes(trace, 3, [(CMD, HALT), (sec("REG_IRQ_ENABLE"), done)])
    coefs = random_coefficients(build, np.random.default_rng(35), scale=0.5)
    cycle = load_shadow(trace, build, cycle + 1, coefs)
    add_writes(trace, cycle + 1, [(CMD, SWAP_RX)])
    first = cycle + 20
    count = 700
    rng = np.random.default_rng(36)
    add_beats(trace, first + np.arange(count), rng.integers(-50, 50, (count, PAIRS)),
              rng.integers(0, 16, (count, PAIRS)))

    def packet(at, pair, taps, j0, words):
        beats = [[pair << 28 | len(words) << 16 | taps, j0, 0, 0]]
        beats += [(words[c:c + 4] + [0, 0, 0])[:4] for c in range(0, len(words), 4)]
        for number, symbols in enumerate(beats):
            data = 0
            for symbol in symbols:
                data = data << 32 | symbol & 0xFFFFFFFF
            last = number == len(beats) - 1
            trace.diag.append((at + number, data, int(number == 0), int(last), (4 - len(words) % 4) % 4 if last else 0))
        return at + len(beats) - 1

    def j0_for(act, taps):
        return next(j for j in range(count) if j % 8 == taps % 8 and first + j + 31 + 16 >= act + 4)

    # whole snapshot of pair 3, sent as soon as its reads are done
    add_writes(trace, first + 200, [(sec("REG_CAPTURE_CFG"), 3 << 28 | 16 << 16)])
    act = first + 210 + 3
    add_writes(trace, act - 3, [(CMD, 1 << sec("CMD_CAPTURE"))])
    j0 = j0_for(act, 0)
    words = [int(coefs.echo[3][k]) for k in range(16)]
    last = packet(first + j0 + 16 + 31 + 20, 3, 0, j0, words)
    status = sec("REG_STATUS")
    probe(trace, last, status, 1 << sec("STAT_CAPTURE_BUSY"))
    probe(trace, last + 1, status, 0)
    probe(trace, last + 1, sec("REG_IRQ_STATUS"), 1 << sec("IRQ_SWAP_DONE"))
    probe(trace, last + 2, sec("REG_IRQ_STATUS"), 1 << sec("IRQ_SWAP_DONE") | done)
    clear = last + 10
    add_writes(trace, clear, [(sec("REG_IRQ_STATUS"), done)])

    # pair 1 from tap 0, with INIT entered so that group g is written in the
    # cycle the read of tap g + 3 is presented
    act2 = clear + 25
    add_writes(trace, act2 - 20, [(sec("REG_CAPTURE_CFG"), 1 << 28 | 16 << 16)])
    add_writes(trace, act2 - 3, [(CMD, 1 << sec("CMD_CAPTURE"))])
    j1 = j0_for(act2, 0)
    reads = first + j1 + 31 + 16
    init = reads + 3 - 4
    add_writes(trace, init - 4, [(CMD, START)])
    # taps 0 to 7 are read before their group is written and 8 to 15 after,
    # but tap 2 reads zero and tap 12 its old value, which order free allows
    words = [int(coefs.echo[1][k]) if (k < 8) != (k in (2, 12)) else 0 for k in range(16)]
    last2 = packet(reads + 40, 1, 0, j1, words)
    trace.end = last2 + 100
    fill_outputs(trace, build)
    trace.states = [(3, IDLE), (4, INIT), (7, IDLE), (init, INIT)]
    trace.irq = [(0, 0), (last + 3, 1), (clear + 2, 0), (last2 + 3, 1)]
    return trace, build


def timing_loop_case(out):
    """The timing loop's detector, filter and lock against figures worked out by hand."""
    from .timing import CLOSED_RUN, TimingLoop, detector

    # the example of the specification: pair 0 adds 64
    z = detector(0b0001, [832, 0, 0, 0], [3, 0, 0, 0], [3, 0, 0, 0], [-5 * 256 - 128, 0, 0, 0], [-5, 0, 0, 0],
                 [-5, 0, 0, 0])
    expect(z == 64, f"detector example gives {z}, not 64")
    expect(detector(0b1110, [832] * 4, [3] * 4, [3] * 4, [-1408] * 4, [-5] * 4, [-5] * 4) == 3 * 64,
           "PAIRS mask not applied")
    # THP: the same form on the unfolded soft value s + 256 (u - a)
    unfolded = detector(0b0001, [832, 0, 0, 0], [3, 0, 0, 0], [35, 0, 0, 0], [-1408, 0, 0, 0], [-5, 0, 0, 0],
                        [-37, 0, 0, 0])
    direct = (832 + 256 * 32) * -37 - (-1408 - 256 * 32) * 35
    expect(unfolded == direct, f"THP detector {unfolded}, unfolded form {direct}")

    # KP 8 and KI 16: prop = 2z, and T = round(I / 128) lags one decision
    loop = TimingLoop()
    accumulators = []
    for _ in range(3):
        loop.end_of_cycle(True, False, 0, 256, 1000, 8, 16)
        accumulators.append(loop.accumulator)
    expect(accumulators == [2000, 4000, 6008], f"accumulator {accumulators}, expected 2000, 4000, 6008")
    # KP 12 rounds -1000 / 8 half up to -125, which wraps below zero
    loop = TimingLoop()
    loop.end_of_cycle(True, False, 0, 256, -1000, 12, 16)
    expect(loop.accumulator == (1 << 24) - 125 and loop.code == 127, f"accumulator {loop.accumulator}")

    # lock once the count has reached 4096 in the cycle before, lost outside twice the window
    loop = TimingLoop()
    for _ in range(4096):
        loop.end_of_cycle(True, False, 0, 256, 0, 8, 16)
    expect(not loop.lock, "lock before the count was seen at 4096")
    loop.end_of_cycle(True, False, 0, 256, None)
    expect(loop.lock, "no lock with the count at 4096 and an empty average")
    loop.end_of_cycle(True, False, 0, 256, 400 << 10, 8, 16)
    lost, _ = loop.end_of_cycle(True, False, 0, 256, None)
    expect(loop.lock and not lost, "an average of 399 is inside twice the window")
    loop.end_of_cycle(True, False, 0, 256, 200 << 10, 8, 16)
    lost, _ = loop.end_of_cycle(True, False, 0, 256, None)
    expect(not loop.lock and lost, "an average past twice the window kept lock")
    lost, _ = loop.end_of_cycle(False, True, 5, 256, None)
    expect(loop.code == 5 and loop.count == 0 and not lost, "a master cycle did not load MASTER_CODE")

    # a decision with a closed eye clears the count: not taken in EQUALIZE, taken in TRACK
    from .timing import eye_open
    expect(eye_open(0b0001, [832, 0, 0, 0], [3, 0, 0, 0], [-1408, 0, 0, 0], [-5, 0, 0, 0]),
           "the example of the specification has an open eye")
    expect(not eye_open(0b0001, [3 * 256 + 512, 0, 0, 0], [3, 0, 0, 0], [-1408, 0, 0, 0], [-5, 0, 0, 0]),
           "a d of 512 on a selected pair leaves the eye open")
    expect(eye_open(0b0010, [3 * 256 + 512, 0, 0, 0], [3, 0, 0, 0], [-1408, 0, 0, 0], [-5, 0, 0, 0]),
           "a pair outside the mask closes the eye")
    loop = TimingLoop()
    for _ in range(10):
        loop.end_of_cycle(True, False, 0, 256, 0, 8, 16)
    before = (loop.accumulator, loop.integrator, loop.average)
    loop.end_of_cycle(True, False, 0, 256, None, 8, 16, present=True, open_eye=False)
    expect(loop.count == 0 and (loop.accumulator, loop.integrator, loop.average) == before,
           "a decision not taken in EQUALIZE must clear the count and move nothing else")
    for _ in range(10):
        loop.end_of_cycle(True, False, 0, 256, 0, 8, 16)
    loop.end_of_cycle(True, False, 0, 256, 1000, 8, 16, present=True, open_eye=False)
    expect(loop.count == 11 and loop.integrator == 1000,
           "a closed eye in TRACK must count as open until a run and still move the loop")
    for _ in range(CLOSED_RUN - 2):
        loop.end_of_cycle(True, False, 0, 256, 0, 8, 16, present=True, open_eye=False)
    expect(loop.count == 10 + CLOSED_RUN - 1, "a run one short of CLOSED_RUN cleared the count")
    loop.end_of_cycle(True, False, 0, 256, 0, 8, 16, present=True, open_eye=False)
    expect(loop.count == 0 and loop.integrator == 1000,
           "the closed eye that ends a run of CLOSED_RUN must clear the count and still move the loop")
    loop.end_of_cycle(True, False, 0, 256, 0, 8, 16, present=True, open_eye=False)
    expect(loop.count == 0, "a closed eye past the run must clear the count")
    loop.end_of_cycle(True, False, 0, 256, 0, 8, 16)
    loop.end_of_cycle(True, False, 0, 256, 0, 8, 16, present=True, open_eye=False)
    expect(loop.count == 2, "an open eye must end the run")
    loop = TimingLoop()
    for _ in range(4097):
        loop.end_of_cycle(True, False, 0, 256, 0, 8, 16)
    expect(loop.lock, "no lock after the wait")
    for _ in range(CLOSED_RUN - 1):
        lost, _ = loop.end_of_cycle(True, False, 0, 256, 0, 8, 16, present=True, open_eye=False)
        expect(loop.lock and not lost, "a short run of closed eyes in TRACK dropped lock")
    loop.end_of_cycle(True, False, 0, 256, 0, 8, 16, present=True, open_eye=False)
    lost, _ = loop.end_of_cycle(True, False, 0, 256, None)
    expect(not loop.lock and lost, "a run of CLOSED_RUN closed eyes in TRACK must drop lock with lock_lost two cycles on")

    # Q low drops lock with lock_lost and restarts the wait
    loop = TimingLoop()
    for _ in range(4097):
        loop.end_of_cycle(True, False, 0, 256, 0, 8, 16)
    expect(loop.lock, "no lock after the wait")
    lost, _ = loop.end_of_cycle(True, False, 0, 256, 0, 8, 16, quiet=False)
    expect(not loop.lock and lost and loop.count == 0, "an MSE above LOCK_MSE must drop lock and clear the count")
    lost, _ = loop.end_of_cycle(True, False, 0, 256, None, quiet=False)
    expect(not loop.lock and not lost, "lock_lost must be one cycle")
    loop.end_of_cycle(True, False, 0, 256, None)
    expect(not loop.lock and loop.count == 0, "lock came back with Q before a new wait")
    for _ in range(4096):
        loop.end_of_cycle(True, False, 0, 256, 0, 8, 16)
    expect(not loop.lock and loop.count == 4096, "count after the new wait")
    loop.end_of_cycle(True, False, 0, 256, None)
    expect(loop.lock, "no lock after the new wait")
    loop = TimingLoop()
    for _ in range(4097):
        loop.end_of_cycle(True, False, 0, 256, 0, 8, 16, quiet=False)
    expect(not loop.lock and loop.count == 0, "the count ran with Q low")

    # EQUALIZE keeps the proportional step back for 4096 open eyes in a row while S, C and the
    # integrator run, and the next open eye takes it and claims lock in the same cycle
    loop = TimingLoop()
    for _ in range(100):
        loop.end_of_cycle(True, False, 0, 256, 64, 8, 16, equalize=True)
    loop.end_of_cycle(True, False, 0, 256, None, 8, 16, present=True, open_eye=False, equalize=True)
    expect(loop.open_count == 0 and loop.count == 0 and not loop.settled,
           "a closed eye in EQUALIZE must restart the settling")
    for _ in range(4096):
        loop.end_of_cycle(True, False, 0, 256, 64, 8, 16, equalize=True)
    # all 4196 open eyes are acquired: I gains 64, T becomes round(64 (k - 1) / 128) = floor(k / 2)
    # after decision k, and P gains the T from before, so P = 2 * (0 + 1 + ... + 2097), with no prop
    expect((loop.accumulator, loop.integrator, loop.integral) == (2097 * 2098, 64 * 4196, 2098),
           f"acquisition over 4096 open eyes gives P {loop.accumulator}, I {loop.integrator}, T {loop.integral}")
    expect(loop.count == 4096 and loop.open_count == 4096 and not loop.settled and not loop.lock,
           f"count {loop.count} and open count {loop.open_count} after 4096 open eyes")
    loop.end_of_cycle(True, False, 0, 256, 64, 8, 16, equalize=True)
    expect(loop.accumulator == 2097 * 2098 + 128 + 2098 and loop.integrator == 64 * 4197 and loop.settled
           and loop.lock, "the first decision after the settling must take the proportional step, settle the "
           "loop and find lock")
    loop.end_of_cycle(False, False, 0, 256, None)
    expect(not loop.settled and loop.open_count == 0, "a stop of the loop must clear the settling")

    # a slave whose EQUALIZE ended in a restart moves half a symbol, wrapping; a master loads MASTER_CODE
    loop = TimingLoop()
    loop.accumulator = (100 << 17) + 5
    loop.end_of_cycle(False, False, 0, 256, None, failed_equalize=True)
    expect(loop.accumulator == (36 << 17) + 5 and loop.code == 36, f"half-symbol move gives {loop.accumulator:#x}")
    loop.end_of_cycle(False, False, 0, 256, None)
    expect(loop.code == 36, "the phase moved without a failed EQUALIZE")
    loop.end_of_cycle(False, True, 9, 256, None, failed_equalize=True)
    expect(loop.code == 9, "a master moved off MASTER_CODE")
    print("timing loop: detector example, filter steps, wrap, lock, settling, the eye "
          "and MSE terms and the half-symbol move agree with the hand figures", file=out)


def timing_records(trace, build, first, last):
    """phase_code changes of a slave loop running from cycle first through last, straight from the
    decision records, with KP_SHIFT 8, KI_SHIFT 16 and every pair."""
    accumulator = integrator = integral = 0
    changes = []
    decisions = sorted(trace.decisions)
    for position in range(1, len(decisions)):
        update = decisions[position] + 4
        if not first <= update <= last:
            continue
        z = 0
        for p in range(PAIRS):
            pair = trace.decisions[decisions[position]] >> (20 * p) & 0xFFFFF
            before = trace.decisions[decisions[position - 1]] >> (20 * p) & 0xFFFFF
            soft = (pair & 0xFFFF) - (pair >> 15 & 1) * 0x10000
            soft_before = (before & 0xFFFF) - (before >> 15 & 1) * 0x10000
            level, level_before = 2 * (pair >> 16) - 15, 2 * (before >> 16) - 15
            z += (soft - 256 * level) * level_before - (soft_before - 256 * level_before) * level
        code = accumulator >> 17
        accumulator = (accumulator + 2 * z + integral) % (1 << 24)
        integral = ((integrator + 64) >> 7) % (1 << 24)
        integrator += z
        if accumulator >> 17 != code:
            changes.append((update + 1, accumulator >> 17))
    return changes


def held_case(out):
    """MSE_p in IDLE across the end of the post-reset hold. A held decision
    keeps level 0, so its error is its soft value, and the first decision
    made after the hold is compared against its own level.

    LEAK is 0 from cycle 6, so MSE_p in cycle d + 3 is the squared error of
    the decision on m_decision in cycle d."""
    build = TINY
    trace = new_trace(build)
    add_writes(trace, 3, [(CMD, HALT), (sec("REG_MSE_CFG"), 0)])
    count = build.held + build.ffe_pre + 60
    rng = np.random.default_rng(35)
    add_beats(trace, 40 + np.arange(count), rng.integers(-400, 400, (count, PAIRS)),
              rng.integers(0, 16, (count, PAIRS)))
    trace.end = 40 + count + 20
    fill_outputs(trace, build)

    def cycle_of(n):
        return 40 + n + build.ffe_pre + sec("LAT_CYCLES")

    def squared(n, level):
        word = trace.decisions[cycle_of(n)] & 0xFFFFF
        soft = word & 0xFFFF
        soft -= (soft >> 15) << 16
        return min(max(-32768, min(32767, soft - level * 256)) ** 2, (1 << 24) - 1)

    # two decisions each side of the hold whose error tells the levels apart
    mse0 = sec("REG_MSE0")
    probes = []
    for side in (range(build.held - 20, build.held), range(build.held, build.held + 20)):
        picked = 0
        for n in side:
            sliced = 2 * (trace.decisions[cycle_of(n)] >> 16 & 15) - 15
            held = squared(n, 0)
            made = squared(n, sliced)
            if held != made and picked < 2:
                right, wrong = (held, made) if n < build.held else (made, held)
                probe(trace, cycle_of(n) + 3, mse0, right)
                probes.append((n, cycle_of(n) + 3, right, wrong))
                picked += 1
    trace.states = [(3, IDLE), (4, INIT), (7, IDLE)]
    expect(len(probes) == 4, f"only {len(probes)} decisions near the hold tell the levels apart")
    return trace, probes


def clarified_cases(out):
    """Hand-worked cases for the sequencer, monitor, snapshot and reduced-FFE rules."""
    trace = restart_case(out)
    passed, report, run = run_check(trace, TINY)
    print(f"restarts: {report.strip()}", file=out)
    expect(passed, f"restart case must pass:\n{report}")
    mutants_fail(trace, TINY, out, {
        "restart held for a swap taken in its event cycle": lambda t: t.states.__setitem__(3, (326, INIT)),
        "retrain_req where START replaced the restart": lambda t: t.retrain.insert(1, 554),
        "no TRAIN_FAIL for a restart that START replaced": lambda t: t.irq.__setitem__(3, (557, 1)),
        "START and HALT in one cycle giving INIT": lambda t: t.states.__setitem__(7, (830, INIT)),
        "TRAIN_FAIL lost when HALT replaced the restart": lambda t: [t.irq.pop(7), t.irq.pop(7)],
        "START in the event cycle with retrain_req": lambda t: t.retrain.insert(1, 1382),
        "lowered LEN ending QUIET a beat late": lambda t: t.states.__setitem__(15, (1612, CANCEL)),
    })

    trace, values = monitor_case(out)
    passed, report, _ = run_check(trace, TINY)
    print(f"monitors: LEAK 15 from cycle {values['leak_at']}, MSE {values['first']} then {values['second']}; "
          f"{report.strip()}", file=out)
    expect(passed, f"monitor case must pass:\n{report}")
    mse0, snr0 = sec("REG_MSE0"), sec("REG_SNR0")

    def replace(address, cycle, data):
        def mutate(t):
            index = next(i for i, r in enumerate(t.read_data) if r[0] == cycle and r[1] == address)
            t.read_data[index] = (cycle, address, data, 0)
        return mutate
    from .sequencer import snr_code
    mutants_fail(trace, TINY, out, {
        "LEAK read in the decision cycle": replace(mse0, values["leak_at"] + 2, values["old_second"]),
        "SNR one cycle behind MSE": replace(snr0, values["leak_at"] + 2, values["late_snr"]),
        "SNR in the first cycle after reset from MSE 0": replace(snr0, 3, snr_code(0)),
    })

    trace, probes = held_case(out)
    passed, report, _ = run_check(trace, TINY)
    print(f"held decisions: hold ends at decision {TINY.held}, MSE of decisions "
          f"{', '.join(str(n) for n, *_ in probes)}; {report.strip()}", file=out)
    expect(passed, f"held case must pass:\n{report}")
    mutants_fail(trace, TINY, out, {
        f"decision {n} {'held' if n < TINY.held else 'made'} with the other level": replace(mse0, cycle, wrong)
        for n, cycle, _, wrong in probes
    })

    trace = reduced_lead_case(out)
    passed, report, _ = run_check(trace, TINY)
    print(f"reduced FFE: {report.strip()}", file=out)
    expect(passed, f"reduced FFE case must pass:\n{report}")
    from .check import Watch
    watch = Watch(sec("LIVE_BASE") + 1, ("echo", 0, 1), 250, 400)
    report = io.StringIO()
    check(parse(format_trace(trace).splitlines()), TINY, out=report, watch=watch)
    changes = [(cycle, cause) for cycle, cause, *_ in watch.changes]
    print(f"  watch of echo tap 1: {changes}", file=out)
    expect(changes == [(306, "echo update decided in cycle 303")], "the watch did not show the one update")
    level = trace.read_data[1][2]
    mutants_fail(trace, TINY, out, {
        "update landing on the group of T0(j + 25)": lambda t: [
            t.read_data.__setitem__(1, t.read_data[1][:2] + (0, 0)),
            t.read_data.__setitem__(7, t.read_data[7][:2] + (level, 0))],
    })

    trace, adapting = drain_case(out)
    passed, report, _ = run_check(trace, TINY)
    print(f"drain: {report.strip()}", file=out)
    expect(passed, f"drain case must pass:\n{report}")
    mutants_fail(trace, TINY, out, {
        "adaptation resumed when reset_req fell": lambda t: t.decisions.update(adapting),
    })

    trace, build = capture_init_case(out)
    passed, report, _ = run_check(trace, build)
    print(f"snapshot over INIT: {report.strip()}", file=out)
    expect(passed and "2 compared" in report, f"snapshot case must pass:\n{report}")
    packets = trace.packets()
    second = len(packets[0])
    mutants_fail(trace, build, out, {
        "CAPTURE_BUSY low in the last transfer cycle": lambda t: t.read_data.__setitem__(
            0, t.read_data[0][:2] + (0, 0)) if t.read_data[0][1] == sec("REG_STATUS") else None,
        "CAPTURE_DONE a cycle early": lambda t: t.irq.__setitem__(1, (t.irq[1][0] - 1, 1)),
        "snapshot tap neither old nor zero": lambda t: t.diag.__setitem__(
            second + 1, t.diag[second + 1][:1] + (t.diag[second + 1][1] ^ 1 << 96,) + t.diag[second + 1][2:]),
    })


def test_train(out):
    """Sequencer timelines against hand-worked cases."""
    snr_case(out)
    timing_loop_case(out)
    clarified_cases(out)
    trace, build = capture_case(out)
    passed, report, _ = run_check(trace, build)
    print(f"snapshot: {report.strip()}", file=out)
    expect(passed and "1 compared" in report, f"snapshot case must pass:\n{report}")
    mutants_fail(trace, build, out, {
        "snapshot word": lambda t: t.diag.__setitem__(2, t.diag[2][:1] + (t.diag[2][1] ^ 1 << 40,) + t.diag[2][2:]),
        "snapshot sample index": lambda t: t.diag.__setitem__(0, t.diag[0][:1] + (t.diag[0][1] + (8 << 64),)
                                                               + t.diag[0][2:]),
        "snapshot empty": lambda t: t.diag.__setitem__(3, t.diag[3][:4] + (1,)),
        "packet missing": lambda t: [t.diag.pop() for _ in range(4)],
    })

    for name, case in (("master", master_case), ("slave", slave_case)):
        trace = case(out)
        passed, report, run = run_check(trace, TINY)
        print(f"{name}: {report.strip()}", file=out)
        expect(passed, f"{name} case must pass:\n{report}")
        expect(run.retrain, f"{name} case made no restart")

        # the first reset cycle may still show a power-up retrain_req
        powered = parse(format_trace(trace).splitlines())
        powered.retrain.insert(0, powered.resets[0])
        passed, report, _ = run_check(powered, TINY)
        print(f"  retrain_req high in the first reset cycle: {'passed' if passed else 'failed'}", file=out)
        expect(passed, f"{name} case with retrain_req in the first reset cycle must pass:\n{report}")

        states = trace.states
        middle = len(states) // 2
        mutants_fail(trace, TINY, out, {
            "retrain_req in the second reset cycle": lambda t: t.retrain.insert(0, t.resets[1]),
            "retrain_req in the first cycle after reset": lambda t: t.retrain.insert(0, t.resets[-1] + 1),
            "state change a cycle late": lambda t: t.states.__setitem__(
                middle, (states[middle][0] + 1, states[middle][1])),
            "last state change a cycle early": lambda t: t.states.__setitem__(
                -1, (states[-1][0] - 1, states[-1][1])),
            "retrain_req a cycle late": lambda t: t.retrain.__setitem__(0, t.retrain[0] + 1),
            "retrain_req missing": lambda t: t.retrain.pop(),
            "irq a cycle early": lambda t: t.irq.__setitem__(1, (t.irq[1][0] - 1, 1)),
        })
        if name == "slave":
            refused = next(i for i, (_, r) in enumerate(trace.write_answers) if r == SLVERR)
            mutants_fail(trace, TINY, out, {
                "rate change during a swap answered OKAY": lambda t: t.write_answers.__setitem__(
                    refused, (t.write_answers[refused][0], OKAY)),
            })
        if name == "master":
            def changed(address, data_of):
                def mutate(t):
                    index = next(i for i, r in enumerate(t.read_data) if r[1] == address)
                    t.read_data[index] = t.read_data[index][:2] + (data_of(t.read_data[index][2]),) + \
                        t.read_data[index][3:]
                return mutate
            mutants_fail(trace, TINY, out, {
                "TRAIN_STATE read wrong": changed(sec("REG_STATUS"), lambda data: data ^ 0x100),
                "hold value a cycle early": changed(sec("LIVE_BASE") + sec("OFS_FFE") + TINY.ffe_pre - 1,
                                                    lambda data: 0x1234),
                "hold value a cycle late": lambda t: t.read_data.__setitem__(
                    *next((i, r[:2] + (0, 0)) for i, r in enumerate(t.read_data) if r[2] == 0x1234)),
                "divergence only when the count equals DIV_COUNT": lambda t: [
                    t.states.pop(), t.retrain.pop(), t.irq.pop()],
                "phase_code a cycle late": lambda t: t.phases.__setitem__(2, (t.phases[2][0] + 1, t.phases[2][1])),
                "PHASE read one code off": changed(sec("REG_PHASE"), lambda data: (data + 1) & 0x7F),
            })


# model_adapt: the model against the scalar reference on random tiny runs

SMALL = Build(echo_taps=16, next_taps=8, fext_taps=6, ffe_taps=6, ffe_pre=2, dfe_taps=7)


def hold_word(value, source):
    """FFE_HOLD with ENABLE and the given SOURCE."""
    return value & 0x3FFFF | 1 << 31 | source << 30


def random_adapting_trace(build, rng, rate, master, count=2600, rule=None):
    """A run that trains with random steps, freezes from every source, restarts and swaps.

    With rule (a random generator of its own) the canceller step rule is on, its
    offsets and W cap changed in mid-run."""
    trace = new_trace(build)
    step = 2 if rate == 200 else 1
    filtered = int(rng.integers(0, 2))

    def shifts(low=3, high=12):
        return [int(s) if rng.random() > 0.1 else 31 for s in rng.integers(low, high, 4)]

    items = [(CTRL, ctrl_word(RATE=rate == 200, MASTER=master, FILTERED=filtered)),
             (sec("REG_CANCEL_LEN"), int(rng.integers(400, 450))),
             (sec("REG_EQUALIZE_LEN"), int(rng.integers(150, 250))), (GEAR_LEN_ADDRESSES[0], int(rng.integers(100, 150))),
             # one gain gear of 60 beats, then the other taps join
             (GEAR_LEN_ADDRESSES[1], 60 | 1 << sec("GAIN_GEARS_LSB")),
             (sec("REG_CANCEL_CHECK"), 0), (sec("REG_MSE_EQ"), 0xFFFFFF), (sec("REG_MSE_DIV"), 0xFFFFFF),
             (sec("REG_MSE_CFG"), int(rng.integers(6, 9))),
             (sec("REG_CLIP_CFG"), 200 | int(rng.integers(1, 12)) << 16),
             # the runs at 200 MBd keep the live value, those at 400 MBd hold VALUE
             (sec("REG_FFE_HOLD"), hold_word(int(rng.integers(-3000, -100)), int(rate == 200)))]
    if rate == 200:
        # no detector pair, so every eye is open and the loop starts, and with it the kept hold
        items.append((sec("REG_TIMING_CFG"), 0x0010_0800))
    # gentle canceller steps in CANCEL, so that its check passes often enough
    # canceller steps coarse enough for CANCEL to pass, the rest fine enough not to diverge
    cancel = [int(rng.integers(7 + g, 9 + g)) for g in range(4)]
    # and past P of each class often enough that the dither words run
    ranges = {"echo": (8, 22), "next": (8, 22), "fext": (10, 26), "ffe": (12, 24), "dfe": (10, 26)}
    for name, (low, high) in ranges.items():
        for row in range(3):
            if row == 0:
                word = cancel if name in ("echo", "next") else shifts(low, high) if rng.random() < 0.3 else 31
            else:
                word = shifts(low, high)
            items += step_items(name, row, word)
    cycle = add_writes(trace, 3, items)
    coefs = random_coefficients(build, rng, scale=0.02)
    coefs.values["ffe"][:, build.ffe_pre] = 1 << (sec("FFE_COEF_FRAC"))
    if build.thp:
        coefs.values["thp"] = rng.integers(-3000, 3000, (PAIRS, sec("THP_TAPS")))
    load_shadow(trace, build, cycle + 1, coefs)

    first = 400
    cycles = first + step * np.arange(count)
    txsym = rng.integers(0, 16, (count, PAIRS))
    levels = 2 * txsym - 15
    x = np.zeros((count, PAIRS), dtype=np.int64)
    # echo at tap 0, NEXT from the next pair at tap 1, and a faint PAM2 partner
    x[8:] = 2 * levels[:-8]
    x[9:] += np.roll(levels[:-9], -1, axis=1) // 2
    x += (2 * rng.integers(0, 2, (count, PAIRS)) - 1) + rng.integers(-1, 2, (count, PAIRS))
    spikes = rng.integers(300, count, 6)
    x[spikes, rng.integers(0, PAIRS, 6)] = 240
    x = np.clip(x, -512, 511)
    add_beats(trace, cycles, x, txsym)

    # events in mid-run, each at a random beat, spread over a longer run
    def at(low, high):
        scale = count / 2600
        return int(cycles[int(rng.integers(int(low * scale), int(high * scale)))])

    freeze = at(300, 1800)
    add_writes(trace, freeze, [(CTRL, ctrl_word(RATE=rate == 200, MASTER=master, FILTERED=filtered, FREEZE=1))])
    add_writes(trace, freeze + int(rng.integers(20, 80)),
               [(CTRL, ctrl_word(RATE=rate == 200, MASTER=master, FILTERED=1 - filtered))])
    add_writes(trace, at(250, 2000), [*step_items("ffe", 2, shifts(12, 24)),
                                      *step_items("echo", 1, shifts(8, 22))])
    add_writes(trace, at(700, 2100), [(CMD, SWAP_BOTH if build.thp else SWAP_RX)])
    request = at(2250, 2450)
    trace.reset_req = [(request, 1), (request + int(rng.integers(5, 40)), 0)]
    restart = at(2200, 2350)
    add_writes(trace, restart, [(CMD, START)])
    if rng.random() < 0.5:
        add_writes(trace, restart + 6, [(CMD, HALT)])
        add_writes(trace, restart + 60, [(CMD, START)])

    # INIT main tap and the filtered error shift, changed while the line runs
    taken = {w[0] for w in trace.writes}

    def free(cycle):
        while cycle in taken:
            cycle += 1
        taken.add(cycle)
        return cycle

    add_writes(trace, free(5), [(REG_FFE_INIT, int(rng.integers(0x0800, 0x9000)))])
    if rule is not None:
        def rule_at(low, high):
            scale = count / 2600
            return int(cycles[int(rule.integers(int(low * scale), int(high * scale)))])

        add_writes(trace, free(6), [(sec("REG_STEP_RULE"), 1)])
        for low, high in ((0, 300), (300, 1200), (1200, 2400)):
            offsets = [int(v) & 0x3FF for v in rule.integers(-80, 60, 2)]
            add_writes(trace, free(rule_at(low, high)), [(sec("REG_STEP_OFFSET"), offsets[0] | offsets[1] << 16)])
        # a cap low enough to be reached, then one far above every W
        add_writes(trace, free(rule_at(100, 600)), [(sec("REG_W_CAP"), int(rule.integers(1, 8)))])
        add_writes(trace, free(rule_at(1600, 2200)), [(sec("REG_W_CAP"), 0xFFFFFFFF)])
    add_writes(trace, free(at(1900, 2150)), [(REG_FFE_INIT, int(rng.integers(0x0800, 0x9000)))])
    for _ in range(3):
        add_writes(trace, free(at(300, 2400)), [(REG_FILT_CFG, int(rng.integers(0, 16)))])
    trace.end = int(cycles[-1]) + 30
    return trace, x, txsym, cycles


def random_track_trace(build, rng, rate, master, count):
    """A THP run as above whose first EXCHANGE arms both ends, so FEXT adapts in TRACK on the rebuild."""
    from .sequencer import EXCHANGE

    trace, x, txsym, cycles = random_adapting_trace(build, rng, rate, master, count)
    # The swap of the random run goes, because after the armed swap the shadow precoder holds
    # the old live set, which the reference does not follow. Runs 5 and 6 cover swaps.
    trace.writes = [w for w in trace.writes if not (w[1] == CMD and w[2] == SWAP_BOTH)]
    taken = {w[0] for w in trace.writes}

    def free(cycle):
        while cycle in taken:
            cycle += 1
        taken.add(cycle)
        return cycle

    add_writes(trace, free(int(cycles[0]) - 8), [(sec("REG_EXCHANGE_LEN"), int(rng.integers(60, 120)))])
    run = Run(trace, build)
    run.replay()
    run.expected()
    entry = next(c for c, state in run.engines[0].timeline if state == EXCHANGE)
    add_writes(trace, free(entry + 4), [(CMD, 1 << sec("CMD_ARM"))])
    add_writes(trace, free(entry + 12), [(sec("REG_LINK"), 1)])
    return trace, x, txsym, cycles


def compare_with_reference(trace, build, x, txsym, cycles, out, label):
    from .scalar_adapt import ScalarAdapt

    run = Run(trace, build)
    run.replay()
    _, txdac = run.expected()
    engine = run.engines[0]
    reference = ScalarAdapt(build, cycles, x, txsym, trace.writes, engine.timeline, engine.gears,
                            engine.init_entries, [(s["write"], s["swap_class"]) + ((s["start"],) if s["i0"] is None else ())
                             for s in run.swaps], trace.reset_req_at,
                            engine.seq.state, engine.stop, [0] * PAIRS, [0] * PAIRS, 200, engine.settled_changes)
    reference.run()
    wrong = []
    for n in range(engine.decisions):
        _, softs, _, indices = reference.decision(n)
        if engine.index[n].tolist() != indices or engine.soft[n].tolist() != softs:
            wrong.append(n)
    for name in ("echo", "next", "fext", "ffe", "dfe") + (("tfb",) if build.thp else ()):
        final = np.array(reference.history[name].banks[-1])
        differs = np.nonzero(final != run.live.values[name])
        expect(not len(differs[0]), f"{label}: live {name} differs at taps {differs[0][:4].tolist()}: "
                                    f"model {run.live.values[name][differs][:4].tolist()}, "
                                    f"reference {final[differs][:4].tolist()}")
    words = list(range(28)) + list(range(32, 40 if build.thp else 36))
    expect([int(engine.rho[i]) for i in words] == [reference.rho[i] for i in words],
           f"{label}: dither words differ at the end")
    expect(not wrong, f"{label}: {len(wrong)} decisions differ, first {wrong[:1]}: model "
                      f"{engine.index[wrong[0]].tolist() if wrong else ''} {engine.soft[wrong[0]].tolist() if wrong else ''}, "
                      f"reference {reference.decision(wrong[0])[3] if wrong else ''} {reference.decision(wrong[0])[1] if wrong else ''}")
    if build.thp:
        from .fixed import unpack

        for m, cycle in enumerate(cycles):
            word, known, _ = txdac[int(cycle) + sec("TXDAC_LAT")]
            seen = [int(v) for v in unpack(word, sec("TXDAC_W"), PAIRS)]
            expect(known and seen == reference.precoded(m),
                   f"{label}: precoded beat {m} {seen if known else 'unknown'}, reference {reference.precoded(m)}")
    monitors = (engine.seq.mse, engine.seq.raw, engine.seq.res)
    expect(list(monitors) == [reference.mse, reference.raw, reference.res],
           f"{label}: monitors {monitors}, reference {reference.mse, reference.raw, reference.res}")
    states = sorted({s for _, s in engine.timeline})
    if build.thp:
        folds = int((np.abs(engine.hat[engine.pad:engine.pad + engine.decisions]) > 15).sum())
        precoded = np.array([reference.precoded(m) for m in range(len(cycles))])
        wraps = int((np.abs(precoded) > 15 * 32).sum())
        print(f"{label}: {folds} unfolded decisions outside PAM16, {wraps} precoded values past level 15", file=out)
        expect(folds > 0 and wraps > 0, f"{label}: the run never folded or never wrapped")
    print(f"{label}: {engine.decisions} decisions and every live word agree; states {states}, "
          f"INIT entries {len(engine.init_entries)}, swaps {len(run.swaps)}, holds {reference.holds} "
          f"({reference.keeps} of the live value), "
          f"updates {reference.landed}, dithered updates by word {reference.dithered}, "
          f"frozen decisions by {reference.frozen_by}", file=out)
    return states, reference


def test_adapt(out):
    """The model's adaptation against the scalar reference at both rates, in both builds."""
    seen_states = set()
    frozen = set()
    holds = 0
    dithered = set()
    keeps = 0
    thp = SMALL.with_params(thp=1)
    rules = {9: 3, 10: 6}
    rule_stats = dict(stopped=0, capped=0, fractions=set(), states=set())
    gain_updates = 0
    for seed, rate, master, build in ((1, 400, 1, SMALL), (2, 200, 0, SMALL), (3, 400, 0, SMALL), (4, 200, 1, SMALL),
                                      (5, 400, 1, thp), (6, 200, 0, thp), (7, 400, 1, thp), (8, 200, 1, thp),
                                      (9, 400, 0, SMALL), (10, 200, 0, thp)):
        # runs 9 and 10 repeat runs 3 and 6 with the canceller step rule on
        rng = np.random.default_rng(100 + rules.get(seed, seed))
        rule = np.random.default_rng(200 + seed) if seed in rules else None
        # the slave at 200 MBd runs long enough after its restart for the loop to lock
        count = 14000 if (seed, rate) == (2, 200) else 2600
        if seed in (7, 8):
            trace, x, txsym, cycles = random_track_trace(build, rng, rate, master, 4200)
        else:
            trace, x, txsym, cycles = random_adapting_trace(build, rng, rate, master, count, rule)
        label = f"run {seed} at {rate} MBd" + (" (THP)" if build.thp else "") + (" (step rule)" if rule else "")
        states, reference = compare_with_reference(trace, build, x, txsym, cycles, out, label)
        if seed in rules:
            rule_updates = reference.rule_shifts
            shifts = [s for _, _, _, echo, nxt in rule_updates for s in echo + nxt]
            stopped = sum(s is None for s in shifts)
            print(f"{label}: {len(rule_updates)} updates by the rule, quarter-bit shifts "
                  f"{min(s for s in shifts if s is not None)} to {max(s for s in shifts if s is not None)}, "
                  f"{stopped} stopped by the rule, {reference.capped} additions at the W cap", file=out)
            expect(len(rule_updates) > 500, f"{label}: the rule made too few updates")
            rule_stats["stopped"] += stopped
            rule_stats["capped"] += reference.capped
            rule_stats["fractions"] |= {s % 4 for s in shifts if s is not None}
            rule_stats["states"] |= {reference.state(c) for c, *_ in rule_updates}
        if seed in (7, 8):
            track_fext = reference.track_fext
            track = [n for n in range(len(reference.rebuilt_values))
                     if reference.state(reference.t0[n + build.ffe_pre] + 10) == TRACK]
            differ = sum(reference.rebuilt(n) != [32 * u for u in reference.decision(n)[0]] for n in track)
            print(f"{label}: {len(track_fext)} FEXT updates in TRACK, {differ} of {len(track)} TRACK decisions "
                  f"with a rebuilt w other than 32 u", file=out)
            expect(len(track_fext) > 100 and differ > 100, f"{label}: FEXT never adapted on the rebuild in TRACK")
        seen_states.update(states)
        frozen.update(reference.frozen_by)
        holds += reference.holds
        dithered.update(reference.dithered)
        keeps += reference.keeps
        gain_updates += reference.gain_updates
    # echo, NEXT, FEXT, FFE and DFE by their first word
    expect({0, 4, 16, 28, 32} <= dithered, f"some updaters never used their dither word: {sorted(dithered)}")
    expect({CANCEL, EQUALIZE, TRACK} <= seen_states, f"the runs never adapted in every state: {seen_states}")
    expect(frozen == {"FREEZE", "swap", "reset_req", "clip"}, f"freeze sources seen: {sorted(frozen)}")
    expect(holds > 0, "the first precursor hold never acted")
    expect(keeps > 0, "no hold kept the tap's own live value")
    expect(gain_updates > 0, "no FFE update was made in a gain gear")
    expect(rule_stats["stopped"] and rule_stats["capped"] and rule_stats["fractions"] == {0, 1, 2, 3} and
           rule_stats["states"] == {CANCEL, EQUALIZE, TRACK}, f"the step rule runs left cases out: {rule_stats}")


# model_filtered: the canceller gradient through the FFE

class TrackFrom:
    """Sequencer that shows TRACK from a given cycle on, with its monitors running."""

    def __init__(self, first):
        self.first = first

    def __call__(self, flush):
        from .sequencer import Sequencer

        first = self.first

        class Held(Sequencer):
            def advance(self, cycle, *args):
                super().advance(cycle, *args)
                if cycle + 1 >= first:
                    self.state = TRACK
                return []
        return Held(flush)


def filtered_run(filtered, out):
    """Echo taps started with errors alternating in sign, adapting in TRACK on the slicer error.

    The partner sends a constant level 11 (5 ADC LSB through FFE taps 0.6, 1,
    0.6), there is no echo, so the slicer error is the FFE output of the echo
    tap errors alone. Returns the tap error norm at the start and the end."""
    from . import adapt

    build = Build(echo_taps=16, next_taps=8)
    trace = new_trace(build)
    count = 16000
    first = 8000
    # master mode, so the first precursor is not held, a shift that keeps
    # the FFE copy of the unity main tap below saturation, and the fixed echo
    # step of the table rather than the step rule
    items = [(CMD, HALT), (CTRL, ctrl_word(MASTER=1, FILTERED=filtered)), (sec("REG_MSE_DIV"), 0xFFFFFF),
             (REG_FILT_CFG, 9), (sec("REG_STEP_RULE"), 0),
             *step_items("echo", 2, 14)]
    items += [item for name in ("next", "fext", "ffe", "dfe") for row in range(3) for item in step_items(name, row, 31)]
    cycle = add_writes(trace, 3, items)
    values = random_coefficients(build, np.random.default_rng(1), scale=0.0).values
    start = 40 * (-1) ** np.arange(build.echo_taps)
    values["echo"][:] = start
    unity = 1 << sec("FFE_COEF_FRAC")
    values["ffe"][:, build.ffe_pre - 1] = int(0.6 * unity)
    values["ffe"][:, build.ffe_pre] = unity
    values["ffe"][:, build.ffe_pre + 1] = int(0.6 * unity)
    from .coef import CoefficientSet
    cycle = load_shadow(trace, build, cycle + 1, CoefficientSet(values))
    add_writes(trace, cycle + 1, [(CMD, SWAP_RX)])
    rng = np.random.default_rng(7)
    x = np.full((count, PAIRS), 5, dtype=np.int64)
    add_beats(trace, first + np.arange(count), x, rng.integers(0, 16, (count, PAIRS)))
    trace.end = first + count + 30

    saved = adapt.Sequencer
    adapt.Sequencer = TrackFrom(first + 400)
    try:
        run = Run(trace, build)
        run.replay()
        run.expected()
    finally:
        adapt.Sequencer = saved
    engine = run.engines[0]
    expect(len(run.swaps) == 1, "the start set was not swapped in")
    final = run.live.values["echo"] >> sec("GUARD_W")
    begin = float(np.linalg.norm(np.tile(start, (PAIRS, 1))))
    end = float(np.linalg.norm(final))
    decided = engine.index[1000:]
    right = float(np.mean(decided == 13))
    return begin, end, right


def test_filtered(out):
    """With FFE taps 0.6, 1, 0.6 the echo tap error decays on the filtered error and grows on the plain one."""
    results = {}
    for filtered in (1, 0):
        begin, end, right = filtered_run(filtered, out)
        name = "filtered" if filtered else "plain"
        results[name] = end / begin
        print(f"{name} error: echo tap error norm {begin:.0f} -> {end:.0f} (x{end / begin:.2f}), "
              f"decisions on the partner's level {right:.3f}", file=out)
    expect(results["filtered"] < 0.5, "the tap error did not decay on the filtered error")
    expect(results["plain"] > 1.5, "the tap error did not grow on the plain error")


# model_twin: the bit-accurate start-up against its floating-point twin and the MMSE bound

def startup_trace(model, build, lengths, track, master, seed=5):
    """A start-up from reset on a cable, with the partner taking its turns on our timeline.

    lengths are CANCEL_LEN, EQUALIZE_LEN and GEAR_LEN_0 to 2; the step table keeps its
    reset values and the checks pass on any progress, so the timeline is fixed.
    Returns the trace, the samples, our symbols and the first beat of each state."""
    from .cable import simulate
    from .sec_model import level

    cancel, equalize, gear = lengths
    init = sec("INIT_BEATS") + build.flush
    first_turn, second_turn = init, init + cancel
    ours_from = first_turn if master else second_turn
    theirs_from = second_turn if master else first_turn
    equalize_from = init + 2 * cancel
    track_from = equalize_from + equalize
    count = track_from + track
    rng = np.random.default_rng(seed)
    txsym = rng.integers(0, 16, (count, PAIRS))
    far = rng.integers(0, 16, (count, PAIRS))

    # the partner is silent in INIT and in our CANCEL, and sends PAM2 in EQUALIZE
    far_levels = level(far)
    far_levels[:init] = 0
    far_levels[ours_from:ours_from + cancel] = 0
    far_levels[equalize_from:track_from] = np.where(far[equalize_from:track_from] >= 8, 9, -9)
    line = level(txsym)
    line[theirs_from:theirs_from + cancel] = 0
    x = simulate(model, far_levels, line)

    trace = new_trace(build)
    add_writes(trace, 3, [(CTRL, ctrl_word(MASTER=master)), (sec("REG_CANCEL_LEN"), cancel),
                          (sec("REG_EQUALIZE_LEN"), equalize), *zip(GEAR_LEN_ADDRESSES, gear),
                          (sec("REG_CANCEL_CHECK"), 0), (sec("REG_MSE_EQ"), 0xFFFFFF),
                          (sec("REG_MSE_DIV"), 0xFFFFFF)])
    add_beats(trace, 40 + np.arange(count), x, txsym)
    trace.end = 40 + count + 20
    return trace, x, txsym, dict(cancel=ours_from, equalize=equalize_from, track=track_from, count=count)


def test_twin(out):
    """Start-up on the mid cable at 400 MBd, slave, at 64 echo and 32 NEXT taps with a line
    cut to those spans: the bit-accurate model against the floating-point twin of the same
    structure, steps and schedule, and both against the MMSE bound."""
    import bisect

    from .cable import generate
    from .float_model import FloatAdapt, snr_db
    from .mmse import solve

    build = Build(echo_taps=64, next_taps=32)
    model = generate("mid", 400, echo_taps=build.echo_taps, next_taps=build.next_taps)
    bound = solve(model, build=build).snr_db
    from .selftest_startup import reset_settings

    settings = reset_settings()
    lengths = (settings.cancel_len // 4, settings.equalize_len // 4, tuple(g // 4 for g in settings.gear_len))
    trace, x, txsym, starts = startup_trace(model, build, lengths, 8000, master=0)
    run = Run(trace, build)
    run.replay()
    run.expected()
    engine = run.engines[0]
    timeline, gears = engine.timeline, engine.gears
    expect([s for _, s in timeline] == [IDLE, INIT, QUIET, CANCEL, EQUALIZE, TRACK],
           f"the start-up did not run straight through: {timeline}")

    # the twin follows the model's state and gear timeline
    state_cycles, gear_cycles = [c for c, _ in timeline], [c for c, _ in gears]

    def schedule(cycle):
        return (timeline[bisect.bisect_right(state_cycles, cycle) - 1][1],
                gears[bisect.bisect_right(gear_cycles, cycle) - 1][1])
    steps = step_table(run.regs.words)
    from .fixed import sign_extend

    hold = int(sign_extend(run.regs.words[sec("REG_FFE_HOLD")] & 0x3FFFF, sec("COEF_W"))) / (1 << sec("FFE_COEF_FRAC"))
    twin = FloatAdapt(build, steps, schedule, filtered=True, master=False, hold=hold)
    twin_error, twin_residual = twin.run(x, txsym, 40 + np.arange(starts["count"]), engine.init_entries)

    # cancellation over the last quarter of our CANCEL, SNR over the last 4,000 decisions
    last = slice(starts["cancel"] + 3 * lengths[0] // 4, starts["cancel"] + lengths[0])
    raw = np.mean((engine.trimmed[last] / 4.0) ** 2)
    fixed_cancel = 10 * np.log10(raw / np.mean((engine.residual[engine.pad:][last] / 8.0) ** 2))
    twin_cancel = 10 * np.log10(raw / np.mean(twin_residual[last] ** 2))
    window = slice(engine.decisions - 4000, engine.decisions)
    fixed_snr = snr_db(engine.error[engine.pad:engine.pad + engine.decisions][window] / 256.0)
    twin_snr = snr_db(twin_error[window])
    print(f"cancellation at the end of CANCEL: model {fixed_cancel:.2f} dB, twin {twin_cancel:.2f} dB", file=out)
    print(f"slicer SNR in TRACK: model {fixed_snr:.2f} dB, twin {twin_snr:.2f} dB, MMSE bound {bound:.2f} dB "
          f"({bound - fixed_snr:.2f} dB above the model)", file=out)
    expect(abs(fixed_cancel - twin_cancel) < 1.0, "the twin's cancellation is more than 1 dB off the model's")
    expect(abs(fixed_snr - twin_snr) < 0.5, "the model's SNR is more than 0.5 dB off the twin's")
    expect(max(fixed_snr, twin_snr) < bound + 0.5, "an adapted SNR beats the MMSE bound")
