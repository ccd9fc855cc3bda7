"""Floating-point twin of the datapath: same filters and delays, no quantization."""

from dataclasses import dataclass

import numpy as np

from .params import AGGRESSORS, PAIRS, PATHS, Build, sec
from .regs import FFE_INIT_RESET
from .sec_model import ALIGN_OFFSET, FEXT_FIRST_LAG, LEVELS, level
from .sequencer import CANCEL, EQUALIZE, QUIET, STEP_ROW, STEP_STOP, TRACK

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


class FloatAdapt:
    """Floating-point twin of the adapting datapath.

    It has the filters, errors, update groups, steps and sequencer schedule of
    the hardware, with every value real and every update landing at once.
    Coefficients use the real units of FloatSet. The schedule is a function
    that gives (state, gear) for a cycle, so each update takes the step of its
    own decision cycle.
    """

    def __init__(self, build, steps, schedule, filtered=True, master=True, hold=None, ffe_init=None):
        self.build = build
        self.ffe_init = FFE_INIT_RESET / (1 << sec("FFE_COEF_FRAC")) if ffe_init is None else ffe_init
        self.steps = steps
        self.schedule = schedule
        self.filtered = filtered
        self.master = master
        self.hold = hold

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
        self.snapshots = {}
        wanted = set(snapshots)
        for b in range(count):
            if b in wanted:
                self.snapshots[b] = (echo.copy(), nxt.copy())
            cycle = int(beats[b])
            while write_at and cycle > write_at[0]:
                write_at.pop(0)
                echo[...] = 0
                nxt[...] = 0
                fext[...] = 0
                dfe[...] = 0
                ffe[...] = 0
                ffe[:, pre] = self.ffe_init
            state, _ = self.schedule(cycle)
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
                decide = cycle + fb_decide
                if self.schedule(decide)[0] in (CANCEL, EQUALIZE, TRACK):
                    sign = np.where(error[at] >= 0, 1.0, -1.0)
                    shift = self.shift("ffe", decide)
                    if shift != STEP_STOP:
                        ffe -= sign[:, None] * ffe_step[at + pre - ffe_taps + 1:at + pre + 1][::-1].T
                    shift = self.shift("dfe", decide)
                    if shift != STEP_STOP:
                        dfe += sign[:, None] * own.T * 2.0 ** -shift
                    shift = self.shift("fext", decide)
                    if shift != STEP_STOP:
                        group = n % groups
                        fext[:, group::groups] += sign[PATH_VICTIM][:, None] * lagged[group::groups].T \
                            * 2.0 ** -shift

            # canceller updates for sample j, decided T0(j + 31) + 15
            j = b - lead
            decide = cycle + cancel_decide
            state, _ = self.schedule(decide)
            if j >= 0 and state in (CANCEL, EQUALIZE, TRACK):
                at = pad + j
                if state == CANCEL:
                    cancel_error = residual[at]
                elif self.filtered:
                    cancel_error = np.einsum("pk,kp->p", ffe, error[at - pre:at - pre + ffe_taps])
                else:
                    cancel_error = error[at]
                sign = np.where(cancel_error >= 0, 1.0, -1.0)
                depth = at - ALIGN_OFFSET
                group = j % groups
                shift = self.shift("echo", decide)
                if shift != STEP_STOP:
                    window = levels[depth - echo_taps + 1:depth + 1][::-1]
                    echo[:, group::groups] += sign[:, None] * window[group::groups].T * 2.0 ** -shift
                shift = self.shift("next", decide)
                if shift != STEP_STOP:
                    window = path_levels[depth - next_taps + 1:depth + 1][::-1]
                    nxt[:, group::groups] += sign[PATH_VICTIM][:, None] * window[group::groups].T * 2.0 ** -shift
        self.coefficients = FloatSet(echo=echo, next=nxt, fext=fext, ffe=ffe, dfe=dfe)
        self.levels = hat[pad:pad + count - pre]
        return error[pad:pad + count - pre], residual[pad:pad + count]
