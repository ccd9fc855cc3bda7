"""Timing loop: Mueller-Muller detector, loop filter, phase accumulator and lock."""

from .params import PAIRS, sec

ACC_W = sec("TIMING_ACC_W")
ACC_MOD = 1 << ACC_W
CODE_SHIFT = ACC_W - sec("PHASE_W")
HALF_SYMBOL = ACC_MOD >> 1
GAIN = sec("TIMING_GAIN_SHIFT")
INT_MAX = (1 << (sec("TIMING_INT_W") - 1)) - 1
INT_MIN = -(1 << (sec("TIMING_INT_W") - 1))
LOCK_LEAK = sec("TIMING_LOCK_LEAK")
LOCK_WAIT = sec("TIMING_LOCK_WAIT")
SOFT_ONE = 1 << sec("SOFT_FRAC")
GATE = sec("TIMING_GATE")
FREQ_LIMIT = sec("TIMING_LOCK_FREQ")
MOVE_LIMIT = ACC_MOD
TRIES_MAX = (1 << sec("ACQ_LIMIT_W")) - 1
RETRIES_MAX = (1 << sec("ACQ_RETRIES_W")) - 1
CLOSED_RUN = sec("TIMING_CLOSED_RUN")


def scaled(value, shift):
    """round(value * 2^(GAIN - shift)) mod 2^24, half up."""
    if shift <= GAIN:
        return (value << (GAIN - shift)) % ACC_MOD
    down = shift - GAIN
    return ((value + (1 << (down - 1))) >> down) % ACC_MOD


def signed(value):
    """A 24-bit step of the accumulator as a signed number."""
    return value - ACC_MOD if value >= ACC_MOD // 2 else value


def frequency(integral):
    """The integral term as the signed phase step per symbol."""
    return integral - ACC_MOD if integral >= ACC_MOD // 2 else integral


def detector(pairs, softs, levels, weights, previous_softs, previous_levels, previous_weights, gate=False):
    """z(n) of one decision beat against the one before it, over the pairs in the mask.
    With gate (the state EQUALIZE in the update cycle) it is None if the eye is
    closed on a pair in the mask, and the loop does not take the beat.

    levels are the decisions on m_decision and weights the decisions w on
    dec_level, which differ only in the THP build."""
    total = 0
    for p in range(PAIRS):
        if pairs >> p & 1:
            difference = softs[p] - SOFT_ONE * levels[p]
            before = previous_softs[p] - SOFT_ONE * previous_levels[p]
            if gate and (abs(difference) >= GATE or abs(before) >= GATE):
                return None
            total += difference * previous_weights[p] - before * weights[p]
    return total


def eye_open(pairs, softs, levels, previous_softs, previous_levels):
    """Both |d| of every pair in the mask below the gate; open with no pair set."""
    for p in range(PAIRS):
        if pairs >> p & 1:
            if abs(softs[p] - SOFT_ONE * levels[p]) >= GATE or \
                    abs(previous_softs[p] - SOFT_ONE * previous_levels[p]) >= GATE:
                return False
    return True


class TimingLoop:
    """Loop state as it stands in a cycle; end_of_cycle() moves it to the next one."""

    def __init__(self):
        self.accumulator = 0
        self.integrator = 0
        self.integral = 0
        self.average = 0
        self.count = 0
        self.lock = False
        self.open_count = 0
        self.shut_run = 0
        self.settled = False
        # acquisition attempt: proportional move M, decisions A, retries since INIT
        self.move = 0
        self.tries = 0
        self.retries = 0

    @property
    def code(self):
        return self.accumulator >> CODE_SHIFT

    def end_of_cycle(self, running, master, master_code, window, z=None, kp_shift=0, ki_shift=0, present=None,
                     open_eye=True, equalize=False, quiet=True, failed_equalize=False, attempt=False,
                     arrived=False):
        """Returns (lock_lost in the next cycle, integrator saturated).

        present says a decision reached the filter in this cycle; z is None for one
        the loop does not judge, which clears the count all the same. A judged
        decision with a closed eye (TRACK) clears it only when it ends a run of
        CLOSED_RUN closed eyes in a row, and counts as open before that. With equalize
        (the state EQUALIZE while the first precursor hold waits for its live value)
        a judged decision moves the phase only once the loop has settled, or with
        LOCK_WAIT open eyes in a row before it, but S and C see it either way.
        quiet is Q of this cycle: MSE_p below LOCK_MSE.THRESH on every selected pair.
        failed_equalize says the state is INIT or IDLE after an EQUALIZE cycle
        with reset low, or after a TRACK ended by the lock count, where a slave
        moves its phase by half a symbol. attempt says the loop runs in EQUALIZE,
        and arrived that a decision reached the filter, which counts toward A."""
        if present is None:
            present = z is not None
        limit = 2 * window if self.lock else window
        mean = self.average >> LOCK_LEAK
        inside = -limit < mean < limit
        steady = -FREQ_LIMIT < frequency(self.integral) < FREQ_LIMIT
        lock = running and self.count == LOCK_WAIT and inside and steady and quiet
        lost = self.lock and running and not lock
        saturated = False
        full = self.open_count == LOCK_WAIT
        take = running and z is not None and (not equalize or self.settled or full)
        # while settling, an open eye turns the integrator and moves the phase by the integral term only
        acquire = running and z is not None and not take
        if attempt and arrived:
            self.tries = min(self.tries + 1, TRIES_MAX)
        if take or acquire:
            proportional = scaled(z, kp_shift) if take else 0
            if attempt:
                self.move = min(max(self.move + signed(proportional), -MOVE_LIMIT), MOVE_LIMIT)
            accumulator = (self.accumulator + proportional + self.integral) % ACC_MOD
            self.integral = scaled(self.integrator, ki_shift)
            total = self.integrator + z
            self.integrator = min(max(total, INT_MIN), INT_MAX)
            saturated = self.integrator != total
            self.accumulator = accumulator
        shut = running and present and not open_eye
        counted_open = open_eye or (z is not None and self.shut_run < CLOSED_RUN - 1)
        if running and z is not None:
            self.average += z - (self.average >> LOCK_LEAK)
            self.count = min(self.count + 1, LOCK_WAIT) if inside and counted_open else 0
        elif running and present:
            self.count = 0
        elif not running:
            self.integrator = self.integral = self.average = self.count = 0
            if master:
                self.accumulator = master_code << CODE_SHIFT
            elif failed_equalize:
                self.accumulator = (self.accumulator + HALF_SYMBOL) % ACC_MOD
        if not attempt:
            self.move = self.tries = 0
        if running and not quiet:
            self.count = 0
        if not running:
            self.open_count = self.shut_run = 0
        elif present:
            self.open_count = min(self.open_count + 1, LOCK_WAIT) if counted_open else 0
            self.shut_run = min(self.shut_run + 1, CLOSED_RUN - 1) if shut else 0
        self.settled = running and (self.settled or take or full)
        self.lock = lock
        return lost, saturated

    def retry_wanted(self, attempt, limit):
        """The attempt retries: M at half a symbol, or A at a non-zero limit without settling."""
        if not attempt:
            return False
        return abs(self.move) >= HALF_SYMBOL or bool(limit) and self.tries >= limit and not self.settled

    def retry(self, accumulator, move):
        """A retry taken in a cycle whose P and M were given: every loop update of that cycle is
        replaced by the move half a symbol from where the proportional path would have left P."""
        self.accumulator = (accumulator - move + HALF_SYMBOL) % ACC_MOD
        self.integrator = self.integral = self.average = self.count = self.open_count = 0
        self.settled = self.lock = False
        self.move = self.tries = 0
        self.retries = min(self.retries + 1, RETRIES_MAX)
