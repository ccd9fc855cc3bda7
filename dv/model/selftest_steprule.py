"""Self-test of the canceller step rule: model_steprule."""

import numpy as np

from . import steprule
from .check import Run
from .params import PAIRS, sec
from .selftest_adapt import (CTRL, SMALL, Failure, add_beats, add_writes, ctrl_word, expect, new_trace,
                             random_adapting_trace, step_items)
from .sequencer import CANCEL, EQUALIZE, INIT, TRACK

__all__ = ["Failure", "test_steprule"]

RULE = sec("REG_STEP_RULE")
OFFSET = sec("REG_STEP_OFFSET")
CAP = sec("REG_W_CAP")
WRITE_DELAY = 3

# The zero line: with no signal the residual stays 0, so every CANCEL update
# sees S = -32. Update i of a CANCEL phase (one beat a cycle) is decided in
# G = C + i - 1, C the first CANCEL cycle, and reads in G - 3 an Ares that holds
# the samples of T0(j) from C - 5 landed by then, i - 6 of them. With LEAK 2 it
# is armed from i = 10, and each armed update adds 2^8 (2^36 LSBs) to W. W in
# G - 3 holds the updates up to i - 5, so n = i - 14 armed ones, and the cap of
# 20 * 2^12 units of 2^-4 stops it at n = 20. The rule gives
# -16 + lg(n * 2^36) - 112 + OFFSET = 16 + lg(n) + OFFSET against table shifts
# of 25 (echo) and 26 (NEXT), and W = 0 gives the table shift.
ZERO_TABLE = {"echo": 25, "next": 26}
ZERO_OFFSET = {"echo": 80, "next": 84}
ZERO_CAP_UPDATES = 20
ZERO_LEAK = 2
ZERO_ARMED = 10
ZERO_FIRST_WEIGHT = 15
# shifts for n = 1 to 20, from lg(n) = 0, 4, 6, 8, 9, 10, 11, 12, 12, 13, 13, 14, 14, 15, 15, 16, 16, 16, 16, 17
ECHO_SHIFTS = [100, 100, 102, 104, 105, 106, 107, 108, 108, 109, 109, 110, 110, 111, 111, 112, 112, 112, 112, 113]
NEXT_SHIFTS = [104, 104, 106, 108, 109, 110, 111, 112, 112, 113, 113, 114, 114, 115, 115, 116, 116, 116, 116, 117]


def literal_cases(out):
    """The worked values of the specification and a few by hand."""
    for value, expected in ((1, 0), (3, 6), (7, 11), (48, 22), (1 << 47, 188), (20 << 36, 161)):
        expect(steprule.lg(value) == expected, f"lg({value}) is {steprule.lg(value)}, not {expected}")
    cases = [
        # Ares of three squared LSBs
        ((True, 3 << 14, 0, 0), 6),
        ((True, 0, 5, 5), -32),
        ((True, 1 << 40, 0, 0), 80),
        # M of one level squared (e = 256, lg 96) over a main tap of 5120 (lg 49)
        ((False, 0, 1 << 24, 5120), 22),
        ((False, 0, 1 << 24, -5120), 22),
        ((False, 0, 0, 5120), -32),
        # a main tap of 0 counts as 1
        ((False, 0, 1, 0), 24),
    ]
    for arguments, expected in cases:
        power = steprule.error_power(*arguments)
        expect(power == expected, f"S_p of {arguments} is {power}, not {expected}")
    for power, expected in ((-32, 1 << 36), (80, 256), (6, 181 << 19), (-1, 152 << 21)):
        expect(steprule.increment(power) == expected, f"the increment of S = {power} is "
                                                      f"{steprule.increment(power)}, not {expected}")
    # TRACK example: S = 6, W = 2^19, offset 12, table 17 gives sh = 91 (si 22, f 3)
    expect(steprule.shift_used(17, 6, 1 << 47, 12) == 91, "the worked rule shift is not 91")
    expect(steprule.shift_used(17, 6, 0, 12) == 68, "W = 0 must give the table shift")
    expect(steprule.shift_used(24, 6, 1 << 47, 12) == 96, "the table must cap the rule")
    expect(steprule.shift_used(31, -32, 0, 0) is None, "a table shift of 31 must stop the class")
    expect(steprule.shift_used(17, 80, (1 << 56) - 1, 511) is None, "si of 31 or more must stop the class")
    # (5 x + (rho mod 2^8)) >>> 8 with rho = 0x12345
    step = steprule.step(np.array([[100, -100, 0]]), np.array([91, 91, 91]), 17, np.full(3, 0x12345))
    expect(step.tolist() == [[2, -2, 0]], f"the step of sh = 91 is {step.tolist()}, not [[2, -2, 0]]")
    # si + 3 <= P: exact, 7 x * 2^(17 - 13)
    step = steprule.step(np.array([[3]]), np.array([41]), 17, np.array([0x12345]))
    expect(step.tolist() == [[336]], f"the step of sh = 41 is {step.tolist()}, not [[336]]")
    # accumulation at the cap, and a cap lowered below W
    expect(steprule.accumulate(19 << 36, -32, 20 << 12) == 20 << 36, "W must reach its cap")
    expect(steprule.accumulate(20 << 36, -32, 20 << 12) == 20 << 36, "W must stay at its cap")
    expect(steprule.accumulate(30 << 36, 80, 20 << 12) == 20 << 36, "a lowered cap must act at the next addition")
    print("worked values: lg, S_p, increments, shifts, steps and the cap agree", file=out)


def zero_line_trace(build):
    """A slave at 400 MBd with no signal, retraining after every failed CANCEL check."""
    trace = new_trace(build)
    count = 1000
    items = [(CTRL, ctrl_word(MASTER=0, AUTO_RETRAIN=1)),
             (sec("REG_CANCEL_LEN"), 40),
             (sec("REG_MSE_CFG"), ZERO_LEAK),
             (RULE, 1),
             (OFFSET, ZERO_OFFSET["echo"] | ZERO_OFFSET["next"] << 16),
             (CAP, ZERO_CAP_UPDATES << 12)]
    items += step_items("echo", 0, ZERO_TABLE["echo"]) + step_items("next", 0, ZERO_TABLE["next"])
    add_writes(trace, 3, items)
    first = 200
    cycles = first + np.arange(count)
    txsym = np.random.default_rng(7).integers(0, 16, (count, PAIRS))
    add_beats(trace, cycles, np.zeros((count, PAIRS), dtype=np.int64), txsym)
    add_writes(trace, first + 2, [(sec("REG_CMD"), 1 << sec("CMD_START"))])
    trace.end = int(cycles[-1]) + 30
    return trace


def logged_run(trace, build):
    run = Run(trace, build)
    run.rule_log = []
    run.replay()
    run.expected()
    return run


def phases_of(log):
    """Runs of consecutive logged updates in one state, split where the state or an INIT intervenes."""
    phases = []
    for entry in log:
        if phases and phases[-1][-1]["state"] == entry["state"] and entry["cycle"] == phases[-1][-1]["cycle"] + 1:
            phases[-1].append(entry)
        else:
            phases.append([entry])
    return phases


def zero_line_case(out):
    """Cold start, the step cap, W at its cap and the restart of W at every retrain, by hand."""
    build = SMALL
    run = logged_run(zero_line_trace(build), build)
    engine = run.engines[0]
    log = run.rule_log
    phases = [phase for phase in phases_of(log) if phase[0]["state"] == CANCEL]
    inits = len(engine.init_entries)
    expect(len(phases) >= 3 and inits >= 3, f"{len(phases)} CANCEL phases and {inits} INIT entries, "
                                            "the run must retrain at least twice")
    for number, phase in enumerate(phases):
        expect(len(phase) >= ZERO_FIRST_WEIGHT + ZERO_CAP_UPDATES, f"CANCEL phase {number} made {len(phase)} updates")
        for i, entry in enumerate(phase, start=1):
            residual, _, _, count, _ = entry["monitors"]
            expect(residual == [0] * PAIRS, f"phase {number} update {i}: Ares {residual}, the zero line must keep 0")
            expect(count == max(i - 6, 0), f"phase {number} update {i}: Ares holds {count} samples, "
                                           f"by hand {max(i - 6, 0)}")
            expect(entry["armed"] == (i >= ZERO_ARMED), f"phase {number} update {i}: armed {entry['armed']}")
            expect(entry["powers"] == [-32] * PAIRS, f"phase {number} update {i}: S {entry['powers']}")
            n = min(max(i - ZERO_FIRST_WEIGHT + 1, 0), ZERO_CAP_UPDATES)
            expect(entry["weights"] == [n << 36] * PAIRS,
                   f"phase {number} update {i}: W {entry['weights']}, by hand {n << 36}")
            echo = ECHO_SHIFTS[n - 1] if n else 4 * ZERO_TABLE["echo"]
            nxt = NEXT_SHIFTS[n - 1] if n else 4 * ZERO_TABLE["next"]
            expect(entry["echo"] == [echo] * PAIRS and entry["next"] == [nxt] * PAIRS,
                   f"phase {number} update {i}: shifts {entry['echo']} {entry['next']}, by hand {echo} {nxt}")
    print(f"zero line: {len(phases)} CANCEL phases of {[len(p) for p in phases]} updates, each from W = 0, "
          f"armed from update {ZERO_ARMED}, capped at {ZERO_CAP_UPDATES} updates, shifts as worked by hand",
          file=out)


def register_at(trace, address, cycle, reset):
    """A register word as it stands in cycle, from the writes that took effect by then."""
    value = reset
    for taken, where, data, _ in trace.writes:
        if where == address and taken + WRITE_DELAY <= cycle:
            value = data
    return value


def quarter_log(value):
    lead = value.bit_length() - 1
    return 4 * lead + (4 * value >> lead) % 4


def line_case(out):
    """A line that trains with the rule on, every update recomputed from what it read."""
    build = SMALL
    rng = np.random.default_rng(103)
    trace, _, _, _ = random_adapting_trace(build, rng, 400, 0, 2600, np.random.default_rng(209))
    run = logged_run(trace, build)
    engine = run.engines[0]
    log = run.rule_log
    init_cycles = set()
    for (cycle, state), (after, _) in zip(engine.timeline, engine.timeline[1:] + [(engine.stop + 1, None)]):
        if state == INIT:
            init_cycles.update(range(cycle, after))

    # W_p as it stands in every cycle, from the increments of the logged updates
    landings = {}
    for entry in log:
        _, _, _, cancel_count, mse_count = entry["monitors"]
        leak = register_at(trace, sec("REG_MSE_CFG"), entry["cycle"] - 3, sec("MSE_CFG_RESET")) & 15
        entry["recomputed armed"] = (cancel_count if entry["state"] == CANCEL else mse_count) >= 1 << leak
        expect(entry["armed"] == entry["recomputed armed"], f"update in cycle {entry['cycle']}: armed "
                                                            f"{entry['armed']}, recomputed {not entry['armed']}")
        if entry["tables"][0] != steprule.STOP and entry["armed"]:
            landings[entry["cycle"] + 1] = entry["powers"]
    weight = [0] * PAIRS
    standing = {}
    for cycle in range(engine.start, engine.stop + 1):
        standing[cycle] = list(weight)
        if cycle in landings:
            cap = register_at(trace, CAP, cycle, sec("W_CAP_RESET")) << 24
            for p, power in enumerate(landings[cycle]):
                table = (256, 215, 181, 152)[power % 4]
                weight[p] = min(weight[p] + (table << (20 - power // 4)), cap)
        if cycle in init_cycles:
            weight = [0] * PAIRS

    boundary = None
    states = set()
    for number, entry in enumerate(log):
        cycle = entry["cycle"]
        residual, mse, main, _, _ = entry["monitors"]
        powers = []
        for p in range(PAIRS):
            if entry["state"] == CANCEL:
                power = quarter_log(residual[p]) - 56 if residual[p] else -32
            else:
                power = quarter_log(mse[p]) - 2 * quarter_log(max(abs(main[p]), 1)) + 24 if mse[p] else -32
            powers.append(min(80, max(-32, power)))
        expect(entry["powers"] == powers, f"update in cycle {cycle}: S {entry['powers']}, recomputed {powers}")
        weights = standing[cycle - 3] if entry["armed"] else [0] * PAIRS
        expect(entry["weights"] == weights, f"update in cycle {cycle}: W {entry['weights']}, recomputed {weights}")
        word = register_at(trace, OFFSET, cycle - 1, sec("STEP_OFFSET_RESET"))
        for name, lsb, table in (("echo", 0, entry["tables"][0]), ("next", 16, entry["tables"][1])):
            offset = (word >> lsb & 0x3FF) - (0x400 if word >> (lsb + 9) & 1 else 0)
            shifts = []
            for p in range(PAIRS):
                shift = None
                if table != 31:
                    shift = 4 * table
                    if weights[p]:
                        shift = max(shift, powers[p] // 2 + quarter_log(weights[p]) - 112 + offset)
                    shift = shift if shift < 124 else None
                shifts.append(shift)
            expect(entry[name] == shifts, f"update in cycle {cycle}: {name} shifts {entry[name]}, recomputed {shifts}")
        states.add(entry["state"])
        if number and log[number - 1]["state"] == CANCEL and entry["state"] == EQUALIZE:
            boundary = number
    expect(states == {CANCEL, EQUALIZE, TRACK}, f"the rule ran in states {sorted(states)} only")
    expect(boundary is not None, "no update crossed from CANCEL into EQUALIZE")
    # the first update on an armed M after that, with no INIT between, reads the W that CANCEL left
    before = log[boundary - 1]
    after = next((entry for entry in log[boundary:] if entry["armed"]), None)
    expect(after is not None and not any(before["cycle"] < init <= after["cycle"] for init in engine.init_entries),
           "M was never armed after CANCEL before the next INIT")
    expect(before["armed"] and all(before["weights"]) and
           all(a >= b for a, b in zip(after["weights"], before["weights"])),
           f"W must carry over from CANCEL ({before['weights']}) to the first armed update after it "
           f"({after['weights']})")
    unarmed = sum(1 for entry in log[boundary:] if entry["cycle"] < after["cycle"])
    print(f"line: {len(log)} updates recomputed from their monitors; after CANCEL (S {before['powers']}) "
          f"{unarmed} updates take the table while M fills, then S is {after['powers']} in "
          f"{'EQUALIZE' if after['state'] == EQUALIZE else 'TRACK'} with W carried over", file=out)


def test_steprule(out):
    literal_cases(out)
    zero_line_case(out)
    line_case(out)
