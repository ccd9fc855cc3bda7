#!/usr/bin/env python3
"""Writes the canceller step rule case for tb_step_rule: stimulus of one
victim pair and the shifts and weight the specification gives, cycle by cycle.

The reference follows the section "Canceller steps" of doc/interface.rst:
quarter-bit logarithms, the error power of CANCEL and of the other states, the
weight with its cap, and the cycles G - 3, G - 1, G and G + 1 of the update
decided in G."""

import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from model.params import sec  # noqa: E402

IDLE, INIT, CANCEL, QUIET, EQUALIZE, TRACK = 0, 1, 2, 3, 4, 5
S_MIN, S_MAX = -32, 80
TALLY = {"rule": 0, "table": 0, "unarmed": 0}
TABLE = (256, 215, 181, 152)
W_BITS = 56
POWER_BITS = 39


def lg(x):
    """Leading one L and the two bits below it, in quarter bits."""
    assert x > 0
    lead = x.bit_length() - 1
    return 4 * lead + ((4 * x) >> lead) % 4


def error_power(state, ares, mse, tap):
    if state == CANCEL:
        if ares == 0:
            return S_MIN
        power = lg(ares) - 56
    else:
        if mse == 0:
            return S_MIN
        size = abs(tap - (1 << 18) if tap >> 17 else tap)
        power = lg(mse) - 2 * lg(max(size, 1)) + 24
    return min(S_MAX, max(S_MIN, power))


def increment(power):
    whole = power // 4
    return TABLE[power - 4 * whole] << (20 - whole)


def rule_shift(power, weight, offset):
    return power // 2 + lg(weight) - 112 + offset


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


# Worked values of the specification
assert [lg(v) for v in (1, 3, 7, 48)] == [0, 6, 11, 22]
assert error_power(CANCEL, 3 << 14, 0, 0) == 6
assert increment(-32) == 1 << 36 and increment(80) == 256
assert rule_shift(6, 1 << 47, 12) == 91 and (91 // 4, 91 % 4) == (22, 3)


class Case:
    """Cycle-by-cycle stimulus. Every list holds the value of one cycle."""

    def __init__(self):
        self.rows = []
        self.now = dict(reset=0, state=IDLE, ares=0, mse=0, tap=0, res_armed=0, error_armed=0,
                        adds=0, table_echo=31,
                        table_next=31, enable=0, offset_echo=12, offset_next=12,
                        cap=sec("W_CAP_RESET"))

    def run(self, cycles, **changes):
        self.now.update(changes)
        for _ in range(cycles):
            self.rows.append(dict(self.now))

    def step(self, cycles, every=1, **changes):
        """Cycles with an update decision every `every` cycles."""
        self.now.update(changes)
        for index in range(cycles):
            row = dict(self.now)
            row["adds"] = int(index % every == 0)
            self.rows.append(row)
        self.now["adds"] = 0


def build():
    case = Case()
    cap_reset = sec("W_CAP_RESET")

    # Reset, IDLE and INIT
    case.run(4, reset=1)
    case.run(6, reset=0)
    case.run(12, state=INIT, enable=1)

    # Cold start in CANCEL: table steps until the residual average arms, then
    # the rule on a falling residual, with a zero average first
    case.step(8, state=CANCEL, ares=1 << 20, table_echo=10, table_next=11)
    case.step(6, ares=0, res_armed=1)
    ares = 900 << 14
    for _ in range(40):
        case.step(5, ares=ares)
        ares = ares * 7 // 8
    case.step(30, ares=3 << 14)

    # A freeze gap and an echo table of 31 add nothing
    case.run(9, adds=0)
    case.step(8, ares=2 << 14)

    # Change of sigma at the boundary: CANCEL straight into EQUALIZE (slave),
    # with decisions in every cycle across it
    case.step(10, state=CANCEL, ares=5 << 13, mse=0x31 << 24, tap=0x1400)
    case.step(20, state=EQUALIZE, table_echo=16, table_next=17)
    case.step(20, mse=0x3 << 22, tap=(1 << 18) - 0x2800, error_armed=1)
    case.step(6, tap=0)

    # 200 MBd cadence in TRACK, table 17, and the offsets of both classes moved
    case.step(40, every=2, state=TRACK, table_echo=17, table_next=18, mse=0x9 << 20,
              tap=0x2A00)
    case.step(20, offset_echo=(1 << 10) - 40, offset_next=200)

    # Shifts of 31 and more stop the class
    case.step(12, offset_echo=400, offset_next=(1 << 10) - 512)

    # Rule off, then on again
    case.step(10, enable=0, offset_echo=12, offset_next=12)
    case.step(10, enable=1)

    # The weight meets a lowered cap, stays there, and drops to a cap lowered below it
    case.step(30, cap=0x100)
    case.step(20, mse=1 << 8, tap=0x4000)
    case.step(10, cap=0x40)
    case.step(10, cap=cap_reset)

    # A retrain clears the weight, an update landing in INIT is lost, and the
    # first steps of CANCEL fall back to the table
    case.step(3, state=TRACK)
    case.run(10, state=INIT, res_armed=0, error_armed=0)
    case.step(10, state=CANCEL, ares=7 << 15, table_echo=12, table_next=12)
    case.step(20, res_armed=1)
    case.step(20, state=QUIET)
    case.step(10, state=EQUALIZE, table_echo=14, table_next=15, mse=0x2 << 24, tap=0x1800)
    case.step(10, error_armed=1)

    # Reset in the middle of a phase
    case.run(3, reset=1)
    case.run(4, reset=0, state=IDLE)
    return case.rows


def reference(rows):
    """Weight and outputs of every cycle as the specification gives them."""
    count = len(rows)
    weight = [0] * (count + 1)
    incs = [0] * count
    shifts = [None] * count

    for t in range(count):
        # The update decided in t reads the weight and the averages of t - 3
        row = rows[t]
        if t >= 4 and not any(r["reset"] for r in rows[t - 4:t + 1]):
            source = rows[t - 3]
            power = error_power(row["state"], source["ares"], source["mse"], source["tap"])
            armed = source["res_armed" if row["state"] == CANCEL else "error_armed"]
            incs[t] = increment(power) if armed else 0
            TALLY["unarmed"] += int(not armed and row["adds"])
            read = weight[t - 3] if armed else 0
            used = {}
            if read:
                rule = rule_shift(power, read, signed(rows[t - 1]["offset_echo"], 10))
                TALLY["rule" if rule > 4 * row["table_echo"] else "table"] += 1
            for name in ("echo", "next"):
                table = row[f"table_{name}"]
                offset = signed(rows[t - 1][f"offset_{name}"], 10)
                used[name] = 4 * table if read == 0 else max(4 * table,
                                                             rule_shift(power, read, offset))
            shifts[t] = (row["enable"], used)

        # The increment of t - 1 lands at the end of t, cleared in INIT and by reset
        value = weight[t]
        if row["reset"] or row["state"] == INIT:
            value = 0
        elif t >= 1 and rows[t - 1]["adds"] and not rows[t - 1]["reset"]:
            value = min(value + incs[t - 1], row["cap"] << 24)
        weight[t + 1] = value
    return weight, shifts


def write(rows, path):
    weight, shifts = reference(rows)
    with open(path, "w") as out:
        out.write("# reset state ares mse tap res_armed error_armed adds table_echo table_next "
                  "enable offset_echo "
                  "offset_next cap | check weight scaled echo_stop echo_shift echo_mantissa "
                  "next_stop next_shift next_mantissa\n")
        checked = stops = capped = 0
        for t, row in enumerate(rows):
            # The table shifts of the update of G reach the unit in G + 1
            previous = rows[t - 1] if t else row
            fields = [row["reset"], row["state"], row["ares"], row["mse"], row["tap"],
                      row["res_armed"], row["error_armed"], row["adds"],
                      previous["table_echo"], previous["table_next"], row["enable"],
                      row["offset_echo"], row["offset_next"], row["cap"]]
            decided = shifts[t - 2] if t >= 2 and not any(r["reset"] for r in rows[t - 2:t + 1]) \
                else None
            expect = [0] * 7
            check = 0
            if decided is not None and t >= 10:
                check = 1
                enable, used = decided
                expect[0] = enable
                for index, name in enumerate(("echo", "next")):
                    whole, quarter = used[name] // 4, used[name] % 4
                    stop = int(enable and whole >= 31)
                    expect[1 + 3 * index] = stop
                    expect[2 + 3 * index] = whole + 3 if enable and not stop else 0
                    expect[3 + 3 * index] = quarter if enable and not stop else 0
                    stops += stop
                checked += 1
            capped += int(weight[t] == row["cap"] << 24 and weight[t] > 0)
            out.write(" ".join(f"{v:x}" for v in fields) + f" {check:x} {weight[t]:x} " +
                      " ".join(f"{v:x}" for v in expect) + "\n")
    return checked, stops, capped


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rows = build()
    checked, stops, capped = write(rows, args.out)
    # The case must reach the cases it is written for
    assert stops > 0 and capped > 0 and TALLY["rule"] > 0 and TALLY["table"] > 0 and \
        TALLY["unarmed"] > 0, \
        (stops, capped, TALLY)
    print(f"step_rule_case: {len(rows)} cycles, {checked} shifts, {stops} stops, "
          f"{capped} cycles at the cap, echo shifts from the rule {TALLY['rule']} "
          f"and from the table {TALLY['table']}, unarmed updates {TALLY['unarmed']}")


if __name__ == "__main__":
    main()
