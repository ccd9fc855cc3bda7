"""Floating-point twin of the datapath: same filters and delays, no quantization."""

import math
from dataclasses import dataclass

import numpy as np

from .params import AGGRESSORS, PAIRS, PATHS, Build, sec
from .regs import FFE_INIT_RESET
from .sec_model import ALIGN_OFFSET, FEXT_FIRST_LAG, LEVELS, level
from .sequencer import CANCEL, EQUALIZE, IDLE, INIT, QUIET, STEP_ROW, STEP_STOP, TRACK

GAIN_UNITY = 1 << sec("GAIN_FRAC")
AGGRESSOR_INDEX = np.array(AGGRESSORS)
PATH_AGGRESSOR = AGGRESSOR_INDEX.reshape(-1)
PATH_VICTIM = np.repeat(np.arange(PAIRS), 3)


@dataclass
class FloatSet:
    """Coefficients in real units: echo and NEXT in ADC LSB per level,
    FFE in level per ADC LSB, DFE and FEXT in level per level."""

    echo: np.ndarray
    next: np.ndarray
    fext: np.ndarray
    ffe: np.ndarray
    dfe: np.ndarray

    @classmethod
    def from_codes(cls, codes):
        return cls(
            echo=np.asarray(codes["echo"]) / (1 << sec("CANCEL_FRAC")),
            next=np.asarray(codes["next"]) / (1 << sec("CANCEL_FRAC")),
            fext=np.asarray(codes["fext"]) / (1 << sec("FB_COEF_FRAC")),
            ffe=np.asarray(codes["ffe"]) / (1 << sec("FFE_COEF_FRAC")),
            dfe=np.asarray(codes["dfe"]) / (1 << sec("FB_COEF_FRAC")),
        )

@dataclass
class FloatResult:
    aligned: np.ndarray
    replica: np.ndarray
    residual: np.ndarray
    y: np.ndarray
    z: np.ndarray
    index: np.ndarray
    error: np.ndarray


def slice_index(z, pam2=False):
    if pam2:
        return np.where(z >= 0, sec("PAM2_HIGH_IDX"), sec("PAM2_LOW_IDX"))
    return np.clip(np.floor(z / 2.0).astype(np.int64) + LEVELS // 2, 0, LEVELS - 1)


class FloatDatapath:
    def __init__(self, build=None):
        self.build = build or Build()

    def run(self, x, txsym, coefs, offset=None, gain=None, bulk=None, align=None, quiet=None,
            forced=None, pam2=False):
        """Float outputs for one run with one coefficient set and fixed configuration.

        forced, if given, holds decision levels the DFE and FEXT use instead
        of the twin's own decisions.
        """
        build = self.build
        x = np.asarray(x, dtype=float)
        count = x.shape[0]
        offset = np.zeros(PAIRS) if offset is None else np.asarray(offset)
        gain = np.full(PAIRS, GAIN_UNITY) if gain is None else np.asarray(gain)
        bulk = np.zeros(PAIRS, dtype=int) if bulk is None else np.asarray(bulk)
        align = np.zeros(PAIRS, dtype=int) if align is None else np.asarray(align)
        quiet = np.zeros(count, dtype=bool) if quiet is None else quiet

        # ingress
        trimmed = (x - offset) * gain / GAIN_UNITY
        skew = bulk - bulk.min()
        aligned = np.zeros_like(trimmed)
        for p in range(PAIRS):
            aligned[skew[p]:, p] = trimmed[:count - skew[p], p]

        # replica and residual
        levels = np.where(quiet[:, None], 0, level(txsym)).astype(float)
        replica = np.zeros((count, PAIRS))
        for p in range(PAIRS):
            total = np.convolve(levels[:, p], coefs.echo[p])[:count]
            for s, q in enumerate(AGGRESSORS[p]):
                total += np.convolve(levels[:, q], coefs.next[3 * p + s])[:count]
            depth = np.arange(count) - ALIGN_OFFSET - align[p]
            replica[:, p] = np.where(depth >= 0, total[np.maximum(depth, 0)], 0.0)
        residual = aligned - replica

        # FFE
        decisions = count - build.ffe_pre
        y = np.zeros((decisions, PAIRS))
        for p in range(PAIRS):
            y[:, p] = np.convolve(residual[:, p], coefs.ffe[p])[build.ffe_pre:count]

        # DFE, FEXT and slicer
        dfe_taps = coefs.dfe.shape[1]
        fext_taps = coefs.fext.shape[1]
        pad = max(dfe_taps, fext_taps + FEXT_FIRST_LAG - 1)
        history = np.zeros((decisions + pad, PAIRS))
        z = np.zeros((decisions, PAIRS))
        fext_coefs = coefs.fext.reshape(PAIRS, 3, -1)
        for n in range(decisions):
            top = n + pad
            own = history[top - dfe_taps:top][::-1]
            lagged = history[top - fext_taps - FEXT_FIRST_LAG + 1:top - FEXT_FIRST_LAG + 1][::-1]
            z[n] = (y[n] - (coefs.dfe * own.T).sum(axis=1)
                    - (fext_coefs * lagged.T[AGGRESSOR_INDEX]).sum(axis=(1, 2)))
            history[top] = forced[n] if forced is not None else level(slice_index(z[n], pam2))
        index = slice_index(z, pam2)
        error = z - level(index)
        return FloatResult(aligned, replica, residual, y, z, index, error)


def snr_db(error):
    """Slicer SNR in dB from errors in level units, PAM16 signal power."""
    signal = ((LEVELS ** 2) - 1) / 3.0
    return 10 * np.log10(signal / np.mean(np.asarray(error) ** 2))


@dataclass(frozen=True)
class StepRule:
    """Canceller step at the weighted least-squares rate, per victim pair.

    The exact rule steps a tap after its n-th update by
    sqrt(pi/2) / (sigma(n) * sigma_x^2 * W(n)), with W(n) the sum of
    1 / sigma(k)^2 over that tap's updates. The geared rule keeps sigma^2 and W
    as quarter-bit logarithms, with sigma^2 taken from the residual monitor in
    CANCEL and from the MSE monitor less twice the FFE main tap afterwards,
    and W summed over every update decision of the pair. Either is capped by
    the step table, and a table shift of 31 still stops the class.
    """

    geared: bool = False
    # rule shift offsets of echo and NEXT in quarter bits, geared rule only
    offset: tuple = (12, 12)
    # saturation value of the geared W, in 1 / LSB^2
    w_cap: float = math.inf
    # leak of the error power averages, 2^-leak per beat
    leak: int = 10


# sqrt(pi/2) of sign-error on a Gaussian error, and the PAM16 symbol power
SIGN_LOSS = math.sqrt(math.pi / 2.0)
SYMBOL_POWER = (LEVELS ** 2 - 1) / 3.0
# quarter-bit mantissas 8, 7, 6 and 5 eighths
RULE_MANTISSA = (1.0, 0.875, 0.75, 0.625)
# increments of the geared W span 2^-20 to 2^8, from an error power of 2^-8 to 2^20
RULE_INCREMENT_LIMIT = 8
RULE_POWER_RANGE = (-32, 80)
# 2^(-f/4) with eight fraction bits
RULE_INCREMENT = (1.0, 215 / 256, 181 / 256, 152 / 256)


def quarter_log(value):
    """Leading-one position times four plus the two bits below it, of a positive real."""
    value = max(float(value), 2.0 ** -40)
    whole = math.floor(math.log2(value))
    fraction = int((value / 2.0 ** whole - 1.0) * 4.0)
    return 4 * whole + min(fraction, 3)


def quarter_step(shift):
    """Step size of a quarter-bit shift."""
    return 2.0 ** -(shift >> 2) * RULE_MANTISSA[shift & 3]


class RuleState:
    """Error averages, weights and the bound's weight of the canceller step rule, per victim pair.

    The residual average is taken in CANCEL and the slicer and filtered error
    averages in EQUALIZE and TRACK, each from 0 after INIT. The rule adds
    nothing to W, and the table step applies, until the average it reads has
    taken 2^leak values, because a young average is far under the true power
    and would give the first updates a weight that stalls the cancellers."""

    def __init__(self, rule, groups, pre, noise_variance):
        self.rule = rule
        self.groups = groups
        self.pre = pre
        self.noise_variance = noise_variance
        self.leak = 2.0 ** -(rule.leak if rule else 10)
        self.full = 1 << (rule.leak if rule else 10)
        self.bound_weight = np.zeros(PAIRS)
        self.clear()

    def clear(self):
        self.residual_power = np.zeros(PAIRS)
        self.filtered_power = np.zeros(PAIRS)
        self.slicer_power = np.zeros(PAIRS)
        self.referred_power = np.zeros(PAIRS)
        self.residual_age = self.slicer_age = 0
        self.weight = np.zeros((PAIRS, self.groups))
        self.geared_weight = np.zeros(PAIRS)

    def rule_weight(self):
        """W summed over every update of each pair."""
        if self.rule and self.rule.geared:
            return self.geared_weight.copy()
        return self.weight.sum(axis=1)

    def take_residual(self, residual):
        self.residual_power += (residual ** 2 - self.residual_power) * self.leak
        self.residual_age += 1

    def take_slicer(self, error):
        self.slicer_power += (error ** 2 - self.slicer_power) * self.leak
        self.slicer_age += 1

    def take_filtered(self, filtered_error, ffe):
        """The filtered error, and its power referred to the canceller input through the FFE energy."""
        self.filtered_power += (filtered_error ** 2 - self.filtered_power) * self.leak
        gain = np.sum(ffe ** 2, axis=1)
        self.referred_power = self.filtered_power / np.maximum(gain, 1e-30) ** 2

    def steps(self, cancel, group, echo_shift, next_shift, ffe):
        """Echo and NEXT steps per pair of one canceller update, echo_shift not STEP_STOP."""
        rule = self.rule
        echo_step = np.full(PAIRS, 2.0 ** -echo_shift)
        next_step = np.full(PAIRS, 2.0 ** -next_shift)
        if self.noise_variance is not None:
            bound_power = self.noise_variance if cancel else self.referred_power
            self.bound_weight += 1.0 / (self.groups * np.maximum(bound_power, 1e-30))
        ready = (self.residual_age if cancel else self.slicer_age) >= self.full
        if not rule or not ready:
            return echo_step, next_step
        if not rule.geared:
            power = np.maximum(self.residual_power if cancel else self.referred_power, 1e-30)
            self.weight[:, group] += np.minimum(1.0 / power, 2.0 ** RULE_INCREMENT_LIMIT)
            step = SIGN_LOSS / (np.sqrt(power) * SYMBOL_POWER * self.weight[:, group])
            return np.minimum(echo_step, step), np.minimum(next_step, step)
        for p in range(PAIRS):
            if cancel:
                log_power = quarter_log(self.residual_power[p])
            else:
                log_power = quarter_log(self.slicer_power[p]) - 2 * quarter_log(abs(ffe[p, self.pre]))
            log_power = min(max(log_power, RULE_POWER_RANGE[0]), RULE_POWER_RANGE[1])
            increment = 2.0 ** -(log_power >> 2) * RULE_INCREMENT[log_power & 3]
            self.geared_weight[p] = min(self.geared_weight[p] + increment, rule.w_cap)
            base = (log_power >> 1) + quarter_log(self.geared_weight[p])
            echo_step[p] = quarter_step(max(4 * echo_shift, base + rule.offset[0]))
            if next_shift != STEP_STOP:
                next_step[p] = quarter_step(max(4 * next_shift, base + rule.offset[1]))
        return echo_step, next_step


class FloatAdapt:
    """Floating-point twin of the adapting datapath.

    It has the filters, errors, update groups, steps and sequencer schedule of
    the hardware, with every value real and every update landing at once.
    Coefficients use the real units of FloatSet. The schedule is a function
    that gives (state, gear) for a cycle, so each update takes the step of its
    own decision cycle.
    """

    def __init__(self, build, steps, schedule, filtered=True, master=True, hold=None, ffe_init=None, rule=None,
                 gain_gears=0, noise_variance=None):
        self.build = build
        self.rule = rule
        self.gain_gears = gain_gears
        self.noise_variance = noise_variance
        self.ffe_init = FFE_INIT_RESET / (1 << sec("FFE_COEF_FRAC")) if ffe_init is None else ffe_init
        self.steps = steps
        self.schedule = schedule
        self.filtered = filtered
        self.master = master
        self.hold = hold

    def gain_gear(self, cycle):
        state, gear = self.schedule(cycle)
        return state == EQUALIZE and gear < self.gain_gears

    def shift(self, name, cycle):
        state, gear = self.schedule(cycle)
        row = STEP_ROW.get(state)
        if row is None:
            return STEP_STOP
        return self.steps[(name, row)][gear]

    def run(self, x, txsym, beats, init_entries, snapshots=()):
        """Errors (decision, pair) of a run with beat b in cycle beats[b], unity trim and zero delays.

        INIT sets the FFE main tap to ffe_init, FFE_INIT.VALUE in real units.
        The echo and NEXT taps as they stand before each beat in snapshots
        are kept in self.snapshots."""
        build = self.build
        pre = build.ffe_pre
        lead = sec("EF_LEAD") + sec("FFE_PRE")
        groups = sec("UPDATE_GROUPS")
        count = len(beats)
        pad = max(build.echo_taps, build.next_taps) + ALIGN_OFFSET + 2 * build.ffe_taps + 64
        levels = np.zeros((count + pad, PAIRS))
        # levels and decisions of the aggressor of each path, so NEXT and FEXT slice without gathers
        path_levels = np.zeros((count + pad, PATHS))
        residual = np.zeros((count + pad, PAIRS))
        ffe_step = np.zeros((count + pad, PAIRS))
        hat = np.zeros((count + pad, PAIRS))
        path_hat = np.zeros((count + pad, PATHS))
        error = np.zeros((count + pad, PAIRS))
        echo = np.zeros((PAIRS, build.echo_taps))
        nxt = np.zeros((PATHS, build.next_taps))
        fext = np.zeros((PATHS, build.fext_taps))
        ffe = np.zeros((PAIRS, build.ffe_taps))
        dfe = np.zeros((PAIRS, build.dfe_taps))
        echo_taps, next_taps, fext_taps = build.echo_taps, build.next_taps, build.fext_taps
        ffe_taps, dfe_taps = build.ffe_taps, build.dfe_taps
        entries = sorted(init_entries)
        write_at = [e + sec("INIT_WRITE") for e in entries]
        tx_levels = level(txsym)
        ing_lat, dec_lat = sec("ING_LAT"), sec("DEC_LAT")
        fb_decide, cancel_decide = sec("FB_DECIDE"), sec("CANCEL_DECIDE")
        rules = self.rule_state = RuleState(self.rule, groups, pre, self.noise_variance)
        self.snapshots = {}
        self.bound_weight = {}
        self.rule_weight = {}
        wanted = set(snapshots)
        for b in range(count):
            if b in wanted:
                self.snapshots[b] = (echo.copy(), nxt.copy())
                self.bound_weight[b] = rules.bound_weight.copy()
                self.rule_weight[b] = rules.rule_weight()
            cycle = int(beats[b])
            while write_at and cycle > write_at[0]:
                write_at.pop(0)
                echo[...] = 0
                nxt[...] = 0
                fext[...] = 0
                dfe[...] = 0
                ffe[...] = 0
                ffe[:, pre] = self.ffe_init
                rules.clear()
            state, _ = self.schedule(cycle)
            monitoring = state in (EQUALIZE, TRACK)
            if self.hold is not None and not self.master and state in (EQUALIZE, TRACK):
                ffe[:, pre - 1] = self.hold
            row = pad + b
            levels[row] = 0 if state == QUIET else tx_levels[b]
            path_levels[row] = levels[row][PATH_AGGRESSOR]

            # residual and the FFE step it brings; rows of a reversed slice are taps
            depth = row - ALIGN_OFFSET
            replica = np.einsum("pk,kp->p", echo, levels[depth - echo_taps + 1:depth + 1][::-1])
            paths = np.einsum("sk,ks->s", nxt, path_levels[depth - next_taps + 1:depth + 1][::-1])
            replica += paths.reshape(PAIRS, 3).sum(axis=1)
            residual[row] = x[b] - replica
            if state == CANCEL:
                rules.take_residual(residual[row])
            shift = self.shift("ffe", cycle + ing_lat + 1)
            ffe_step[row] = 0 if shift == STEP_STOP else residual[row] * 2.0 ** -shift

            # decision and its feedback updates
            n = b - pre
            if n >= 0:
                at = pad + n
                span = residual[at + pre - ffe_taps + 1:at + pre + 1][::-1]
                y = np.einsum("pk,kp->p", ffe, span)
                own = hat[at - dfe_taps:at][::-1]
                z = y - np.einsum("pk,kp->p", dfe, own)
                lagged = path_hat[at - fext_taps - FEXT_FIRST_LAG + 1:at - FEXT_FIRST_LAG + 1][::-1]
                z -= np.einsum("sk,ks->s", fext, lagged).reshape(PAIRS, 3).sum(axis=1)
                pam2 = self.schedule(cycle + dec_lat - 1)[0] == EQUALIZE
                hat[at] = level(slice_index(z, pam2))
                path_hat[at] = hat[at][PATH_AGGRESSOR]
                error[at] = z - hat[at]
                if monitoring:
                    rules.take_slicer(error[at])
                decide = cycle + fb_decide
                if self.schedule(decide)[0] in (CANCEL, EQUALIZE, TRACK):
                    sign = np.where(error[at] >= 0, 1.0, -1.0)
                    gain_only = self.gain_gear(decide)
                    shift = self.shift("ffe", decide)
                    if shift != STEP_STOP and gain_only:
                        ffe[:, pre] -= sign * ffe_step[at + pre - ffe_taps + 1:at + pre + 1][::-1][pre]
                    elif shift != STEP_STOP:
                        ffe -= sign[:, None] * ffe_step[at + pre - ffe_taps + 1:at + pre + 1][::-1].T
                    shift = self.shift("dfe", decide)
                    if shift != STEP_STOP and not gain_only:
                        dfe += sign[:, None] * own.T * 2.0 ** -shift
                    shift = self.shift("fext", decide)
                    if shift != STEP_STOP and not gain_only:
                        group = n % groups
                        fext[:, group::groups] += sign[PATH_VICTIM][:, None] * lagged[group::groups].T \
                            * 2.0 ** -shift

            # canceller updates for sample j, decided T0(j + 31) + 15
            j = b - lead
            decide = cycle + cancel_decide
            state, _ = self.schedule(decide)
            if j >= 0:
                at = pad + j
                filtered_error = np.einsum("pk,kp->p", ffe, error[at - pre:at - pre + ffe_taps])
                if monitoring:
                    rules.take_filtered(filtered_error, ffe)
            if j >= 0 and state in (CANCEL, EQUALIZE, TRACK):
                if state == CANCEL:
                    cancel_error = residual[at]
                elif self.filtered:
                    cancel_error = filtered_error
                else:
                    cancel_error = error[at]
                sign = np.where(cancel_error >= 0, 1.0, -1.0)
                depth = at - ALIGN_OFFSET
                group = j % groups
                echo_shift, next_shift = self.shift("echo", decide), self.shift("next", decide)
                next_step = np.full(PAIRS, 2.0 ** -next_shift)
                if echo_shift != STEP_STOP:
                    echo_step, next_step = rules.steps(state == CANCEL, group, echo_shift, next_shift, ffe)
                    window = levels[depth - echo_taps + 1:depth + 1][::-1]
                    echo[:, group::groups] += (sign * echo_step)[:, None] * window[group::groups].T
                if next_shift != STEP_STOP:
                    window = path_levels[depth - next_taps + 1:depth + 1][::-1]
                    nxt[:, group::groups] += (sign * next_step)[PATH_VICTIM][:, None] * window[group::groups].T
        self.bound_weight["end"] = rules.bound_weight.copy()
        self.rule_weight["end"] = rules.rule_weight()
        self.coefficients = FloatSet(echo=echo, next=nxt, fext=fext, ffe=ffe, dfe=dfe)
        self.levels = hat[pad:pad + count - pre]
        self.error = error[pad:pad + count - pre]
        return self.error, residual[pad:pad + count]
