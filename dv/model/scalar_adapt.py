"""Slow scalar reference for adaptation, with direct-form sums over a history of the live bank."""

import bisect

from .params import AGGRESSORS, PAIRS, sec

STOP = 31
FFE_INIT_ADDRESS = 0x049
FILT_CFG_ADDRESS = 0x04A
MONITOR_FRAC = 8
NOT_YET = float("inf")


def sat(value, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return min(max(value, low), high)


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def quarter_log(value):
    lead = value.bit_length() - 1
    return 4 * lead + (4 * value >> lead) % 4


def sgn(value):
    return 1 if value >= 0 else -1


def lfsr(word):
    """The dither word after one use: 19 steps of x^20 + x^17 + 1."""
    for _ in range(19):
        word = ((word << 1) | (((word >> 19) ^ (word >> 16)) & 1)) & 0xFFFFF
    return word


def step(x, shift, p_bits, rho):
    if shift <= p_bits:
        return x << (p_bits - shift)
    drop = shift - p_bits
    return (x + rho % (1 << drop)) >> drop


class History:
    """Snapshots of one filter's live bank (24-bit values) by landing cycle."""

    def __init__(self, taps, rows):
        self.taps = taps
        self.rows = rows
        self.cycles = [-1]
        self.banks = [[[0] * rows for _ in range(taps)]]

    def at(self, cycle):
        """The bank as it stands in cycle: every landing at the end of an earlier cycle."""
        return self.banks[bisect.bisect_left(self.cycles, cycle) - 1]

    def land(self, cycle, change):
        assert cycle >= self.cycles[-1], "landings out of cycle order"
        if self.cycles[-1] != cycle:
            self.cycles.append(cycle)
            self.banks.append([row[:] for row in self.banks[-1]])
        change(self.banks[-1])


class ScalarAdapt:
    """One segment without reset, started from power-up with INIT before the first beat.

    Each tap value is looked up as it stood in the cycle the specification
    gives for that tap, and updates are computed in the order of their
    landing cycles. State, gear and INIT entries come from the model, whose
    sequencer has its own hand-worked test. swaps holds (write cycle, class),
    with the start beat S appended for a swap armed for TRACK.
    In the THP build the chains take the precoded value, the slicer folds and
    FEXT runs on the unfolded decision."""

    def __init__(self, build, beats, x, txsym, writes, timeline, gears, init_entries, swaps, reset_req,
                 final_state, end, bulk, align, clip_level, started=None):
        self.build = build
        self.thp = bool(build.thp)
        self.pre = build.ffe_pre
        self.t0 = [int(c) for c in beats]
        self.count = len(beats)
        self.x = [list(map(int, row)) for row in x]
        self.txsym = [list(map(int, row)) for row in txsym]
        self.timeline = timeline
        self.timeline_cycles = [c for c, _ in timeline]
        # settled(t) of the timing loop as (cycle, value) changes, from the model's loop
        self.started = started or [(0, False)]
        self.started_cycles = [c for c, _ in self.started]
        self.gears = gears
        self.gear_cycles = [c for c, _ in gears]
        self.init_entries = init_entries
        # the drain freezes adaptation from the first cycle with reset_req high until reset
        self.drain_from = next((c for c in range(0, end + 1) if reset_req(c)), NOT_YET)
        self.final_state = final_state
        self.end = end
        self.bulk = list(bulk)
        self.align = list(align)
        self.writes = writes
        self.overflow = set()
        self.frozen_by = {}
        self.holds = 0
        self.keeps = 0
        self.landed = {}
        taps = {"echo": build.echo_taps, "next": build.next_taps, "fext": build.fext_taps,
                "ffe": build.ffe_taps, "dfe": build.dfe_taps}
        rows = {"echo": PAIRS, "next": 3 * PAIRS, "fext": 3 * PAIRS, "ffe": PAIRS, "dfe": PAIRS}
        self.taps = taps
        self.history = {name: History(taps[name], rows[name]) for name in taps}
        # training feedback filter of the THP build, which has no shadow bank
        self.training_taps = sec("THP_TAPS") if self.thp else 0
        if self.thp:
            self.history["tfb"] = History(self.training_taps, PAIRS)
        # decisions below this one after reset keep level 0 in the slicer
        feedback = self.training_taps if self.thp else taps["dfe"]
        self.held = build.echo_taps + sec("FLUSH_EXTRA") - max(feedback, taps["fext"] + 1)

        # register words by the cycle they take effect
        from .regs import RegisterFile
        regs = RegisterFile(build)
        self.reset_words = dict(regs.words)
        self.changes = []
        for cycle, address, data, byteenable in writes:
            if reset_req(cycle):
                continue
            regs.swap_pending = False
            regs.write(address, data, byteenable)
            if address in regs.by_address:
                self.changes.append((cycle + 3, address, regs.words[address]))
        self.change_cycles = [c for c, _, _ in self.changes]

        # swaps: the new set is the shadow window as written before the swap
        self.swaps = []
        self.precoder_events = [(entry + sec("INIT_WRITE") + 1, "init", None) for entry in init_entries]
        for write, swap_class, *armed in swaps:
            # an armed precoder swap comes with its own start, the first beat of TRACK
            if armed:
                start = armed[0]
            else:
                i0 = next(i for i, c in enumerate(self.t0) if c >= write + 2)
                start = i0 + sec("SWAP_DRAIN")
            switch = start + build.echo_taps + sec("SWAP_LEAD")
            done = self.t0[switch + self.pre] + sec("LAT_CYCLES") if switch + self.pre < self.count else NOT_YET
            new = None
            if swap_class & 1:
                new = {}
                for name in taps:
                    base = {"echo": 0x000, "next": 0x500, "fext": 0xB00, "ffe": 0xC00, "dfe": 0xC80}[name]
                    stride = {"echo": 320, "next": 128, "fext": 16, "ffe": 32, "dfe": 24}[name]
                    new[name] = [[self._shadow_word(sec("SHADOW_BASE") + base + stride * row + tap, write)
                                  << sec("GUARD_W") for row in range(rows[name])] for tap in range(taps[name])]
            else:
                done = self.t0[start] + sec("TXDAC_LAT") if start < self.count else NOT_YET
            if self.thp and swap_class & 2:
                precoder = [[self._shadow_word(sec("SHADOW_BASE") + 0xD00 + 24 * p + k, write) for k in range(24)]
                            for p in range(PAIRS)]
                self.precoder_events.append((self.t0[start] if start < self.count else NOT_YET, "swap",
                                             (start, precoder)))
            self.swaps.append(dict(write=write, switch=switch, end=done, new=new, holds=[]))
        self.precoder_events.sort(key=lambda event: event[0])
        self.precoded_values = []

        # clip flags of aligned samples and the hold count after each sample's ingress cycle
        self.clip = []
        for j in range(self.count):
            flag = False
            for p in range(PAIRS):
                source = j - (self.bulk[p] - min(self.bulk))
                if source >= 0 and (self.x[source][p] >= clip_level or self.x[source][p] <= -clip_level - 1):
                    flag = True
            self.clip.append(flag)
        self.clip_cycles = []
        self.clip_counts = []
        count = 0
        for j in range(self.count):
            cycle = self.t0[j] + sec("ING_LAT")
            if self.clip[j]:
                count = self.bits(sec("REG_CLIP_CFG"), 16, 16, cycle)
            elif count:
                count -= 1
            self.clip_cycles.append(cycle)
            self.clip_counts.append(count)

        self.residuals = {}
        self.decisions = {}
        # THP build: the partner's sequence w rebuilt from our decisions, by decision
        self.rebuilt_values = []
        # decisions whose FEXT update was made in TRACK
        self.track_fext = []
        self.levels = {}

        # dither words by updater index: echo p, NEXT 4 + path, FEXT 16 + path, FFE 28 + p, DFE 32 + p,
        # training feedback 36 + p
        self.rho = [(40503 * (i + 1)) % (1 << 20) for i in range(40)]
        self.ffe_rho = []
        self.dithered = {}

        # monitor samples by the cycle C from which they are included
        self.monitor_samples = {}
        for j in range(self.count):
            if self.state(self.t0[j] + 5) == sec("ST_CANCEL"):
                self.monitor_samples.setdefault(self.t0[j] + 8, []).append(("cancel", j))
        for n in range(self.count - self.pre):
            taken = self.t0[n + self.pre] + 12
            if self.state(taken) in (sec("ST_IDLE"), sec("ST_EQUALIZE"), sec("ST_EXCHANGE"), sec("ST_TRACK")):
                self.monitor_samples.setdefault(taken + 3, []).append(("mse", n))
        self.monitor_next = self.t0[0] if self.t0 else 0
        self.monitor_values = ([0] * PAIRS, [0] * PAIRS, [0] * PAIRS)
        # samples in M and in Ares since INIT
        self.monitor_counts = (0, 0)
        # canceller step rule: W_p after each landing, as (landing cycle, four values)
        self.weights = [(-1, [0] * PAIRS)]
        self.weight_cycles = [-1]
        self.capped = 0
        self.gain_updates = 0
        self.rule_shifts = []
        self.init_spans = []
        for number, (cycle, state) in enumerate(timeline):
            if state == sec("ST_INIT"):
                last = timeline[number + 1][0] - 1 if number + 1 < len(timeline) else NOT_YET
                self.init_spans.append((cycle, last))

    # inputs and controls

    def _shadow_word(self, address, before):
        value = 0
        for cycle, where, data, byteenable in self.writes:
            if cycle < before and where == address and byteenable & 7 == 7:
                value = data & 0x3FFFF
        return value - (1 << 18) if value >> 17 else value

    def word(self, address, cycle):
        value = self.reset_words.get(address, 0)
        for when, where, word in self.changes[:bisect.bisect_right(self.change_cycles, cycle)]:
            if where == address:
                value = word
        return value

    def bits(self, address, lsb, width, cycle):
        return (self.word(address, cycle) >> lsb) & ((1 << width) - 1)

    def state(self, cycle):
        if cycle > self.end:
            return self.final_state
        return self.timeline[bisect.bisect_right(self.timeline_cycles, cycle) - 1][1]

    def gear(self, cycle):
        return self.gears[bisect.bisect_right(self.gear_cycles, cycle) - 1][1]

    def shift(self, name, cycle):
        row = {sec("ST_CANCEL"): 0, sec("ST_EQUALIZE"): 1, sec("ST_TRACK"): 2}.get(self.state(cycle))
        if row is None:
            return STOP
        index = ("echo", "next", "fext", "ffe", "dfe").index(name)
        gear = self.gear(cycle)
        return self.bits(0x060 + 2 * (3 * index + row) + gear // 4, 8 * (gear % 4), 5, cycle)

    def use(self, first, count, shift, p_bits, used=None):
        """Dither words first to first + count - 1 for one update, advanced if the shift drops bits."""
        words = self.rho[first:first + count]
        if shift > p_bits:
            self.dithered[first] = self.dithered.get(first, 0) + 1
            for k in range(count):
                if used is None or used[k]:
                    self.rho[first + k] = lfsr(self.rho[first + k])
        return words

    def cycle(self, index):
        return self.t0[index] if 0 <= index < self.count else NOT_YET

    def pending(self, cycle):
        return any(s["write"] < cycle < s["end"] for s in self.swaps)

    def clip_count(self, cycle):
        position = bisect.bisect_left(self.clip_cycles, cycle) - 1
        return self.clip_counts[position] if position >= 0 else 0

    def frozen(self, cycle):
        ctrl = self.word(sec("REG_CTRL"), cycle)
        return bool(ctrl >> sec("CTRL_FREEZE") & 1) or self.pending(cycle) or cycle >= self.drain_from \
            or self.clip_count(cycle) > 0

    # coefficient lookups

    def tap(self, name, tap, row, cycle, output):
        for swap in self.swaps:
            if swap["new"] is not None and name in swap["new"] and output >= swap["switch"] and cycle < swap["end"]:
                value = swap["new"][name][tap][row]
                if name == "ffe" and tap == self.pre - 1:
                    for when, held in swap["holds"]:
                        if when < cycle:
                            value = held[row]
                return value >> sec("GUARD_W")
        return self.history[name].at(cycle)[tap][row] >> sec("GUARD_W")

    # datapath

    def level(self, m):
        if m not in self.levels:
            quiet = self.state(self.t0[m]) == sec("ST_QUIET")
            self.levels[m] = [0 if quiet else 2 * a - 15 for a in self.txsym[m]]
        return self.levels[m]

    def transmit(self, m, p):
        """The symbol the chains take for beat m: the level, or v in the THP build."""
        if m < 0 or m >= self.count:
            return 0
        if self.thp:
            return self.precoded(m)[p]
        return self.level(m)[p]

    def _precoder_taps(self, m, cycle):
        """Precoder taps as they stand in cycle for beat m: cleared from the end of I + 4, and a
        swap's new taps for every beat from its S on."""
        active = None
        for time, kind, payload in self.precoder_events:
            if kind == "init" and cycle >= time:
                active = [[0] * 24 for _ in range(PAIRS)]
            elif kind == "swap" and m >= payload[0]:
                active = payload[1]
        return active

    def precoded(self, m):
        while len(self.precoded_values) <= m:
            k = len(self.precoded_values)
            levels = self.level(k)
            first = self._precoder_taps(k, self.t0[k] + 2)
            rest = self._precoder_taps(k, self.t0[k] + 1)
            assert first is not None and rest is not None, "precoder taps unknown"
            row = []
            for p in range(PAIRS):
                if self.state(self.t0[k]) == sec("ST_QUIET"):
                    row.append(0)
                    continue
                total = levels[p] << 19
                for tap in range(1, 25):
                    past = self.precoded_values[k - tap][p] if k - tap >= 0 else 0
                    total -= (first if tap == 1 else rest)[p][tap - 1] * past
                row.append(((total >> 14) + 512) % 1024 - 512)
            self.precoded_values.append(row)
        return self.precoded_values[m]

    def trimmed(self, j, p):
        source = j - (self.bulk[p] - min(self.bulk))
        if source < 0:
            return 0
        return sat(round_shift(self.x[source][p] * 1024, 8), 14)

    def residual(self, j):
        if j in self.residuals:
            return self.residuals[j]
        values = []
        for p in range(PAIRS):
            depth = j - sec("ALIGN_OFFSET") - self.align[p]
            total = 0
            for k in range(self.taps["echo"]):
                total += self.tap("echo", k, p, self.t0[j - k] if j - k >= 0 else -1, j) * self.transmit(depth - k, p)
            for s, q in enumerate(AGGRESSORS[p]):
                for k in range(self.taps["next"]):
                    cycle = self.t0[j - k] if j - k >= 0 else -1
                    total += self.tap("next", k, 3 * p + s, cycle, j) * self.transmit(depth - k, q)
            if self.thp:
                values.append(sat(round_shift(self.trimmed(j, p) * (1 << 14) - total, 13), 16))
            else:
                values.append(sat(round_shift(self.trimmed(j, p) * 512 - total, 8), 16))
        self.residuals[j] = values
        return values

    def decision(self, n):
        """(levels, softs, errors, indices) of decision n."""
        if n < 0:
            return [0] * PAIRS, [0] * PAIRS, [0] * PAIRS, [0] * PAIRS
        if n in self.decisions:
            return self.decisions[n]
        pre = self.pre
        base = self.t0[n + pre]
        dfe_cycles = {1: base + 9, 2: base + 8, 3: base + 7, 4: base + 7}
        fext_cycles = {2: base + 8, 3: base + 7, 4: base + 8 if self.thp else base + 7}
        chain_offset = 7 if self.thp else 6
        pam2 = self.state(base + 10) in (sec("ST_EQUALIZE"), sec("ST_EXCHANGE"))
        levels, softs, errors, indices = [], [], [], []
        depth = max(self.taps["dfe"], self.taps["fext"] + 1, self.training_taps)
        history = [self.decision(n - k)[0] for k in range(1, depth + 1)]
        for p in range(PAIRS):
            total = 0
            for k in range(self.taps["ffe"]):
                i = n + pre - k
                if i >= 0:
                    total += self.tap("ffe", k, p, self.t0[i] + 6, n) * self.residual(i)[p]
            z = sat(round_shift(total, 4), 24)
            for k in range(1, 0 if self.thp else self.taps["dfe"] + 1):
                cycle = dfe_cycles.get(k, self.cycle(n - k + pre) + 11)
                z -= self.tap("dfe", k - 1, p, cycle, n) * history[k - 1][p]
            for s, q in enumerate(AGGRESSORS[p]):
                for lag in range(2, self.taps["fext"] + 2):
                    cycle = fext_cycles.get(lag, self.cycle(n - lag + pre + 5) + chain_offset)
                    coefficient = self.tap("fext", lag - 2, 3 * p + s, cycle, n)
                    if self.thp and lag >= 4:
                        z -= round_shift(coefficient * self.operand(n - lag)[q], 5)
                    else:
                        z -= coefficient * history[lag - 1][q]
            fold = 0
            if self.thp and pam2:
                # PAM2 on the training feedback filter, with b = +9 for u >= 0 and -9 below
                for k in range(1, self.training_taps + 1):
                    cycle = dfe_cycles.get(k, self.cycle(n - k + pre) + 11)
                    z -= self.tap("tfb", k - 1, p, cycle, n) * (9 if history[k - 1][p] >= 0 else -9)
            elif self.thp:
                fold = min(max((z + (1 << 18)) >> 19, -2), 2)
                z -= fold << 19
            if pam2:
                index = 12 if z >= 0 else 3
            else:
                index = min(max((z >> 15) + 8, 0), 15)
            level = 2 * index - 15
            soft = sat(round_shift(z, 6), 16)
            # the history holds the unfolded decision, which is the level outside THP.
            # A held decision holds 0 there, and outside THP its error is against 0 too.
            held = n < self.held
            levels.append(0 if held else level + 32 * fold)
            softs.append(soft)
            errors.append(sat(soft - (0 if held and not self.thp else level) * 256, 16))
            indices.append(index)
        self.decisions[n] = (levels, softs, errors, indices)
        return self.decisions[n]

    def rebuilt(self, n):
        """w(n) of every pair: the partner's precoder run on our unfolded decisions in TRACK, else 0."""
        if n < 0:
            return [0] * PAIRS
        while len(self.rebuilt_values) <= n:
            k = len(self.rebuilt_values)
            base = self.t0[k + self.pre]
            if self.state(base + 10) != sec("ST_TRACK"):
                self.rebuilt_values.append([0] * PAIRS)
                continue
            unfolded = self.decision(k)[0]
            row = []
            for p in range(PAIRS):
                total = unfolded[p] << 19
                for tap in range(1, 25):
                    cycle = base + 11 if tap == 1 else base + 10
                    past = self.rebuilt_values[k - tap][p] if k - tap >= 0 else 0
                    total -= self.tap("tfb", tap - 1, p, cycle, k) * past
                row.append(((total >> 14) + 512) % 1024 - 512)
            self.rebuilt_values.append(row)
        return self.rebuilt_values[n]

    def operand(self, n):
        """FEXT operand o(n) in Q7.5: w in TRACK, 32 u otherwise."""
        if n < 0:
            return [0] * PAIRS
        base = self.t0[n + self.pre]
        if self.state(base + 10) == sec("ST_TRACK"):
            return self.rebuilt(n)
        return [32 * u for u in self.decision(n)[0]]

    def ffe_step(self, i, p):
        if i < 0:
            return 0
        shift = self.shift("ffe", self.t0[i] + 5)
        if shift == STOP:
            return 0
        return step(self.residual(i)[p], shift, 18, self.ffe_words(i)[p])

    def ffe_words(self, i):
        """FFE dither words as they stand when residual i forms its steps."""
        while len(self.ffe_rho) <= i:
            k = len(self.ffe_rho)
            words = [self.rho[28 + p] for p in range(PAIRS)]
            self.ffe_rho.append(words)
            shift = self.shift("ffe", self.t0[k] + 5)
            if 18 < shift < STOP:
                self.dithered[28] = self.dithered.get(28, 0) + 1
                for p in range(PAIRS):
                    self.rho[28 + p] = lfsr(self.rho[28 + p])
        return self.ffe_rho[i]

    # run

    def run(self):
        for landing, priority, action in sorted(self._events(), key=lambda e: (e[0], e[1])):
            action(landing)
        for n in range(self.count - self.pre):
            self.decision(n)
        self._monitors()

    def _monitors(self):
        self.mse, self.raw, self.res = self.monitors(self.end + 1)

    def monitors(self, until):
        """M, Araw and Ares as they stand in cycle until, taken in cycle order.

        A sample is included from cycle C, so it lands at the end of C - 1
        with LEAK as it stood in C - 2, and is dropped if C - 1 is INIT."""
        assert until + 1 >= self.monitor_next, "monitors asked out of cycle order"
        leak_address = sec("REG_MSE_CFG")
        mse, raw, res = self.monitor_values
        taken, cancel = self.monitor_counts
        for cycle in range(self.monitor_next, until + 1):
            if self.state(cycle) == sec("ST_INIT") or self.state(cycle - 1) == sec("ST_INIT"):
                if self.state(cycle) == sec("ST_INIT"):
                    mse, raw, res = [0] * PAIRS, [0] * PAIRS, [0] * PAIRS
                    taken = cancel = 0
                continue
            shift = self.bits(leak_address, 0, 4, cycle - 2)
            for kind, index in self.monitor_samples.get(cycle, ()):
                if kind == "mse":
                    squares = [e * e for e in self.decision(index)[2]]
                    mse = [a + (((x << MONITOR_FRAC) - a) >> shift) for a, x in zip(mse, squares)]
                    taken = min(taken + 1, 65535)
                else:
                    trimmed = [(2 * self.trimmed(index, p)) ** 2 for p in range(PAIRS)]
                    squares = [v * v for v in self.residual(index)]
                    raw = [a + (((x << MONITOR_FRAC) - a) >> shift) for a, x in zip(raw, trimmed)]
                    res = [a + (((x << MONITOR_FRAC) - a) >> shift) for a, x in zip(res, squares)]
                    cancel = min(cancel + 1, 65535)
        self.monitor_next = max(self.monitor_next, until + 1)
        self.monitor_values = (mse, raw, res)
        self.monitor_counts = (taken, cancel)
        return mse, raw, res

    # canceller step rule

    def _init_before(self, cycle):
        """The last cycle before this one whose state was INIT, or None."""
        last = None
        for first, end in self.init_spans:
            if first <= cycle - 1:
                last = min(end, cycle - 1)
        return last

    def weight(self, cycle):
        """W_p of every pair as it stands in cycle."""
        position = bisect.bisect_right(self.weight_cycles, cycle - 1) - 1
        landed, values = self.weights[position]
        cleared = self._init_before(cycle)
        if cleared is not None and cleared >= landed:
            return [0] * PAIRS
        return values

    def _add_weight(self, landing, powers):
        cap = self.bits(sec("REG_W_CAP"), 0, 32, landing) << sec("RULE_CAP_SHIFT")
        before = self.weight(landing)
        values = []
        for p, power in enumerate(powers):
            whole, quarter = power >> 2, power & 3
            increment = (256, 215, 181, 152)[quarter] << (sec("RULE_INC_TOP") - whole)
            values.append(min(before[p] + increment, cap))
            self.capped += before[p] + increment > cap
        if self.state(landing) == sec("ST_INIT"):
            values = [0] * PAIRS
        assert landing > self.weight_cycles[-1], "W landings out of cycle order"
        self.weights.append((landing, values))
        self.weight_cycles.append(landing)

    def _powers(self, decide):
        """S_p from the monitors and the FFE main tap of G - 3, picked by the state of G."""
        read = decide - sec("RULE_READ")
        mse, _, res = self.monitors(read)
        powers = []
        for p in range(PAIRS):
            if self.state(decide) == sec("ST_CANCEL"):
                power = quarter_log(res[p]) - sec("RULE_CANCEL_BIAS") if res[p] else sec("RULE_S_MIN")
            elif mse[p]:
                main = max(abs(self._ffe_live_upper(self.pre, p, read)), 1)
                power = quarter_log(mse[p]) - 2 * quarter_log(main) + sec("RULE_MSE_BIAS")
            else:
                power = sec("RULE_S_MIN")
            powers.append(min(sec("RULE_S_MAX"), max(sec("RULE_S_MIN"), power)))
        return powers

    def _rule_shift(self, name, decide, power, weight):
        table = self.shift(name, decide)
        if table == STOP:
            return None
        if not weight:
            return 4 * table
        word = self.bits(sec("REG_STEP_OFFSET"), 0 if name == "echo" else 16, 10, decide - 1)
        offset = word - 1024 if word >> 9 else word
        rule = power // 2 + quarter_log(weight) - 4 * sec("RULE_W_FRAC") + offset
        shift = max(4 * table, rule)
        return shift if shift // 4 < STOP else None

    def _events(self):
        events = []
        pre = self.pre
        groups = sec("UPDATE_GROUPS")
        last = self.end + 1

        # initialization writes; a later INIT drops what is left of an earlier schedule
        entries = sorted(self.init_entries)
        for number, entry in enumerate(entries):
            cut = entries[number + 1] if number + 1 < len(entries) else NOT_YET
            for group in range(groups):
                landing = entry + 4 + group
                if landing < cut:
                    events.append((landing, 3, lambda w, g=group: self._init_group(w, g)))
            if entry + 4 < cut:
                events.append((entry + 4, 3, self._init_ffe_dfe))

        # first precursor hold, on in t + 1 from the controls of t, landing at the end of t + 1
        # with VALUE of t + 1, or with SOURCE set the tap's own value of t + 1
        for t in range(self.t0[0] if self.t0 else 0, last):
            state = self.state(t)
            master = self.word(sec("REG_CTRL"), t) >> sec("CTRL_MASTER") & 1
            hold = self.word(sec("REG_FFE_HOLD"), t)
            source = hold >> 30 & 1
            started = self.started[bisect.bisect_right(self.started_cycles, t) - 1][1]
            if state in (sec("ST_EQUALIZE"), sec("ST_EXCHANGE"), sec("ST_TRACK")) and not master and \
                    hold >> 31 & 1 and \
                    (not source or started):
                if source:
                    events.append((t + 1, 2, lambda w: self._hold(w, None)))
                    continue
                value = self.word(sec("REG_FFE_HOLD"), t + 1) & 0x3FFFF
                value = (value - (1 << 18) if value >> 17 else value) << sec("GUARD_W")
                events.append((t + 1, 2, lambda w, v=value: self._hold(w, v)))

        # swap commits at the end of the cycle before SWAP_PENDING falls
        for swap in self.swaps:
            if swap["end"] != NOT_YET and swap["new"] is not None:
                events.append((swap["end"] - 1, 1, lambda w, s=swap: self._commit(w, s)))

        for m in range(self.count - pre):
            decide = self.t0[m + pre] + sec("FB_DECIDE")
            events.append((decide + 1, 0, lambda w, m=m: self._feedback(w - 1, m)))
        lead = sec("EF_LEAD") + sec("FFE_PRE")
        for j in range(-lead, self.count - lead):
            decide = self.t0[j + lead] + sec("CANCEL_DECIDE")
            events.append((decide + 3, 0, lambda w, j=j: self._cancel(w - 3, j)))
        return events

    def _init_group(self, landing, group):
        for name in ("echo", "next", "fext"):
            def change(bank, group=group):
                for tap in range(group, len(bank), sec("UPDATE_GROUPS")):
                    bank[tap] = [0] * len(bank[tap])
            self.history[name].land(landing, change)

    def _init_ffe_dfe(self, landing):
        main = self.bits(FFE_INIT_ADDRESS, 0, 18, landing)
        main = (main - (1 << 18) if main >> 17 else main) << sec("GUARD_W")

        def ffe(bank):
            for tap in range(len(bank)):
                bank[tap] = [main if tap == self.pre else 0] * len(bank[tap])

        def dfe(bank):
            for tap in range(len(bank)):
                bank[tap] = [0] * len(bank[tap])
        self.history["ffe"].land(landing, ffe)
        self.history["dfe"].land(landing, dfe)
        if self.thp:
            self.history["tfb"].land(landing, dfe)

    def _hold(self, landing, value):
        self.holds += 1
        tap = self.pre - 1
        if value is None:
            self.keeps += 1
            row = list(self.history["ffe"].at(landing)[tap])
        else:
            row = [value] * len(self.history["ffe"].banks[-1][tap])

        def change(bank):
            bank[tap] = row[:]
        self.history["ffe"].land(landing, change)
        for swap in self.swaps:
            if swap["write"] < landing < swap["end"]:
                swap["holds"].append((landing, row))

    def _commit(self, landing, swap):
        for name, bank in swap["new"].items():
            new = [row[:] for row in bank]
            if name == "ffe":
                for when, held in swap["holds"]:
                    if when <= landing:
                        new[self.pre - 1] = held[:]

            def change(live, new=new):
                for tap in range(len(live)):
                    live[tap] = new[tap][:]
            self.history[name].land(landing, change)

    def _update(self, landing, name, deltas):
        limit = 1 << (sec("LIVE_W") - 1)
        self.landed[name] = self.landed.get(name, 0) + 1

        def change(bank):
            for (tap, row), delta in deltas.items():
                result = bank[tap][row] + delta
                if not -limit <= result < limit:
                    self.overflow.add(name)
                bank[tap][row] = min(max(result, -limit), limit - 1)
        self.history[name].land(landing, change)

    def _adapting(self, cycle):
        if self.state(cycle) not in (sec("ST_CANCEL"), sec("ST_EQUALIZE"), sec("ST_TRACK")):
            return False
        ctrl = self.word(sec("REG_CTRL"), cycle)
        sources = {"FREEZE": bool(ctrl >> sec("CTRL_FREEZE") & 1), "swap": self.pending(cycle),
                   "reset_req": cycle >= self.drain_from, "clip": self.clip_count(cycle) > 0}
        for name, active in sources.items():
            if active:
                self.frozen_by[name] = self.frozen_by.get(name, 0) + 1
        return not any(sources.values())

    def _feedback(self, decide, m):
        # decisions are taken in order here, which keeps the recursion shallow
        _, _, errors, _ = self.decision(m)
        if not self._adapting(decide):
            return
        pre = self.pre
        # gain gears: the FFE main tap alone
        gain = self.state(decide) == sec("ST_EQUALIZE") and \
            self.gear(decide) < self.bits(sec("REG_GEAR_LEN_1"), sec("GAIN_GEARS_LSB"), 3, decide)
        shift = self.shift("ffe", decide)
        self.gain_updates += gain and shift != STOP
        if shift != STOP:
            deltas = {}
            for k in [pre] if gain else range(self.taps["ffe"]):
                for p in range(PAIRS):
                    deltas[(k, p)] = -sgn(errors[p]) * self.ffe_step(m + pre - k, p)
            self._update(decide + 1, "ffe", deltas)
        if gain:
            return
        shift = self.shift("dfe", decide)
        if shift != STOP and not self.thp:
            deltas = {}
            rho = self.use(32, PAIRS, shift, 20)
            for k in range(1, self.taps["dfe"] + 1):
                past = self.decision(m - k)[0]
                for p in range(PAIRS):
                    deltas[(k - 1, p)] = sgn(errors[p]) * step(past[p], shift, 20, rho[p])
            self._update(decide + 1, "dfe", deltas)
        if shift != STOP and self.thp and self.state(decide) == sec("ST_EQUALIZE"):
            deltas = {}
            rho = self.use(36, PAIRS, shift, 20)
            for k in range(1, self.training_taps + 1):
                past = self.decision(m - k)[0]
                for p in range(PAIRS):
                    deltas[(k - 1, p)] = sgn(errors[p]) * step(9 if past[p] >= 0 else -9, shift, 20, rho[p])
            self._update(decide + 1, "tfb", deltas)
        shift = self.shift("fext", decide)
        if shift != STOP:
            deltas = {}
            rho = self.use(16, 3 * PAIRS, shift, 15 if self.thp else 20)
            if self.state(decide) == sec("ST_TRACK"):
                self.track_fext.append(m)
            for lag in range(2, self.taps["fext"] + 2):
                if (lag - 2) % sec("UPDATE_GROUPS") != m % sec("UPDATE_GROUPS"):
                    continue
                past, p_bits = self.decision(m - lag)[0], 20
                if self.thp and lag >= 4:
                    past, p_bits = self.operand(m - lag), 15
                for p in range(PAIRS):
                    for s, q in enumerate(AGGRESSORS[p]):
                        deltas[(lag - 2, 3 * p + s)] = sgn(errors[p]) * step(past[q], shift, p_bits, rho[3 * p + s])
            self._update(decide + 3, "fext", deltas)

    def _cancel(self, decide, j):
        if not self._adapting(decide):
            return
        pre = self.pre
        state = self.state(decide)
        if state == sec("ST_CANCEL"):
            error = self.residual(j) if j >= 0 else [0] * PAIRS
        elif self.word(sec("REG_CTRL"), decide) >> sec("CTRL_FILTERED") & 1:
            fq_cycle = decide - 2
            # the shift passes a register, so it is read a cycle before F
            fq_shift = self.bits(FILT_CFG_ADDRESS, 0, 4, fq_cycle - 1)
            error = []
            for p in range(PAIRS):
                total = 0
                for m in range(self.taps["ffe"]):
                    coefficient = self._ffe_live_upper(m, p, fq_cycle)
                    half = 1 << (fq_shift - 1) if fq_shift else 0
                    fq = sat((coefficient + half) >> fq_shift, 8)
                    eq = sat(self.decision(j - pre + m)[2][p] >> 4, 8)
                    total += fq * eq
                error.append(total)
        else:
            error = self.decision(j)[2]
        group = j % sec("UPDATE_GROUPS")
        powers = self._powers(decide)
        weights = self.weight(decide - sec("RULE_READ"))
        # the average S_p comes from must have taken 2^LEAK samples since INIT
        read = decide - sec("RULE_READ")
        count = self.monitor_counts[1 if self.state(decide) == sec("ST_CANCEL") else 0]
        armed = count >= 1 << self.bits(sec("REG_MSE_CFG"), 0, 4, read)
        if not armed:
            weights = [0] * PAIRS
        if self.shift("echo", decide) != STOP and armed:
            self._add_weight(decide + 1, powers)
        if self.bits(sec("REG_STEP_RULE"), 0, 1, decide):
            self._rule_cancel(decide, j, error, group, powers, weights)
            return
        for name in ("echo", "next"):
            shift = self.shift(name, decide)
            if shift == STOP:
                continue
            deltas = {}
            p_bits = 12 if self.thp else 17
            rho = self.use(0, PAIRS, shift, p_bits) if name == "echo" else self.use(4, 3 * PAIRS, shift, p_bits)
            for p in range(PAIRS):
                depth = j - sec("ALIGN_OFFSET") - self.align[p]
                sources = [p] if name == "echo" else AGGRESSORS[p]
                for s, q in enumerate(sources):
                    row = p if name == "echo" else 3 * p + s
                    for k in range(group, self.taps[name], sec("UPDATE_GROUPS")):
                        regressor = self.transmit(depth - k, q)
                        deltas[(k, row)] = sgn(error[p]) * step(regressor, shift, p_bits, rho[row])
            self._update(decide + 3, name, deltas)

    def _rule_cancel(self, decide, j, error, group, powers, weights):
        p_bits = 12 if self.thp else 17
        shifts = {}
        for name in ("echo", "next"):
            shifts[name] = [self._rule_shift(name, decide, powers[p], weights[p]) for p in range(PAIRS)]
            deltas = {}
            first = 0 if name == "echo" else 4
            for p in range(PAIRS):
                shift = shifts[name][p]
                if shift is None:
                    continue
                whole, scale = shift // 4 + 3, (8, 7, 6, 5)[shift % 4]
                depth = j - sec("ALIGN_OFFSET") - self.align[p]
                sources = [p] if name == "echo" else AGGRESSORS[p]
                for s, q in enumerate(sources):
                    row = p if name == "echo" else 3 * p + s
                    rho = self.rho[first + row]
                    if whole > p_bits:
                        self.dithered[first] = self.dithered.get(first, 0) + 1
                        self.rho[first + row] = lfsr(rho)
                    for k in range(group, self.taps[name], sec("UPDATE_GROUPS")):
                        regressor = scale * self.transmit(depth - k, q)
                        deltas[(k, row)] = sgn(error[p]) * step(regressor, whole, p_bits, rho)
            if deltas:
                self._update(decide + 3, name, deltas)
        self.rule_shifts.append((decide, powers, weights, shifts["echo"], shifts["next"]))

    def _ffe_live_upper(self, tap, row, cycle):
        """Upper 18 bits of a live FFE coefficient as it stands in cycle, taps past the
        wavefront of a running swap reading the new set."""
        value = self.history["ffe"].at(cycle)[tap][row]
        for swap in self.swaps:
            if swap["new"] is not None and swap["write"] < cycle < swap["end"] and \
                    cycle >= self.cycle(swap["switch"] + self.pre - tap) + 6:
                value = swap["new"]["ffe"][tap][row]
        return value >> sec("GUARD_W")
