"""Floating-point twin of the THP build's adapting receiver."""

import numpy as np

from .float_model import PATH_AGGRESSOR, PATH_VICTIM, FloatAdapt, FloatSet, RuleState, slice_index
from .params import PAIRS, PATHS, sec
from .sec_model import ALIGN_OFFSET, FEXT_FIRST_LAG, level
from .sequencer import CANCEL, EQUALIZE, IDLE, INIT, PAM2_STATES, QUIET, STEP_STOP, TRACK

PAM2_LEVEL = 9.0
MODULO = 32.0
FOLD_LIMIT = 2


def fold(z):
    """Modulo count k, folded value f and folded level a of a PAM16 decision."""
    k = np.clip(np.floor((z + MODULO / 2) / MODULO), -FOLD_LIMIT, FOLD_LIMIT)
    f = z - MODULO * k
    return k, f, level(slice_index(f)).astype(float)


class ThpTwin(FloatAdapt):
    """The THP build's receiver with every value real: the training feedback
    filter on PAM2 decisions, the modulo slicer on PAM16, FEXT on the unfolded
    decisions and the cancellers on the precoded line values.

    FloatSet.dfe holds the training feedback set Q."""

    def run(self, x, line, beats, init_entries, snapshots=()):
        """Errors (decision, pair) of a run with line value line[b] (levels, precoded in TRACK) sent at beat b."""
        build = self.build
        pre = build.ffe_pre
        lead = sec("EF_LEAD") + sec("FFE_PRE")
        groups = sec("UPDATE_GROUPS")
        taps_q = sec("THP_TAPS")
        count = len(beats)
        pad = max(build.echo_taps, build.next_taps, taps_q) + ALIGN_OFFSET + 2 * build.ffe_taps + 64
        levels = np.zeros((count + pad, PAIRS))
        path_levels = np.zeros((count + pad, PATHS))
        residual = np.zeros((count + pad, PAIRS))
        ffe_step = np.zeros((count + pad, PAIRS))
        unfolded = np.zeros((count + pad, PAIRS))
        path_unfolded = np.zeros((count + pad, PATHS))
        folded = np.zeros((count + pad, PAIRS))
        # b(n) is +9 before the first decision
        signs = np.full((count + pad, PAIRS), PAM2_LEVEL)
        error = np.zeros((count + pad, PAIRS))
        echo = np.zeros((PAIRS, build.echo_taps))
        nxt = np.zeros((PATHS, build.next_taps))
        fext = np.zeros((PATHS, build.fext_taps))
        ffe = np.zeros((PAIRS, build.ffe_taps))
        tfb = np.zeros((PAIRS, taps_q))
        echo_taps, next_taps, fext_taps, ffe_taps = build.echo_taps, build.next_taps, build.fext_taps, build.ffe_taps
        write_at = [e + sec("INIT_WRITE") for e in sorted(init_entries)]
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
                for taps in (echo, nxt, fext, ffe, tfb):
                    taps[...] = 0
                ffe[:, pre] = self.ffe_init
                rules.clear()
            state, _ = self.schedule(cycle)
            monitoring = state not in (IDLE, INIT, CANCEL, QUIET)
            row = pad + b
            levels[row] = 0 if state == QUIET else line[b]
            path_levels[row] = levels[row][PATH_AGGRESSOR]

            # residual and its FFE step
            depth = row - ALIGN_OFFSET
            replica = np.einsum("pk,kp->p", echo, levels[depth - echo_taps + 1:depth + 1][::-1])
            paths = np.einsum("sk,ks->s", nxt, path_levels[depth - next_taps + 1:depth + 1][::-1])
            replica += paths.reshape(PAIRS, 3).sum(axis=1)
            residual[row] = x[b] - replica
            if state == CANCEL:
                rules.take_residual(residual[row])
            shift = self.shift("ffe", cycle + ing_lat + 1)
            ffe_step[row] = 0 if shift == STEP_STOP else residual[row] * 2.0 ** -shift

            # PAM2 with the training feedback, or the modulo slicer
            n = b - pre
            if n >= 0:
                at = pad + n
                span = residual[at + pre - ffe_taps + 1:at + pre + 1][::-1]
                z = np.einsum("pk,kp->p", ffe, span)
                lagged = path_unfolded[at - fext_taps - FEXT_FIRST_LAG + 1:at - FEXT_FIRST_LAG + 1][::-1]
                z -= np.einsum("sk,ks->s", fext, lagged).reshape(PAIRS, 3).sum(axis=1)
                back = signs[at - taps_q:at][::-1]
                if self.schedule(cycle + dec_lat - 1)[0] in PAM2_STATES:
                    f = z - np.einsum("pk,kp->p", tfb, back)
                    a = np.where(f >= 0, PAM2_LEVEL, -PAM2_LEVEL)
                    u = a
                else:
                    k, f, a = fold(z)
                    u = a + MODULO * k
                unfolded[at] = u
                path_unfolded[at] = u[PATH_AGGRESSOR]
                signs[at] = np.where(u >= 0, PAM2_LEVEL, -PAM2_LEVEL)
                folded[at] = a
                error[at] = f - a
                if monitoring:
                    rules.take_slicer(error[at])

                decide = cycle + fb_decide
                decide_state = self.schedule(decide)[0]
                if decide_state in (CANCEL, EQUALIZE, TRACK):
                    sign = np.where(error[at] >= 0, 1.0, -1.0)
                    gain_only = self.gain_gear(decide)
                    window = ffe_step[at + pre - ffe_taps + 1:at + pre + 1][::-1]
                    if self.shift("ffe", decide) != STEP_STOP and gain_only:
                        ffe[:, pre] -= sign * window[pre]
                    elif self.shift("ffe", decide) != STEP_STOP:
                        ffe -= sign[:, None] * window.T
                    shift = self.shift("dfe", decide)
                    if shift != STEP_STOP and decide_state == EQUALIZE and not gain_only:
                        tfb += sign[:, None] * back.T * 2.0 ** -shift
                    shift = self.shift("fext", decide)
                    if shift != STEP_STOP and not gain_only:
                        group = n % groups
                        fext[:, group::groups] += sign[PATH_VICTIM][:, None] * lagged[group::groups].T \
                            * 2.0 ** -shift

            # canceller updates for sample j on the line values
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
        self.coefficients = FloatSet(echo=echo, next=nxt, fext=fext, ffe=ffe, dfe=tfb)
        self.levels = folded[pad:pad + count - pre]
        return error[pad:pad + count - pre], residual[pad:pad + count]
