#!/usr/bin/env python3
"""Writes one open-loop sec_timing case, the stimulus of every cycle, for
tb_timing to replay. timing_check.py judges the trace against the reference."""

import argparse
import random

from timing_ref import CLOSED_RUN, EQUALIZE, GATE, PAIRS, TRACK, WAIT as LOCK_WAIT, level_width, sec

IDLE = sec("ST_IDLE")
INIT = sec("ST_INIT")
CANCEL = sec("ST_CANCEL")
QUIET = sec("ST_QUIET")
LOOP_STATES = (EQUALIZE, TRACK)
OTHER_STATES = (IDLE, INIT, CANCEL, QUIET)
LAT = sec("LAT_CYCLES")
PRE = sec("FFE_PRE")
DEC_W = sec("DEC_W")
SOFT_MAX = (1 << (sec("SOFT_W") - 1)) - 1
SIGMA2 = 85.0
D_MAX = SOFT_MAX + 1 + 15 * 256
MSE_W = sec("MSE_W")


class Bench:
    """Cycle stimulus. A decision beat is queued as (index, soft, w) and leaves
    on m_decision LAT cycles after its sample beat, dec_level one cycle ahead."""

    def __init__(self, rng, rate, thp):
        self.rng = rng
        self.rate = rate
        self.thp = thp
        self.level_w = level_width(thp)
        self.lines = []
        self.cfg = dict(master=0, pairs=0xF, kp=8, ki=16, code=0, window=0x100, gear=0, gain=0,
                        lock_mse=sec("LOCK_MSE_THP_RESET") if thp else sec("LOCK_MSE_RESET"),
                        acq_limit=0, block=1, lock_restart=0)
        # MSE_p of each pair as sec_train shows it
        self.mse = [0] * PAIRS
        self.mse_churn = 0.0
        self.state = IDLE
        self.reset = 0
        self.gap = 0.0
        self.churn = 0.0
        self.sample_valid = [0] * (LAT + 1)
        self.decisions = []
        self.beat = 0
        self.source = self.random_decision
        self.bias = 0.0
        self.noise = 0.3
        self.pam2 = False
        self.symbols = [[self.level() for _ in range(2)] for _ in range(PAIRS)]
        self.pattern = 0
        self.saturate = 1

    def level(self):
        return 2 * self.rng.randrange(16) - 15

    # Decision sources
    def random_decision(self):
        beats = []
        for _ in range(PAIRS):
            index = self.rng.randrange(16)
            soft = self.rng.choice([self.rng.randint(-SOFT_MAX - 1, SOFT_MAX),
                                    self.rng.randint(-1024, 1024),
                                    (2 * index - 15) * 256 + self.rng.randint(-200, 200)])
            soft = max(-SOFT_MAX - 1, min(SOFT_MAX, soft))
            if self.thp:
                w = 2 * index - 15 + 32 * self.rng.randint(-2, 2)
            else:
                w = self.rng.choice([2 * index - 15, self.level()])
            beats.append((index, soft, w))
        return beats

    def channel_decision(self):
        """y(n) = a(n) + bias * (a(n - 1) - a(n + 1)) + noise, sliced like the
        slicer, so z averages about 2 * 85 * 256 * bias per pair."""
        beats = []
        for p in range(PAIRS):
            history = self.symbols[p]
            ahead = self.level()
            if self.pam2:
                ahead = 9 if ahead > 0 else -9
            now, before = history[-1], history[-2]
            y = now + self.bias * (before - ahead) + self.rng.gauss(0.0, self.noise)
            history.append(ahead)
            del history[0]
            if self.pam2:
                index = 12 if y >= 0 else 3
            else:
                index = min(15, max(0, int(y // 2) + 8))
            soft = max(-SOFT_MAX - 1, min(SOFT_MAX, int(round(y * 256))))
            level_a = 2 * index - 15
            w = level_a + 32 * self.rng.randint(-2, 2) if self.thp else level_a
            beats.append((index, soft, w))
        return beats

    def extreme_decision(self):
        """Largest |z| of one sign: w runs +, +, -, - and d(n) follows the sign
        of w(n - 1) at full scale, so every pair adds about 30 * D_MAX * |w|."""
        w_max = 79 if self.thp else 15
        beats = []
        phase = self.pattern % 4
        before = 1 if (phase - 1) % 4 < 2 else -1
        sign = 1 if phase < 2 else -1
        for _ in range(PAIRS):
            d = before * self.saturate * D_MAX
            d = max(-D_MAX, min(D_MAX - 1, d))
            index = 0 if d > 0 else 15
            soft = max(-SOFT_MAX - 1, min(SOFT_MAX, d + 256 * (2 * index - 15)))
            w = sign * w_max
            if self.thp:
                w = (2 * index - 15) + 32 * round((w - (2 * index - 15)) / 32)
                w = max(-w_max, min(w_max, w))
            beats.append((index, soft, w))
        self.pattern += 1
        return beats

    # One cycle
    def cycle(self, **changes):
        for name, value in changes.items():
            if name == "state":
                self.state = value
            elif name == "reset":
                self.reset = value
            elif name == "mse":
                self.mse = list(value)
            else:
                assert name in self.cfg, name
                self.cfg[name] = value
        if self.churn and self.rng.random() < self.churn:
            self.cfg["kp"] = self.rng.randrange(32)
        if self.churn and self.rng.random() < self.churn:
            self.cfg["ki"] = self.rng.randrange(32)
        if self.churn and self.rng.random() < self.churn:
            self.cfg["pairs"] = self.rng.randrange(16)
        if self.mse_churn and self.rng.random() < self.mse_churn:
            # values around the threshold, and now and then the extremes
            pair = self.rng.randrange(PAIRS)
            limit = self.cfg["lock_mse"]
            self.mse[pair] = self.rng.choice([limit - 1, limit, limit + 1, 0, (1 << MSE_W) - 1,
                                              self.rng.randrange(2 * limit + 2)])

        if self.reset:
            valid = 0
        elif self.rate:
            valid = int(len(self.lines) % 2 == 0)
        else:
            valid = int(self.rng.random() >= self.gap)
        self.sample_valid.append(valid)
        if valid:
            self.decisions.append(self.source() if self.beat >= PRE else None)
            self.beat += 1
        out_valid = self.sample_valid[-1 - LAT] and not self.reset
        next_valid = self.sample_valid[-LAT] and not self.reset
        del self.sample_valid[0]

        word = self.rng.getrandbits(PAIRS * DEC_W)
        level = self.pack_level([(0, 0, self.any_w()) for _ in range(PAIRS)])
        if out_valid:
            beat = self.decisions.pop(0)
            word = self.pack_word(beat) if beat else word
        if next_valid and self.decisions and self.decisions[0]:
            level = self.pack_level(self.decisions[0])
        mse = sum(value << (MSE_W * p) for p, value in enumerate(self.mse))
        self.lines.append(
            f"C {self.reset:x} {out_valid:x} {self.state:x} {self.cfg['master']:x} "
            f"{self.cfg['pairs']:x} {self.cfg['kp']:x} {self.cfg['ki']:x} {self.cfg['code']:x} "
            f"{self.cfg['window']:x} {word:x} {level:x} {self.cfg['gear']:x} {self.cfg['gain']:x} "
            f"{self.cfg['lock_mse']:x} {mse:x} {self.cfg['acq_limit']:x} {self.cfg['block']:x} "
            f"{self.cfg['lock_restart']:x}")

    def any_w(self):
        """A decision of the legal range, as dec_level may hold between beats."""
        if self.thp:
            return self.rng.randint(-79, 79)
        return self.rng.randint(-15, 15)

    def pack_word(self, beat):
        word = 0
        for p, (index, soft, _) in enumerate(beat):
            word |= ((index << 16) | (soft & 0xFFFF)) << (DEC_W * p)
        return word

    def pack_level(self, beat):
        word = 0
        mask = (1 << self.level_w) - 1
        for p, (_, _, w) in enumerate(beat):
            word |= (w & mask) << (self.level_w * p)
        return word

    def run(self, cycles, **changes):
        self.cycle(**changes)
        for _ in range(cycles - 1):
            self.cycle()

    def do_reset(self, cycles=3):
        """Reset, then IDLE long enough that the loop never takes the first beat
        after it, whose detector value is undefined."""
        self.run(cycles, reset=1, state=IDLE)
        self.decisions = []
        self.sample_valid = [0] * (LAT + 1)
        self.beat = 0
        self.cycle(reset=0)
        self.run(LAT + 12)

    def set_bias(self, mean_z):
        pairs = bin(self.cfg["pairs"]).count("1") or 1
        self.bias = mean_z / (2 * SIGMA2 * 256 * pairs)


def case_unit(bench, rng, cycles):
    """Random states, modes, gains and sources, resets in mid-traffic."""
    bench.gap = 0.05 if not bench.rate else 0.0
    bench.do_reset()
    while len(bench.lines) < cycles:
        bench.source = rng.choice([bench.random_decision, bench.channel_decision,
                                   bench.channel_decision])
        bench.set_bias(rng.uniform(-2000, 2000))
        bench.noise = rng.choice([0.05, 0.3, 1.0])
        bench.churn = rng.choice([0.0, 0.0, 0.3])
        bench.mse_churn = rng.choice([0.0, 0.0, 0.01])
        if not bench.mse_churn and rng.random() < 0.5:
            bench.mse = [0] * PAIRS
        length = rng.choice([rng.randint(5, 100), rng.randint(100, 3000), rng.randint(5000, 12000)])
        state = rng.choice(LOOP_STATES + LOOP_STATES + OTHER_STATES)
        bench.run(length, state=state, master=int(rng.random() < 0.15),
                  kp=rng.choice([8, 8, rng.randrange(32)]), ki=rng.choice([16, rng.randrange(32)]),
                  pairs=rng.choice([0xF, 0xF, rng.randrange(16)]), code=rng.randrange(128),
                  window=rng.choice([0x100, 0x400, rng.randrange(1 << 16)]))
        if rng.random() < 0.08:
            bench.do_reset(rng.randint(1, 4))


def case_lock(bench, rng, cycles):
    """Lock taken, held inside the doubled window, lost, taken again, and ended
    by the loop stopping, by master mode and by a window write."""
    per_beat = 2 if bench.rate else 1
    bench.do_reset()
    bench.source = bench.channel_decision
    bench.noise = 0.05
    bench.run(200, state=IDLE, kp=20, ki=31, window=256)
    steps = [
        (TRACK, 0, 6000), (TRACK, 384, 6000), (TRACK, 768, 6000), (TRACK, -128, 6000),
        (TRACK, -384, 4000), (TRACK, -768, 4000), (TRACK, 0, 6000), (IDLE, 0, 300),
        (EQUALIZE, 0, 6000), (TRACK, 0, 1000),
    ]
    for state, mean, beats in steps:
        bench.set_bias(mean)
        bench.pam2 = state == EQUALIZE
        bench.run(beats * per_beat, state=state)
    bench.run(50 * per_beat, master=1)
    bench.run(6000 * per_beat, master=0)
    bench.run(40 * per_beat, window=0)
    bench.run(100 * per_beat, window=256)
    bench.run(6000 * per_beat, window=300)
    bench.set_bias(900)
    bench.run(3000 * per_beat, window=200)
    bench.run(max(0, cycles - len(bench.lines)), state=TRACK)


def case_sat(bench, rng, cycles):
    """Full-scale detector values of each sign with every shift, so the
    integrator saturates both ways and the phase spins through many wraps."""
    bench.do_reset()
    bench.source = bench.extreme_decision
    bench.run(20, state=TRACK, kp=0, ki=0)
    for sign in (1, -1, 1):
        bench.saturate = sign
        bench.run(1500, state=TRACK, kp=rng.randrange(32), ki=rng.randrange(32))
        for shift in range(32):
            bench.run(30, kp=shift, ki=31 - shift)
    bench.source = bench.random_decision
    bench.churn = 0.5
    bench.run(3000)
    bench.source = bench.channel_decision
    bench.churn = 0.0
    bench.set_bias(300)
    bench.noise = 0.05
    bench.run(max(0, cycles - len(bench.lines)), kp=4, ki=20)


def case_modes(bench, rng, cycles):
    """Loop states and master mode switched every few cycles, decisions in
    flight when the loop starts and stops, and a beat in the first cycle after
    every reset."""
    bench.source = bench.channel_decision
    bench.noise = 0.3
    bench.do_reset()
    while len(bench.lines) < cycles:
        bench.set_bias(rng.uniform(-3000, 3000))
        for _ in range(rng.randint(20, 200)):
            bench.run(rng.randint(1, 12), state=rng.choice(LOOP_STATES + OTHER_STATES),
                      master=int(rng.random() < 0.3), code=rng.randrange(128),
                      kp=rng.randrange(4, 14), ki=rng.randrange(8, 24))
        bench.run(rng.randint(500, 3000), state=TRACK, master=0)
        # reset, with a beat and master mode in the first cycle after it
        bench.run(rng.randint(1, 3), reset=1, state=IDLE)
        bench.decisions = []
        bench.sample_valid = [0] * (LAT + 1)
        bench.beat = 0
        bench.sample_valid[-LAT] = 1
        bench.decisions.append(bench.source())
        bench.cycle(reset=0, master=1, code=rng.randrange(128))
        bench.run(LAT + 12, master=int(rng.random() < 0.5))


def case_integral(bench, rng, cycles):
    """A steady detector bias with a weak proportional path and strong integral
    gains, so the integral term is many LSBs and any lag in it moves the phase."""
    bench.source = bench.channel_decision
    bench.noise = 0.05
    bench.do_reset()
    while len(bench.lines) < cycles:
        bench.set_bias(rng.choice([-1, 1]) * rng.uniform(200, 1500))
        bench.run(rng.randint(300, 2000), state=rng.choice(LOOP_STATES), kp=31,
                  ki=rng.randrange(0, 6))
        if rng.random() < 0.2:
            bench.run(rng.randint(5, 50), state=IDLE)


def case_restart(bench, rng, cycles):
    """The loop runs from the first cycle after reset with LOCK_CFG.WINDOW at 1,
    so the lock wait counts from an average that must start at exactly 0. The
    first beat sits far from its level, which closes its eye and its
    successor's, and every later beat sits on its level with z of 0."""
    per_beat = 2 if bench.rate else 1
    first = []

    def settled_decision():
        beats = []
        for p in range(PAIRS):
            index = rng.randrange(16)
            soft = 256 * (2 * index - 15)
            if not first:
                soft = max(-SOFT_MAX - 1, min(SOFT_MAX, soft + rng.choice([-1, 1]) * 4 * GATE))
            beats.append((index, soft, 2 * index - 15))
        first.append(True)
        return beats

    bench.source = settled_decision
    while len(bench.lines) < cycles:
        bench.run(rng.randint(1, 3), reset=1, state=IDLE)
        bench.decisions = []
        bench.sample_valid = [0] * (LAT + 1)
        bench.beat = PRE
        first.clear()
        bench.run((LOCK_WAIT + 200) * per_beat, reset=0, state=EQUALIZE, master=0, pairs=0xF, window=1)
        bench.run(300 * per_beat, state=TRACK)


def case_mse(bench, rng, cycles):
    """Lock dropped by an MSE at or above LOCK_MSE on a selected pair and taken
    again only after a new wait, and left alone by one on a pair the detector
    does not use. Between rounds
    EQUALIZE ends in INIT or IDLE, in slave and in master mode, and once in
    a reset."""
    per_beat = 2 if bench.rate else 1
    bench.do_reset()
    bench.source = bench.channel_decision
    bench.noise = 0.05
    bench.set_bias(0)
    limit = bench.cfg["lock_mse"]
    small = [limit - 1] * PAIRS
    bench.run(200, state=IDLE, kp=20, ki=31, window=256)
    while len(bench.lines) < cycles:
        raised = rng.randrange(PAIRS)
        high = list(small)
        high[raised] = rng.choice([limit, limit + 1, (1 << MSE_W) - 1])
        bench.pam2 = False
        bench.run(6000 * per_beat, state=TRACK, master=0, pairs=0xF, mse=small)
        bench.run(1500 * per_beat, mse=high)
        bench.run(4500 * per_beat, mse=small)
        bench.run(1500 * per_beat, mse=high, pairs=0xF & ~(1 << raised))
        bench.run(100 * per_beat, mse=small, pairs=0xF)
        bench.pam2 = True
        bench.run(rng.randint(5, 400) * per_beat, state=EQUALIZE, master=int(rng.random() < 0.3))
        ending = rng.choice([INIT, IDLE, INIT, IDLE, None])
        if ending is None:
            bench.run(rng.randint(1, 3), reset=1, state=IDLE)
            bench.decisions = []
            bench.sample_valid = [0] * (LAT + 1)
            bench.beat = 0
            bench.run(LAT + 12, reset=0)
        else:
            bench.run(rng.randint(1, 40) * per_beat, state=ending)
            bench.run(rng.randint(1, 40) * per_beat, state=rng.choice(OTHER_STATES))


def case_gain(bench, rng, cycles):
    """EQUALIZE on clean PAM2 whose eye is open from its start, with the gear
    stepping through and past GAIN_GEARS. The gain gears must keep the loop
    still and the open count at 0, so settling waits for a whole run of open
    eyes after them. GAIN_GEARS is also written inside the phase, and the
    other states see gears and GAIN_GEARS that must change nothing."""
    per_beat = 2 if bench.rate else 1
    bench.do_reset()
    bench.source = bench.channel_decision
    bench.noise = 0.05
    while len(bench.lines) < cycles:
        gain = rng.randint(1, 7)
        bench.set_bias(rng.uniform(-600, 600))
        bench.pam2 = True
        bench.run(rng.randint(20, 200) * per_beat, state=IDLE, master=0, gear=0, gain=gain)
        for gear in range(gain):
            beats = rng.choice([rng.randint(50, 500), rng.randint(WAIT_BEATS, WAIT_BEATS + 2000)])
            bench.run(beats * per_beat, state=EQUALIZE, gear=gear)
        if rng.random() < 0.3:
            # A lower GAIN_GEARS written inside the phase ends the gain gears at once
            bench.run(rng.randint(100, 1000) * per_beat, gain=rng.randint(0, gain))
        bench.run((WAIT_BEATS + rng.randint(200, 3000)) * per_beat, gear=min(7, gain))
        if rng.random() < 0.3:
            # A higher one closes the eye again, in the middle of the phase
            bench.run(rng.randint(100, 1000) * per_beat, gain=7, gear=min(6, gain))
            bench.run(rng.randint(100, 300) * per_beat, gain=gain, gear=7)
        bench.pam2 = False
        bench.run(rng.randint(500, 2000) * per_beat, state=TRACK, gear=rng.randrange(8),
                  gain=rng.randrange(8))


def case_retry(bench, rng, cycles):
    """Acquisition retries in EQUALIZE. A steady detector bias with a strong
    proportional gain moves the phase half a symbol, and a noisy PAM2 eye that
    never stays open runs the attempt into ACQ_TRY.LIMIT. The sequencer holds
    a wanted retry back now and then, master mode and TRACK never retry, the
    retry count saturates and INIT clears it, and TRACK ends by the lock count
    into INIT or IDLE, where the phase moves half a symbol."""
    per_beat = 2 if bench.rate else 1
    bench.do_reset()
    bench.source = bench.channel_decision
    bench.pam2 = True
    bench.run(100, state=IDLE, kp=8, ki=16, block=0)
    while len(bench.lines) < cycles:
        # proportional move: clean eye, steady bias one way or the other
        bench.noise = 0.05
        bench.set_bias(rng.choice([-1, 1]) * rng.uniform(1500, 4000))
        bench.run(rng.randint(1500, 4000) * per_beat, state=EQUALIZE, master=0, kp=rng.choice([3, 4, 5]),
                  ki=rng.choice([16, 20, 31]), acq_limit=rng.choice([0, 0, rng.randint(3000, 9000)]),
                  block=0)
        # retries held back for a while, as the sequencer does during a swap
        bench.run(rng.randint(5, 60) * per_beat, block=1)
        bench.run(rng.randint(200, 800) * per_beat, block=0)

        # deadline: a new EQUALIZE whose PAM2 eye is closed nearly always
        bench.noise = rng.choice([8.0, 12.0])
        bench.set_bias(rng.uniform(-500, 500))
        bench.run(rng.randint(5, 30) * per_beat, state=IDLE)
        bench.run(rng.randint(2000, 6000) * per_beat, state=EQUALIZE, acq_limit=rng.randint(40, 400), kp=8,
                  ki=16)
        if rng.random() < 0.5:
            # the deadline written to 0 and back
            bench.run(rng.randint(200, 600) * per_beat, acq_limit=0)
            bench.run(rng.randint(200, 600) * per_beat, acq_limit=rng.randint(40, 400))
        # a slave in master mode, and TRACK, never retry
        bench.run(rng.randint(100, 400) * per_beat, master=1)
        bench.pam2 = False
        bench.noise = 0.3
        bench.run(rng.randint(300, 800) * per_beat, state=TRACK, master=0)
        bench.pam2 = True

        # TRACK ended by the lock count: the flag is high from the event to the first cycle of INIT or IDLE
        bench.run(rng.randint(1, 20), lock_restart=1)
        ending = rng.choice([INIT, IDLE])
        bench.run(rng.choice([1, 1, 2]), state=ending, master=int(rng.random() < 0.2))
        bench.run(rng.randint(1, 40) * per_beat, lock_restart=0, master=0)
        bench.run(rng.randint(20, 200) * per_beat, state=rng.choice(OTHER_STATES))
        if rng.random() < 0.3:
            # a lock flag outside that cycle moves nothing
            bench.run(rng.randint(1, 5), lock_restart=1, state=rng.choice((QUIET, CANCEL)))
            bench.run(rng.randint(10, 50), lock_restart=0)
        if rng.random() < 0.2:
            bench.run(rng.randint(1, 3), reset=1, state=IDLE)
            bench.decisions = []
            bench.sample_valid = [0] * (LAT + 1)
            bench.beat = 0
            bench.run(LAT + 12, reset=0)


def case_outlier(bench, rng, cycles):
    """A locked loop in TRACK that meets runs of closed eyes. A decision far
    from its level on one pair shuts its own eye and the next, so a burst of k
    such decisions makes a run of k + 1. Short runs must leave the lock and
    its wait alone, and a run of CLOSED_RUN must restart the wait, so the
    bursts range from one decision to a few past the run length."""
    per_beat = 2 if bench.rate else 1
    burst = [0]

    def outlier_decision():
        beats = bench.channel_decision()
        if burst[0] > 0:
            burst[0] -= 1
            p = rng.randrange(PAIRS)
            index, soft, w = beats[p]
            soft += rng.choice([-1, 1]) * (GATE + 64 + rng.randrange(GATE))
            beats[p] = (index, max(-SOFT_MAX - 1, min(SOFT_MAX, soft)), w)
        return beats

    bench.do_reset()
    bench.source = outlier_decision
    bench.noise = 0.05
    bench.set_bias(0)
    bench.run(200, state=IDLE, kp=20, ki=31, window=256)
    bench.run((LOCK_WAIT + 500) * per_beat, state=TRACK, master=0, pairs=0xF)
    while len(bench.lines) < cycles:
        length = rng.choice([1, 1, 2, rng.randint(1, CLOSED_RUN - 2), CLOSED_RUN - 2,
                             CLOSED_RUN - 1, rng.randint(CLOSED_RUN, CLOSED_RUN + 4)])
        burst[0] = length
        bench.run((length + 1) * per_beat)
        gap = LOCK_WAIT + 300 if length + 1 >= CLOSED_RUN else rng.randint(20, 800)
        bench.run(gap * per_beat)


WAIT_BEATS = LOCK_WAIT


CASES = {"unit": case_unit, "gain": case_gain, "lock": case_lock, "sat": case_sat, "modes": case_modes,
         "integral": case_integral, "restart": case_restart, "mse": case_mse, "retry": case_retry,
         "outlier": case_outlier}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True,
                        help="unit, lock, sat, modes, integral, restart, mse, gain or retry, then _400 or _200")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--cycles", type=int, default=60000)
    parser.add_argument("--thp", type=int, default=0)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    name, speed = args.case.rsplit("_", 1)
    rng = random.Random(args.seed)
    bench = Bench(rng, rate=int(speed == "200"), thp=args.thp)
    CASES[name](bench, rng, args.cycles)
    with open(args.out, "w") as out:
        out.write("\n".join(bench.lines) + "\nE\n")


if __name__ == "__main__":
    main()
