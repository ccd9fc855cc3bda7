#!/usr/bin/env python3
"""Writes one sec_train case: stimulus and the reference's expected outputs,
cycle by cycle, for tb_train to replay."""

import argparse
import random
import sys
from collections import Counter
from dataclasses import fields, replace

from train_ref import (CANCEL, EQUALIZE, IDLE, INIT, PAIRS, QUIET, RES_W, STATE_NAMES, TRACK,
                       TRIM_W, ERR_W, Config, Inputs, TrainRef, sec)

ING_LAT = sec("ING_LAT")
RES_LAT = ING_LAT + 1
SLC_LAT = sec("LAT_CYCLES")
CFG_FIELDS = [f.name for f in fields(Config)]
POWER_W = 31 + sec("MON_FRAC")


def pack(values, width):
    word = 0
    for p, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (width * p)
    return word


class Bench:
    """Drives one case. Scenarios change cfg, pulse commands, raise
    swap_pending and pick the data each stream carries; every cycle the
    reference gives the expected outputs."""

    def __init__(self, rng, echo_taps, rate):
        self.rng = rng
        self.cfg = Config(rate=rate)
        self.ref = TrainRef(echo_taps)
        self.lines = []
        self.cycle = 0
        self.resets = []
        self.beats = []
        self.alternate = 0
        self.gap = 0.0
        self.swap = 0
        self.start_next = 0
        self.halt_next = 0
        self.lock = 0
        self.lock_chance = None
        # chance per cycle that the timing loop wants an acquisition retry
        self.retry_chance = 0.0
        self.amp = {"raw": 3000, "res": 8, "err": 16}
        self.fixed = {}
        self.policy = None
        self.garbage = True
        self.cover = Counter()
        self.previous_state = None
        self.previous_rate = rate
        self.written_cfg = None
        self.last_expect = {}

    # Stimulus
    def set(self, **changes):
        # gear_len sets the GEAR_LEN of all three rows
        if "gear_len" in changes:
            length = changes.pop("gear_len")
            changes.update(gear_len_0=length, gear_len_1=length, gear_len_2=length)
        for name in changes:
            assert name in CFG_FIELDS, name
        self.cfg = replace(self.cfg, **changes)

    def start(self):
        self.start_next = 1

    def next_is_beat(self):
        return self.alternate == 0 if self.cfg.rate else self.gap == 0.0

    def halt(self):
        self.halt_next = 1

    def _value(self, stream, width):
        if stream in self.fixed:
            value = self.fixed[stream]
            return value if not isinstance(value, list) else self.rng.choice(value)
        amp = min(self.amp[stream], (1 << (width - 1)) - 1)
        return self.rng.randint(-amp, amp)

    def _garbage(self, width):
        return self.rng.randrange(1 << width) if self.garbage else 0

    def _stream(self, latency):
        """A beat taken latency cycles ago that no reset has cleared since."""
        t = self.cycle - latency
        if t < 0 or not self.beats[t]:
            return 0
        return int(not any(self.resets[t + 1:self.cycle + 1]))

    def step(self, reset=0):
        state = self.ref.shown.state
        if self.policy:
            self.policy(self, state)

        # Cadence
        if self.cfg.rate:
            self.alternate ^= 1
            valid = self.alternate
        else:
            valid = int(self.rng.random() >= self.gap)
        self.resets.append(reset)
        self.beats.append(valid and not reset)

        inp = Inputs(reset=reset, sample_valid=valid, swap_pending=self.swap,
                     cmd_start=self.start_next, cmd_halt=self.halt_next)
        self.start_next = self.halt_next = 0
        if self.lock_chance is None:
            inp.timing_lock = self.lock
        else:
            inp.timing_lock = int(self.rng.random() < self.lock_chance)
        if self.retry_chance:
            inp.acq_retry_want = int(self.rng.random() < self.retry_chance)
        inp.ing_valid = self._stream(ING_LAT)
        inp.res_valid = self._stream(RES_LAT)
        inp.slc_valid = self._stream(SLC_LAT)
        inp.ing = [self._value("raw", TRIM_W) if inp.ing_valid else self._garbage(TRIM_W)
                   for _ in range(PAIRS)]
        inp.res = [self._value("res", RES_W) if inp.res_valid else self._garbage(RES_W)
                   for _ in range(PAIRS)]
        inp.err = [self._value("err", ERR_W) if inp.slc_valid else self._garbage(ERR_W)
                   for _ in range(PAIRS)]

        shown = self.ref.shown
        self._cover(inp)
        self.ref.step(self.cfg, inp)
        self._write(inp, shown)
        self.cover["acq_retry"] += self.ref.retry_now
        if self.ref.init_due and not inp.reset and not inp.swap_pending:
            self.cover["init_due:" + STATE_NAMES[shown.state]] += 1
        self.cover["acq_retry_held"] += int(inp.acq_retry_want and shown.state == EQUALIZE
                                            and not self.ref.retry_now)
        self.cover["lock_restart"] += int(shown.lock_restart and shown.state in (INIT, IDLE))
        self.cycle += 1

    def run(self, cycles, **kwargs):
        for _ in range(cycles):
            self.step(**kwargs)

    def run_until(self, predicate, limit, what):
        for _ in range(limit):
            if predicate(self.ref.shown):
                return
            self.step()
        raise SystemExit(f"case generation: {what} not reached within {limit} cycles "
                         f"(state {STATE_NAMES[self.ref.shown.state]} at cycle {self.cycle})")

    def run_to_state(self, state, limit=200000):
        self.run_until(lambda s: s.state == state, limit, STATE_NAMES[state])

    def reset(self, cycles=3):
        self.swap = 0
        self.run(cycles, reset=1)

    # Output
    def _write(self, inp, shown):
        cfg_words = tuple(getattr(self.cfg, name) for name in CFG_FIELDS)
        if cfg_words != self.written_cfg:
            flags = (self.cfg.rate | self.cfg.master << 1 | self.cfg.auto_start << 2 |
                     self.cfg.auto_retrain << 3)
            self.lines.append("K %x %x %x %x %x %x %x %x %x %x %x %x" % (
                self.cfg.cancel_len, self.cfg.equalize_len, self.cfg.gear_len_0,
                self.cfg.gear_len_1, self.cfg.gear_len_2,
                self.cfg.cancel_check, self.cfg.mse_eq, self.cfg.mse_div, self.cfg.div_count,
                self.cfg.mse_leak, flags, self.cfg.lock_limit))
            self.written_cfg = cfg_words
        ctl = (inp.reset | inp.sample_valid << 1 | inp.cmd_start << 2 | inp.cmd_halt << 3 |
               inp.swap_pending << 4 | inp.ing_valid << 5 | inp.res_valid << 6 |
               inp.slc_valid << 7 | inp.timing_lock << 8 | inp.acq_retry_want << 9)

        # The first cycle shows registers from before the first reset
        compare = int(self.cycle > 0)
        expect = (shown.state | shown.gear << 3 | shown.init_busy << 6 | shown.init_start << 7 |
                  shown.retrain_req << 8 | shown.train_fail << 9 | shown.diverge << 10 |
                  shown.train_done << 11 | compare << 12 | self.ref.retry_now << 13 |
                  shown.lock_restart << 14 | self.ref.init_due << 15 | int(not inp.reset) << 16)
        words = []
        for name, values, width in (("mse", shown.mse, 24), ("snr", shown.snr, 16),
                                    ("raw", shown.raw, POWER_W), ("res", shown.res, POWER_W)):
            word = pack(values, width)
            words.append("-" if self.last_expect.get(name) == word else "%x" % word)
            self.last_expect[name] = word
        self.lines.append("C %x %x %x %x %x %s" % (
            ctl, pack(inp.ing, TRIM_W), pack(inp.res, RES_W), pack(inp.err, ERR_W), expect,
            " ".join(words)))

    # Coverage of what the case claims to exercise
    def _cover(self, inp):
        shown = self.ref.shown
        if inp.reset:
            self.previous_state = None
            return
        self.cover["state:" + STATE_NAMES[shown.state]] += 1
        self.cover[f"gear:{shown.gear}"] += 1
        if self.previous_state is not None and self.previous_state != shown.state:
            self.cover[f"{STATE_NAMES[self.previous_state]}>{STATE_NAMES[shown.state]}"] += 1
        self.previous_state = shown.state
        cfg = self.cfg
        if cfg.rate != self.previous_rate and shown.state == IDLE:
            self.cover["IDLE:rate_ignored"] += 1
        self.previous_rate = cfg.rate
        if self.ref.deferred and inp.cmd_halt:
            self.cover["halt_cancels_restart"] += 1
        if inp.slc_valid and shown.state in (IDLE, EQUALIZE, TRACK) and cfg.mse_leak in (0, 15):
            self.cover[f"leak_{cfg.mse_leak}"] += 1
        if inp.sample_valid and shown.state != IDLE:
            row = {CANCEL: cfg.gear_len_0, EQUALIZE: cfg.gear_len_1, TRACK: cfg.gear_len_2}
            if shown.state in row:
                if self.ref.phase_gear_len == 0:
                    self.cover["gear_len_0"] += 1
                elif row[shown.state] != self.ref.phase_gear_len:
                    self.cover["gear_len_held"] += 1
            if shown.state in (CANCEL, QUIET) and cfg.cancel_len == 0:
                self.cover["cancel_len_0"] += 1
            if shown.state == EQUALIZE and cfg.equalize_len == 0:
                self.cover["equalize_len_0"] += 1
        for name in ("init_start", "retrain_req", "train_fail", "diverge", "train_done"):
            if getattr(shown, name):
                self.cover[name] += 1
        if self.ref.deferred:
            self.cover["deferred"] += 1
        if shown.state == INIT and shown.retrain_req == 0 and shown.init_start:
            self.cover["init_without_retrain"] += 1
        for p in range(PAIRS):
            if shown.mse[p] == (1 << 24) - 1:
                self.cover["mse_saturated"] += 1
            if shown.mse[p] == 1 and shown.snr[p] == 17275:
                self.cover["snr_at_mse_1"] += 1
            if shown.mse[p] == 0 and shown.snr[p] == 0xFFFF:
                self.cover["snr_at_mse_0"] += 1

    def need(self, *items):
        reasons = [f"{state}:{why}" for state, why in self.ref.restart_reasons]
        have = self.cover + Counter(reasons)
        missing = [item for item in items if have[item] == 0]
        if missing:
            raise SystemExit(f"case generation: not exercised: {', '.join(missing)}")

    def text(self):
        return "# sec_train case\n" + "\n".join(self.lines) + "\nE\n"


# Data policies
def converging(bench, state):
    """Residual and error small enough that every check passes."""
    bench.amp = {"raw": 3000, "res": 8, "err": 16}


def failing_cancel(bench, state):
    bench.amp = {"raw": 3000, "res": 3000 if state == CANCEL else 8, "err": 16}


def failing_equalize(bench, state):
    bench.amp = {"raw": 3000, "res": 8, "err": 3000 if state == EQUALIZE else 16}


def diverging(bench, state):
    bench.amp = {"raw": 3000, "res": 8, "err": 2000 if state == TRACK else 16}


# Scenarios
def base(bench):
    bench.set(cancel_len=300, equalize_len=400, gear_len=40, cancel_check=8, mse_eq=0x400,
              mse_div=0x4000, div_count=40, mse_leak=4)
    bench.policy = converging
    bench.reset()


def case_roles(bench):
    base(bench)
    for master in (1, 0, 1):
        bench.set(master=master)
        bench.start()
        bench.run(2)
        bench.run_to_state(TRACK)
        bench.run(300)
    # Role taken when each phase ends, not when training starts
    bench.start()
    bench.run(2)
    bench.run_to_state(CANCEL)
    bench.set(master=0)
    bench.run_to_state(TRACK)
    bench.set(auto_start=1)
    bench.reset()
    bench.run_to_state(TRACK)
    bench.run(100)
    bench.need("INIT>CANCEL", "CANCEL>QUIET", "QUIET>EQUALIZE", "INIT>QUIET", "QUIET>CANCEL",
               "CANCEL>EQUALIZE", "EQUALIZE>TRACK", "train_done", "gear:3", "gear:1")


def case_checks(bench):
    base(bench)
    for auto in (1, 0):
        bench.set(auto_retrain=auto)
        for master in (1, 0):
            bench.set(master=master)
            bench.policy = failing_cancel
            bench.start()
            bench.run(2)
            bench.run_until(lambda s: s.train_fail, 20000, "CANCEL failure")
            bench.run(50)
            bench.policy = failing_equalize
            bench.start()
            bench.run(2)
            bench.run_until(lambda s: s.train_fail, 20000, "EQUALIZE failure")
            bench.run(50)

    # Exact edges with LEAK 0, where each average is its latest sample.
    # CANCEL fails on Ares * 2^2 == Araw and passes one code below.
    bench.policy = None
    bench.set(mse_leak=0, cancel_check=2, master=1, auto_retrain=1)
    for res, expect_pass in ((100, False), (99, True), (-100, False), (-99, True)):
        bench.fixed = {"raw": [100, -100], "res": [res], "err": [0]}
        bench.amp = {"raw": 0, "res": 0, "err": 0}
        bench.start()
        bench.run(2)
        bench.run_until(lambda s: s.state in (QUIET, IDLE) or s.retrain_req, 20000, "CANCEL end")
        got_pass = bench.ref.shown.state == QUIET
        if got_pass != expect_pass:
            raise SystemExit(f"case generation: CANCEL edge with r={res} went the wrong way")
    bench.run(20)

    # EQUALIZE fails on MSE == MSE_EQ_THRESH and passes one below
    bench.set(master=0)
    for err, thresh, expect_pass in ((32, 1024, False), (32, 1025, True), (-31, 961, False),
                                     (-31, 962, True)):
        bench.fixed = {"raw": [3000], "res": [1], "err": [err]}
        bench.set(mse_eq=thresh)
        bench.start()
        bench.run(2)
        bench.run_until(lambda s: s.state == EQUALIZE, 20000, "EQUALIZE")
        bench.run_until(lambda s: s.state != EQUALIZE, 20000, "EQUALIZE end")
        if (bench.ref.shown.state == TRACK) != expect_pass:
            raise SystemExit(f"case generation: EQUALIZE edge with e={err} went the wrong way")
        bench.run(30)
    bench.need("CANCEL:fail", "EQUALIZE:fail", "train_fail", "CANCEL>IDLE", "EQUALIZE>IDLE",
               "CANCEL>INIT", "EQUALIZE>INIT", "CANCEL>QUIET", "EQUALIZE>TRACK", "init_due:CANCEL",
               "init_due:EQUALIZE")


def case_diverge(bench):
    base(bench)
    for auto, count in ((1, 40), (0, 1), (1, 0), (1, 300)):
        bench.set(auto_retrain=auto, div_count=count, master=auto)
        bench.policy = converging
        bench.start()
        bench.run(2)
        bench.run_to_state(TRACK)
        bench.run(200)
        bench.policy = diverging
        bench.run_until(lambda s: s.diverge, 40000, "divergence")
        bench.run(40)

    # Threshold edge with LEAK 0: MSE equal to the threshold clears the run
    bench.policy = None
    bench.set(mse_leak=0, mse_div=16384, div_count=40, auto_retrain=1)
    bench.fixed = {"raw": [3000], "res": [1], "err": [3]}
    bench.start()
    bench.run(2)
    bench.run_to_state(TRACK)
    restarts = len(bench.ref.restart_reasons)
    bench.fixed["err"] = [129, -129, 128]
    bench.run(600)
    if len(bench.ref.restart_reasons) != restarts:
        raise SystemExit("case generation: run at the edge diverged too early")
    bench.fixed["err"] = [129, -129]
    bench.run_until(lambda s: s.diverge, 2000, "divergence at the edge")
    bench.run(40)

    # MSE_EQ_THRESH above MSE_DIV_THRESH breaks the register rule: an average
    # between the two passes EQUALIZE, carries into TRACK and diverges after
    # DIV_COUNT decisions there
    per_beat = 2 if bench.cfg.rate else 1
    bench.set(mse_leak=0, mse_eq=2000, mse_div=1000, div_count=50, auto_retrain=0, master=0)
    bench.fixed = {"raw": [3000], "res": [1], "err": [40, -40]}
    bench.start()
    bench.run(2)
    bench.run_to_state(TRACK)
    entered = bench.cycle
    bench.run_until(lambda s: s.diverge, 2000, "divergence carried over from EQUALIZE")
    waited = (bench.cycle - entered) // per_beat
    if not 49 <= waited <= 50 + 20:
        raise SystemExit(f"case generation: carried-over divergence after {waited} symbols")
    bench.run(40)
    bench.set(mse_eq=0x400, mse_div=0x4000, div_count=40, mse_leak=4)
    case_lock_limit(bench)
    bench.need("TRACK:diverge", "TRACK>INIT", "TRACK>IDLE", "diverge", "init_due:TRACK")


def until_unlocked(bench, beats, what):
    """Runs a slave in TRACK with timing_lock low until it diverges, which
    must come on exactly the given beat."""
    bench.lock = 0
    count = 0
    while not bench.ref.shown.diverge:
        if count > beats + 40:
            raise SystemExit(f"case generation: no divergence {what}")
        count += bench.next_is_beat()
        bench.step()
    if count != beats:
        raise SystemExit(f"case generation: divergence {what} after {count} beats")
    bench.run(40)


def steady(bench, cycles, what):
    restarts = len(bench.ref.restart_reasons)
    bench.run(cycles)
    if len(bench.ref.restart_reasons) != restarts or bench.ref.shown.state != TRACK:
        raise SystemExit(f"case generation: TRACK left {what}")


def case_lock_limit(bench):
    # Lock count of a slave in TRACK, with the MSE well below its threshold
    bench.policy = converging
    bench.fixed = {}
    bench.set(master=0, auto_retrain=1, lock_limit=100)
    bench.lock = 1
    bench.start()
    bench.run(2)
    bench.run_to_state(TRACK)

    # A locked beat clears the count, so short gaps in lock never reach it
    bench.lock_chance = 0.9
    steady(bench, 3000, "while lock came and went")
    bench.lock_chance = None
    until_unlocked(bench, 100, "at LOCK_LIMIT")

    # A master never counts, and the count starts when MASTER clears
    bench.set(master=1)
    bench.lock = 1
    bench.run_to_state(TRACK)
    bench.lock = 0
    steady(bench, 600, "on a master without lock")
    bench.set(master=0)
    until_unlocked(bench, 100, "after MASTER cleared")

    # A limit of 0 turns the count off, and a count already past a lowered
    # limit reaches it on the next beat without lock
    bench.set(lock_limit=0)
    bench.lock = 1
    bench.run_to_state(TRACK)
    bench.lock = 0
    steady(bench, 600, "with LOCK_LIMIT 0")
    bench.set(lock_limit=50)
    until_unlocked(bench, 1, "at a lowered LOCK_LIMIT")
    bench.set(lock_limit=0)


def case_retry(bench):
    """A slave's acquisition retries in EQUALIZE restart its gears but not its
    length, and wait while a swap runs, a restart is wanted or the state
    changes. A retry wanted in other states does nothing. TRACK ends by the
    lock count, and the flag for the half-symbol move is shown in the first
    cycle of INIT or IDLE after it, also when a swap delays the restart or a
    START replaces it."""
    base(bench)
    bench.set(equalize_len=3000, gear_len=20, lock_limit=60, master=0)
    bench.lock = 1
    for round_number in range(6):
        bench.set(auto_retrain=round_number % 3 != 2)
        bench.retry_chance = 0.0
        bench.start()
        bench.run(2)
        bench.retry_chance = 0.002
        bench.run_to_state(EQUALIZE)
        # bursts of wanted retries, some under a swap
        for _ in range(12):
            bench.retry_chance = bench.rng.choice([0.002, 0.05, 0.5])
            bench.swap = int(bench.rng.random() < 0.3)
            bench.run(bench.rng.randint(20, 200))
            if bench.ref.shown.state != EQUALIZE:
                break
        bench.swap = 0
        bench.retry_chance = 0.02
        bench.run_to_state(TRACK)
        bench.run(100)
        # lock lost for good: the lock count ends TRACK
        bench.lock = 0
        if round_number == 1:
            bench.swap = 1
            bench.run(150)
            bench.swap = 0
        elif round_number == 4:
            bench.run_until(lambda s: bench.ref.lock_end, 2000, "lock count")
            bench.start()
        bench.run_until(lambda s: s.state in (INIT, IDLE), 2000, "restart after the lock count")
        bench.run(20)
        bench.lock = 1
        if bench.ref.shown.state == IDLE:
            bench.start()
            bench.run(2)
    # a HALT from TRACK moves nothing
    bench.run_to_state(TRACK)
    bench.halt()
    bench.run(50)
    bench.retry_chance = 0.0
    bench.need("acq_retry", "acq_retry_held", "lock_restart", "EQUALIZE>TRACK", "gear:3")


def case_rate(bench):
    base(bench)
    bench.set(cancel_len=200, equalize_len=200)
    for auto in (1, 0):
        bench.set(auto_retrain=auto)
        for target in (INIT, CANCEL, QUIET, EQUALIZE, TRACK):
            for master in (1, 0):
                bench.set(master=master)
                bench.start()
                bench.run(2)
                bench.run_to_state(target)
                bench.run(bench.rng.randint(0, 150))
                if bench.ref.shown.state != target:
                    continue
                bench.set(rate=bench.cfg.rate ^ 1)
                bench.run(60)
        # In IDLE a rate change restarts nothing
        bench.halt()
        bench.run(20)
        bench.set(rate=bench.cfg.rate ^ 1)
        bench.run(40)
    # Rate change in the cycle a phase ends, and back again one cycle later
    bench.set(auto_retrain=1, master=1)
    bench.start()
    bench.run(2)
    bench.run_until(lambda s: s.state == INIT and bench.ref.beats >= bench.ref.init_len - 3,
                    20000, "end of INIT")
    while bench.ref.shown.state == INIT and bench.ref.beats < bench.ref.init_len - 1:
        bench.step()
    bench.set(rate=bench.cfg.rate ^ 1)
    bench.step()
    bench.set(rate=bench.cfg.rate ^ 1)
    bench.run(2000)
    bench.need("INIT:rate", "CANCEL:rate", "QUIET:rate", "EQUALIZE:rate", "TRACK:rate",
               "IDLE:rate_ignored", "CANCEL>IDLE", "TRACK>INIT", "INIT>IDLE", "init_due:INIT",
               "init_due:QUIET")


def case_swap(bench):
    base(bench)
    # A failed check, a divergence and a rate change, each meeting a swap
    for cause in ("cancel", "equalize", "diverge", "rate"):
        for ending in ("release", "halt", "start"):
            bench.set(auto_retrain=int(ending != "start"), master=1)
            bench.policy = {"cancel": failing_cancel, "equalize": failing_equalize,
                            "diverge": converging, "rate": converging}[cause]
            bench.start()
            bench.run(2)
            target = {"cancel": CANCEL, "equalize": EQUALIZE, "diverge": TRACK,
                      "rate": QUIET}[cause]
            bench.run_to_state(target)
            bench.swap = 1
            if cause == "diverge":
                bench.policy = diverging
                bench.run_until(lambda s: bench.ref.deferred, 40000, "deferred divergence")
            elif cause == "rate":
                bench.run(30)
                bench.set(rate=bench.cfg.rate ^ 1)
            else:
                bench.run_until(lambda s: bench.ref.deferred, 40000, "deferred failure")
            bench.run(bench.rng.randint(20, 200))
            if ending == "halt":
                bench.halt()
                bench.run(bench.rng.randint(1, 5))
                bench.swap = 0
            elif ending == "start":
                # The START that met the swap acts in the first cycle without it
                bench.swap = 0
                bench.start()
            else:
                bench.swap = 0
            bench.run(100)
            bench.policy = converging

    # Swap edges around the event: pending only in the event cycle, and
    # pending from the cycle after it
    bench.set(auto_retrain=1)
    for pattern in ((1, 0), (0, 1), (1, 1, 0)):
        bench.policy = failing_cancel
        bench.start()
        bench.run(2)
        bench.run_to_state(CANCEL)
        bench.run_until(lambda s: bench.ref.beats + 1 >= bench.cfg.cancel_len and
                        bench.ref.shown.state == CANCEL, 20000, "last CANCEL beat")
        if not bench.next_is_beat():
            bench.step()
        for pending in pattern:
            bench.swap = pending
            bench.step()
        bench.swap = 0
        bench.run(60)
    bench.policy = converging

    # Random swap windows over a whole training
    bench.set(auto_retrain=1)
    bench.start()
    for _ in range(30000):
        if bench.rng.random() < 0.002:
            bench.swap ^= 1
        bench.step()
    bench.swap = 0
    bench.run(100)
    bench.need("deferred", "halt_cancels_restart", "CANCEL:fail", "EQUALIZE:fail",
               "TRACK:diverge", "QUIET:rate", "diverge", "train_fail")


def case_corner(bench):
    base(bench)
    bench.set(master=1)

    # SNR at MSE 0 and 1, LEAK 0 in IDLE
    bench.halt()
    bench.policy = None
    bench.set(mse_leak=0)
    bench.fixed = {"raw": [0], "res": [0], "err": [0]}
    bench.run(40)
    bench.fixed["err"] = [1, -1]
    bench.run(40)

    # MSE saturation and SNR at the largest errors
    bench.fixed["err"] = [-32768, 32767, 4096, -4097]
    bench.run(60)
    bench.set(mse_leak=15)
    bench.run(200)
    bench.fixed = {}
    bench.amp = {"raw": 8191, "res": 32767, "err": 32767}
    bench.run(400)
    bench.set(mse_leak=3)
    bench.run(200)

    # Lengths of 0: CANCEL of one beat fails before any sample lands
    bench.policy = converging
    bench.set(cancel_len=0, equalize_len=0, gear_len=0, auto_retrain=0)
    bench.start()
    bench.run(2)
    bench.run_to_state(IDLE)
    bench.run(20)

    # QUIET and EQUALIZE of one beat pass, with CANCEL long enough
    bench.set(master=0, auto_retrain=1)
    bench.start()
    bench.run(2)
    bench.run_to_state(CANCEL)
    bench.set(cancel_len=300)
    bench.run_to_state(TRACK, 3000)
    bench.run(50)

    # GEAR_LEN of 1 and changes in mid-phase, and a LEN cut below the beats taken
    bench.set(gear_len=1, cancel_len=400, equalize_len=400, master=1)
    bench.start()
    bench.run(2)
    bench.run_to_state(CANCEL)
    bench.run(100)
    bench.set(gear_len=60)
    bench.run(60)
    bench.set(gear_len=5)
    bench.run(30)
    bench.set(gear_len=0)
    bench.run(30)
    bench.set(gear_len=25, cancel_len=50)
    bench.run(5)
    bench.set(cancel_len=400)
    bench.run_to_state(TRACK)
    bench.set(gear_len=0xFFFFF)
    bench.run(100)
    bench.set(gear_len=2, mse_leak=15)
    bench.run(300)

    # A GEAR_LEN written in mid-phase waits for the next phase with that row
    bench.set(gear_len=20, cancel_len=400, equalize_len=400, master=1)
    bench.start()
    bench.run(2)
    bench.run_to_state(CANCEL)
    bench.run(30)
    bench.set(gear_len_0=3)
    bench.run(100)
    bench.set(gear_len_0=0)
    bench.run(100)

    # A GEAR_LEN of its own per row, up to the last gear in TRACK
    bench.set(gear_len_0=3, gear_len_1=7, gear_len_2=1, cancel_len=400, equalize_len=400)
    bench.start()
    bench.run(2)
    bench.run_to_state(TRACK)
    bench.run(300)
    bench.need("snr_at_mse_0", "snr_at_mse_1", "mse_saturated", "leak_0", "leak_15",
               "gear_len_0", "gear_len_held", "cancel_len_0", "equalize_len_0", "gear:7",
               "gear:6", "gear:5", "gear:4", "gear:3", "gear:2", "gear:1",
               "CANCEL:fail", "CANCEL>IDLE", "QUIET>CANCEL", "CANCEL>EQUALIZE", "EQUALIZE>TRACK")


def case_reset(bench):
    base(bench)
    for auto_start in (1, 0, 1):
        bench.set(auto_start=auto_start, master=auto_start)
        for target in (INIT, CANCEL, QUIET, EQUALIZE, TRACK):
            bench.start()
            bench.run(2)
            bench.run_to_state(target)
            bench.run(bench.rng.randint(0, 100))
            bench.reset(bench.rng.randint(1, 4))
            if bench.rng.random() < 0.5:
                bench.start()
            bench.run(bench.rng.randint(5, 50))
    # Reset while a restart waits for a swap
    bench.policy = failing_cancel
    bench.start()
    bench.run(2)
    bench.run_to_state(CANCEL)
    bench.swap = 1
    bench.run_until(lambda s: bench.ref.deferred, 20000, "deferred restart")
    bench.run(30)
    bench.reset(2)
    bench.policy = converging
    bench.run(3000)
    bench.need("init_start", "init_without_retrain", "state:TRACK", "deferred")


def case_unit(bench, cycles=150000):
    """Random register settings, commands, swaps, rate changes and resets."""
    rng = bench.rng
    bench.gap = 0.05 if bench.cfg.rate == 0 else 0.0
    base(bench)
    policies = [converging] * 4 + [failing_cancel, failing_equalize, diverging]
    bench.policy = rng.choice(policies)
    while bench.cycle < cycles:
        roll = rng.random()
        if roll < 0.003:
            # The lock count has its own scenario, with timing_lock driven
            name = rng.choice([name for name in CFG_FIELDS if name != "lock_limit"])
            value = {
                "rate": rng.random() < 0.3, "master": rng.randint(0, 1),
                "auto_start": rng.randint(0, 1), "auto_retrain": rng.random() < 0.8,
                "cancel_len": rng.choice([0, 1, 2, rng.randint(3, 700)]),
                "equalize_len": rng.choice([0, 1, rng.randint(2, 900)]),
                "gear_len_0": rng.choice([0, 1, rng.randint(2, 300), 0xFFFFF]),
                "gear_len_1": rng.choice([0, 1, rng.randint(2, 300), 0xFFFFF]),
                "gear_len_2": rng.choice([0, 1, rng.randint(2, 60), 0xFFFFF]),
                "cancel_check": rng.randint(0, 31), "mse_eq": rng.randint(0, 0x800),
                "mse_div": rng.randint(0, 0x8000), "div_count": rng.randint(0, 120),
                "mse_leak": rng.randint(0, 15),
            }[name]
            if name == "rate" and value == bench.cfg.rate and rng.random() < 0.3:
                value = 1 - value
            bench.set(**{name: int(value)})
            if name == "rate":
                bench.gap = 0.05 if value == 0 else 0.0
        elif roll < 0.0035:
            bench.policy = rng.choice(policies)
        elif roll < 0.0038:
            bench.start()
        elif roll < 0.0039:
            bench.halt()
        elif roll < 0.0049:
            bench.swap ^= 1
        elif roll < 0.00493:
            bench.reset(rng.randint(1, 4))
            continue
        bench.step()
    bench.need("state:CANCEL", "state:QUIET", "state:EQUALIZE", "state:TRACK", "retrain_req",
               "deferred", "train_done")


def case_floor(bench):
    """Residuals and errors whose squares sit below 2^LEAK. Without the eight
    fraction bits the averages never left 0 for them."""
    base(bench)
    bench.policy = None
    bench.amp = {"raw": 0, "res": 0, "err": 0}
    bench.set(mse_leak=10, cancel_len=4000, equalize_len=4000, cancel_check=10, master=1,
              auto_retrain=0)

    # CANCEL: a residual of 3 against a sample of 20 fails at a check shift of 10, and 0 passes
    for res, expect_pass in ((3, False), (0, True), (-3, False)):
        bench.fixed = {"raw": [20, -20], "res": [res, -res], "err": [0]}
        bench.start()
        bench.run(2)
        bench.run_to_state(CANCEL)
        bench.run_until(lambda s: s.state != CANCEL, 20000, "CANCEL end")
        if (bench.ref.shown.state == QUIET) != expect_pass:
            raise SystemExit(f"case generation: CANCEL with r={res} went the wrong way")
        if res and bench.ref.res_avg[0] == 0:
            raise SystemExit("case generation: the residual never reached the average")
        bench.run(20)

    # EQUALIZE: errors of 3 leave an MSE of 5 to 9, which fails MSE_EQ 5 and passes 0x400
    bench.set(master=0, cancel_check=8)
    for thresh, expect_pass in ((5, False), (0x400, True)):
        bench.fixed = {"raw": [3000], "res": [0], "err": [3, -3]}
        bench.set(mse_eq=thresh)
        bench.start()
        bench.run(2)
        bench.run_to_state(EQUALIZE, 30000)
        bench.run_until(lambda s: s.state != EQUALIZE, 30000, "EQUALIZE end")
        if (bench.ref.shown.state == TRACK) != expect_pass:
            raise SystemExit(f"case generation: EQUALIZE with MSE_EQ {thresh} went the wrong way")
        if not 0 < bench.ref.shown.mse[0] < 10:
            raise SystemExit(f"case generation: MSE {bench.ref.shown.mse[0]} for errors of 3")
        bench.run(300)
    bench.need("CANCEL:fail", "EQUALIZE:fail", "CANCEL>QUIET", "EQUALIZE>TRACK")


CASES = {
    "retry": case_retry,
    "floor": case_floor,
    "roles": case_roles,
    "checks": case_checks,
    "diverge": case_diverge,
    "rate": case_rate,
    "swap": case_swap,
    "corner": case_corner,
    "reset": case_reset,
    "unit": case_unit,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, help="<name>_<400|200>")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--echo-taps", type=int, default=sec("ECHO_TAPS"))
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    name, rate = args.case.rsplit("_", 1)
    if name not in CASES or rate not in ("400", "200"):
        parser.error(f"unknown case {args.case}")
    bench = Bench(random.Random(args.seed), args.echo_taps, int(rate == "200"))
    CASES[name](bench)
    with open(args.out, "w") as out:
        out.write(bench.text())
    cover = ", ".join(f"{key} {value}" for key, value in sorted(bench.cover.items())
                      if ">" in key or key in ("retrain_req", "train_fail", "diverge"))
    print(f"{args.case}: {bench.cycle} cycles; {cover}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
