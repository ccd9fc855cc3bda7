"""Start-up sequencer: states, phases, gears, monitors, checks and their events."""

import math

from .params import DEFS, PAIRS, sec

IDLE = sec("ST_IDLE")
INIT = sec("ST_INIT")
CANCEL = sec("ST_CANCEL")
QUIET = sec("ST_QUIET")
EQUALIZE = sec("ST_EQUALIZE")
TRACK = sec("ST_TRACK")
EXCHANGE = sec("ST_EXCHANGE")
STATE_NAMES = {IDLE: "IDLE", INIT: "INIT", CANCEL: "CANCEL", QUIET: "QUIET", EQUALIZE: "EQUALIZE", TRACK: "TRACK",
               EXCHANGE: "EXCHANGE"}

# step table rows and the states that adapt
STEP_ROW = {CANCEL: 0, EQUALIZE: 1, TRACK: 2}
ADAPTING = frozenset(STEP_ROW)
MSE_STATES = frozenset((IDLE, EQUALIZE, EXCHANGE, TRACK))
# PAM2 decisions, the timing loop's gate and the first precursor hold
PAM2_STATES = frozenset((EQUALIZE, EXCHANGE))
LOOP_STATES = frozenset((EQUALIZE, EXCHANGE, TRACK))
STEP_STOP = sec("STEP_STOP")
CLASSES = ("echo", "next", "fext", "ffe", "dfe")
CLASS_INDEX = {name: c for c, name in enumerate(CLASSES)}

MSE_MAX = (1 << sec("MSE_W")) - 1
REG_CTRL = sec("REG_CTRL")
CTRL_BITS = {name[9:]: value for name, value in DEFS.items() if name.startswith("SEC_CTRL_")}
UNLOCKED_MAX = (1 << 20) - 1
SNR_MAX = (1 << sec("SNR_W")) - 1
SNR_BASE = sec("SNR_BASE")
SNR_SLOPE = sec("SNR_SLOPE")
MAX_GEAR = 7
# GEAR_LEN_h of rows 0 to 2, and STEP_c_h_w at STEP_BASE + 2 * (3c + h) + w
GEAR_LEN_ADDRESSES = (0x042, 0x04B, 0x04C)
STEP_BASE = 0x060
MONITOR_FRAC = sec("MON_FRAC")
COUNT_MAX = (1 << 16) - 1

# round(256 * log2(1 + f / 32)), half up
LOG2_TABLE = [int(math.floor(256 * math.log2(1 + f / 32) + 0.5)) for f in range(32)]


def mse_code(average):
    return min(average >> MONITOR_FRAC, MSE_MAX)


def snr_code(mse):
    """SNR_p (Q8.8 dB) from MSE_p (Q8.16)."""
    if mse == 0:
        return SNR_MAX
    lead = mse.bit_length() - 1
    if lead >= 5:
        fraction = (mse >> (lead - 5)) & 31
    else:
        fraction = (mse << (5 - lead)) & 31
    log = 256 * (lead - 16) + LOG2_TABLE[fraction]
    return min(SNR_MAX, max(0, SNR_BASE - ((SNR_SLOPE * log) >> 8)))


def leak(average, sample, shift):
    return average + (((sample << MONITOR_FRAC) - average) >> shift)


class Controls:
    """Register fields the sequencer and the adapter read, as they stand in a cycle."""

    def __init__(self, words):
        self.words = words

    def field(self, address, lsb, width):
        return (self.words.get(address, 0) >> lsb) & ((1 << width) - 1)

    def ctrl(self, name):
        return (self.words[REG_CTRL] >> CTRL_BITS[name]) & 1

    def length(self, register):
        return self.field(sec(register), 0, 20)

    def step(self, class_index, row, gear):
        return self.field(step_address(class_index, row, gear >> 2), 8 * (gear & 3), 5)


def step_address(class_index, row, word):
    return STEP_BASE + 2 * (3 * class_index + row) + word


def gear_of(beat, gear_length):
    """Gear of beat number beat in a phase whose gear 0 lasts gear_length beats."""
    if not gear_length:
        return 0
    return min(MAX_GEAR, (beat // gear_length + 1).bit_length() - 1)


class Sequencer:
    """State register, phase counting, monitors and checks of sec_train.

    The owner calls advance() at the end of every cycle with what happened
    in it; state and gear are then the values shown in the next cycle.
    """

    def __init__(self, flush, thp=False):
        self.init_length = sec("INIT_BEATS") + flush
        self.thp = thp
        self.reset()

    def reset(self):
        self.state = IDLE
        self.gear = 0
        self.phase_beats = 0
        # beats since the phase, or a slave's acquisition retry, began
        self.gear_beats = 0
        self.gear_length = 0
        self.phase_first = True
        self.first_cycle = True
        self.restart_waiting = None
        self.start_waiting = False
        self.mse = [0] * PAIRS
        self.raw = [0] * PAIRS
        self.res = [0] * PAIRS
        # samples each average holds since INIT, which arm the step rule
        self.res_count = 0
        self.mse_count = 0
        self.divergence = [0] * PAIRS
        self.unlocked = 0
        # the lock count reached LOCK_LIMIT in this cycle, and in the TRACK shown now
        self.lock_over = False
        self.lock_ended = False
        self.pending_samples = {}
        self.init_entry = None
        self.retrain_next = False
        self.event_next = None
        self.diverged = False
        # THP build: both precoder swaps armed in this cycle, set by the owner,
        # and the end of EXCHANGE into TRACK that starts our armed swap
        self.armed = False
        self.exchange_pass = False

    def retry(self):
        """A slave's acquisition retry at the end of this cycle: the gears restart, the phase length does not."""
        self.gear = 0
        self.gear_beats = 0

    # monitors

    def sample_mse(self, landing, errors):
        self.pending_samples.setdefault(landing, []).append(("mse", [e * e for e in errors]))

    def sample_cancel(self, landing, trimmed, residuals):
        raw = [(2 * t) * (2 * t) for t in trimmed]
        res = [r * r for r in residuals]
        self.pending_samples.setdefault(landing, []).append(("cancel", (raw, res)))

    def count_divergence(self, controls):
        """Divergence count in a cycle whose MSE average has just taken a decision."""
        if self.state != TRACK:
            return
        threshold = controls.field(sec("REG_MSE_DIV"), 0, 24)
        limit = max(1, controls.length("REG_DIV_COUNT"))
        for p in range(PAIRS):
            if mse_code(self.mse[p]) > threshold:
                self.divergence[p] += 1
                if self.divergence[p] >= limit:
                    self.diverged = True
            else:
                self.divergence[p] = 0

    def count_unlocked(self, controls, beat, lock):
        """Beats of a slave in TRACK with timing_lock low, in a cycle whose lock is given."""
        if self.state != TRACK or controls.ctrl("MASTER"):
            self.unlocked = 0
            return
        if not beat:
            return
        limit = controls.length("REG_LOCK_LIMIT")
        if lock:
            self.unlocked = 0
            return
        if limit and self.unlocked + 1 >= limit:
            self.diverged = True
            self.lock_over = True
        self.unlocked = min(self.unlocked + 1, UNLOCKED_MAX)

    def _land_samples(self, cycle, shift):
        for kind, values in self.pending_samples.pop(cycle, ()):
            if kind == "mse":
                self.mse = [leak(a, x, shift) for a, x in zip(self.mse, values)]
                self.mse_count = min(self.mse_count + 1, COUNT_MAX)
            else:
                raw, res = values
                self.raw = [leak(a, x, shift) for a, x in zip(self.raw, raw)]
                self.res = [leak(a, x, shift) for a, x in zip(self.res, res)]
                self.res_count = min(self.res_count + 1, COUNT_MAX)

    # checks

    def _cancel_passes(self, controls):
        shift = controls.field(sec("REG_CANCEL_CHECK"), 0, 5)
        return all((self.res[p] << shift) < self.raw[p] for p in range(PAIRS))

    def _equalize_passes(self, controls):
        threshold = controls.field(sec("REG_MSE_EQ"), 0, 24)
        return all(mse_code(self.mse[p]) < threshold for p in range(PAIRS))

    def _length(self, controls):
        if self.state == INIT:
            return self.init_length
        if self.state in (CANCEL, QUIET):
            return max(1, controls.length("REG_CANCEL_LEN"))
        if self.state == EQUALIZE:
            return max(1, controls.length("REG_EQUALIZE_LEN"))
        if self.state == EXCHANGE:
            return max(1, controls.length("REG_EXCHANGE_LEN"))
        return None

    # state register

    def _restart_cause(self, controls, state, phase_end, rate_changed, diverged=None):
        """Restart events of this cycle as (kind, event bits), or None."""
        if diverged is None:
            diverged = self.diverged
        bits = []
        kind = None
        if rate_changed and state != IDLE:
            kind = "rate"
        if phase_end and state == CANCEL and not self._cancel_passes(controls) or \
                phase_end and state == EQUALIZE and not self._equalize_passes(controls) or \
                phase_end and state == EXCHANGE and not self.armed:
            kind = kind or "fail"
            bits.append("TRAIN_FAIL")
        if diverged:
            kind = kind or "diverge"
            bits.append("DIVERGE")
        return (kind, bits) if kind else None

    def init_coming(self, controls, beat, lock, halt, pending_now, rate_changed):
        """A restart that fires at the end of this cycle into INIT, asked before
        count_unlocked() and advance() and changing nothing."""
        if halt or pending_now or self.restart_waiting is not None or not controls.ctrl("AUTO_RETRAIN"):
            return False
        length = self._length(controls)
        phase_end = beat and length is not None and self.phase_beats + 1 >= length
        limit = controls.length("REG_LOCK_LIMIT")
        unlocked_over = (self.state == TRACK and not controls.ctrl("MASTER") and beat and not lock and
                         bool(limit) and self.unlocked + 1 >= limit)
        cause = self._restart_cause(controls, self.state, phase_end, rate_changed, self.diverged or unlocked_over)
        return cause is not None

    def advance(self, cycle, beat, controls, halt, start, pending_now, rate_changed, leak_shift):
        """End of cycle: computes the state and gear shown from cycle + 1.

        leak_shift is MSE_CFG.LEAK as it stood in the cycle before this one.
        Returns a list of (event name, cycle it reads 1 in IRQ_STATUS).
        """
        events = []
        self.exchange_pass = False
        self.retrain_next = False
        self.init_entry = None
        state = self.state
        next_state = state
        next_gear = self.gear
        phase_end = False
        waiting = self.restart_waiting is not None

        # GEAR_LEN_h as it stands in the first cycle of the phase
        if self.phase_first:
            row = STEP_ROW.get(state)
            self.gear_length = 0 if row is None else controls.field(GEAR_LEN_ADDRESSES[row], 0, 20)
            self.phase_first = False

        # beats and the gear count on while a restart waits, but no check is taken
        if beat:
            number = self.phase_beats
            self.phase_beats += 1
            self.gear_beats += 1
            next_gear = gear_of(self.gear_beats, self.gear_length)
            length = self._length(controls)
            phase_end = not waiting and length is not None and number + 1 >= length

        # a restart happens now, or waits while the swap runs
        due = None
        if waiting:
            if not pending_now:
                due = self.restart_waiting
                self.restart_waiting = None
        else:
            cause = self._restart_cause(controls, state, phase_end, rate_changed)
            if cause is not None and pending_now:
                self.restart_waiting = cause
            else:
                due = cause
        if self.restart_waiting is not None:
            phase_end = False
        self.lock_ended = state == TRACK and (self.lock_ended or self.lock_over and not waiting)
        self.lock_over = False
        self.diverged = False

        enter_init = False
        anew = False
        if halt:
            # HALT and START in one cycle give IDLE
            next_state = IDLE
            anew = True
            replaced = due or self.restart_waiting
            if replaced is not None:
                events += replaced[1]
            self.restart_waiting = None
            self.start_waiting = False
        elif start and pending_now:
            self.start_waiting = True
        elif start or (self.first_cycle and controls.ctrl("AUTO_START")) or (self.start_waiting and not pending_now):
            enter_init = True
            self.start_waiting = False
            if due is not None:
                events += due[1]
        elif due is not None:
            enter_init = bool(controls.ctrl("AUTO_RETRAIN"))
            next_state = IDLE
            self.retrain_next = True
            events += due[1]
        elif phase_end:
            if state == INIT:
                next_state = CANCEL if controls.ctrl("MASTER") else QUIET
            elif state == CANCEL:
                next_state = QUIET if controls.ctrl("MASTER") else EQUALIZE
            elif state == QUIET:
                next_state = EQUALIZE if controls.ctrl("MASTER") else CANCEL
            elif state == EQUALIZE and self.thp:
                next_state = EXCHANGE
                events.append("SET_READY")
            elif state == EQUALIZE or state == EXCHANGE:
                next_state = TRACK
                events.append("TRAIN_DONE")
                self.exchange_pass = state == EXCHANGE

        if enter_init:
            next_state = INIT
            self.init_entry = cycle + 1
        if enter_init or anew or next_state != state:
            self.phase_beats = 0
            self.gear_beats = 0
            self.phase_first = True
            next_gear = 0
        if state == TRACK and next_state != TRACK:
            self.divergence = [0] * PAIRS
        self.first_cycle = False
        self.state = next_state
        self.gear = next_gear

        # monitors shown in the next cycle; an update landing in an INIT cycle is dropped
        if next_state == INIT:
            self.pending_samples.pop(cycle, None)
            self.mse = [0] * PAIRS
            self.raw = [0] * PAIRS
            self.res = [0] * PAIRS
            self.res_count = self.mse_count = 0
        elif state == INIT:
            self.pending_samples.pop(cycle, None)
        else:
            self._land_samples(cycle, leak_shift)
        return [(name, cycle + 2) for name in events]
