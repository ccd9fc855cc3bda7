"""Reading and writing top-level run traces."""

from dataclasses import dataclass, field


class TraceError(Exception):
    pass


@dataclass
class Trace:
    params: dict = field(default_factory=dict)
    resets: list = field(default_factory=list)
    inputs: list = field(default_factory=list)
    writes: list = field(default_factory=list)
    write_taken: list = field(default_factory=list)
    write_commands: list = field(default_factory=list)
    write_answers: list = field(default_factory=list)
    decisions: dict = field(default_factory=dict)
    txdac: dict = field(default_factory=dict)
    irq: list = field(default_factory=list)
    reset_req: list = field(default_factory=list)
    reads: list = field(default_factory=list)
    read_beats: list = field(default_factory=list)
    read_data: list = field(default_factory=list)
    states: list = field(default_factory=list)
    retrain: list = field(default_factory=list)
    diag: list = field(default_factory=list)
    phases: list = field(default_factory=list)
    end: int = None
    _drains: list = field(default=None, repr=False)

    def reset_req_at(self, cycle):
        level = 0
        for when, value in self.reset_req:
            if when > cycle:
                break
            level = value
        return level

    def draining(self, cycle):
        """reset_req has been high in this cycle or an earlier one since the last reset."""
        if self._drains is None:
            self._drains = []
            resets = sorted(self.resets)
            for when, value in sorted(self.reset_req):
                if value and not (self._drains and self._drains[-1][1] > when):
                    after = [r for r in resets if r >= when]
                    self._drains.append((when, after[0] if after else float("inf")))
        return any(first <= cycle < stop for first, stop in self._drains)

    def drain_start(self, cycle):
        """First cycle of the drain that covers cycle, or None."""
        if not self.draining(cycle):
            return None
        return max(first for first, stop in self._drains if first <= cycle < stop)

    def write_groups(self):
        """Write commands as (cycle taken, burst count, indices of their beats in writes).

        A burst cut short by reset keeps the beats taken before it."""
        resets = sorted(self.resets)
        taken = self.write_taken
        groups = []
        position = 0
        for cycle, count in self.write_commands:
            if position >= len(taken) or taken[position] != cycle:
                raise TraceError(f"write command in cycle {cycle} does not start at a write beat")
            cut = next((r for r in resets if r > cycle), None)
            beats = []
            while position < len(taken) and len(beats) < max(count, 1) and (cut is None or taken[position] < cut):
                beats.append(position)
                position += 1
            groups.append((cycle, max(count, 1), beats))
        if position != len(taken):
            raise TraceError(f"write beat in cycle {taken[position]} belongs to no write command")
        return groups

    def packets(self):
        """m_diag transfers grouped into packets, each a list of (cycle, data, sop, eop, empty)."""
        packets = []
        current = None
        for beat in self.diag:
            if beat[2] or current is None:
                current = []
                packets.append(current)
            current.append(beat)
            if beat[3]:
                current = None
        return packets


def _hex(text):
    return int(text, 16)


def parse(lines):
    trace = Trace()
    count = 0
    for number, raw in enumerate(lines, 1):
        line = raw.strip()
        if not line:
            continue
        words = line.split()
        kind = words[0]
        try:
            if kind == "P" and len(words) == 3:
                trace.params[words[1]] = _hex(words[2])
            elif kind == "R" and len(words) == 2:
                trace.resets.append(int(words[1]))
            elif kind == "I" and len(words) == 6:
                cycle, sv, sample, tv, txsym = int(words[1]), int(words[2]), _hex(words[3]), int(words[4]), _hex(words[5])
                if sv not in (0, 1) or tv not in (0, 1):
                    raise ValueError("valid must be 0 or 1")
                trace.inputs.append((cycle, sv, sample, tv, txsym))
            elif kind == "C" and len(words) == 5:
                trace.writes.append((int(words[1]), _hex(words[2]), _hex(words[3]), _hex(words[4])))
            elif kind == "W" and len(words) == 3:
                trace.write_commands.append((int(words[1]), _hex(words[2])))
            elif kind == "A" and len(words) == 3:
                trace.write_answers.append((int(words[1]), int(words[2])))
            elif kind == "O" and len(words) == 3:
                cycle = int(words[1])
                if cycle in trace.decisions:
                    raise ValueError("two decision beats in one cycle")
                trace.decisions[cycle] = _hex(words[2])
            elif kind == "X" and len(words) == 3:
                cycle = int(words[1])
                if cycle in trace.txdac:
                    raise ValueError("two line-driver beats in one cycle")
                trace.txdac[cycle] = _hex(words[2])
            elif kind == "Q" and len(words) == 3:
                # an unknown level is kept as -1 and reported by the checker
                level = -1 if words[2].lower() in ("x", "z") else _hex(words[2])
                trace.irq.append((int(words[1]), level))
            elif kind == "D" and len(words) == 4:
                trace.reads.append((int(words[1]), _hex(words[2]), _hex(words[3])))
            elif kind == "V" and len(words) == 2:
                trace.read_beats.append(int(words[1]))
            elif kind == "L" and len(words) == 5:
                trace.read_data.append((int(words[1]), _hex(words[2]), _hex(words[3]), int(words[4])))
            elif kind == "T" and len(words) == 3:
                trace.states.append((int(words[1]), _hex(words[2])))
            elif kind == "Y" and len(words) == 2:
                trace.retrain.append(int(words[1]))
            elif kind == "G" and len(words) == 6:
                trace.diag.append((int(words[1]), _hex(words[2]), int(words[3]), int(words[4]), int(words[5])))
            elif kind == "H" and len(words) == 3:
                trace.phases.append((int(words[1]), _hex(words[2])))
            elif kind == "Z" and len(words) == 3:
                trace.reset_req.append((int(words[1]), _hex(words[2])))
            elif kind == "E" and len(words) == 2:
                if trace.end is not None:
                    raise ValueError("second end record")
                trace.end = int(words[1])
            else:
                raise ValueError("unknown record")
        except ValueError as error:
            raise TraceError(f"line {number}: cannot parse '{line}' ({error})") from None
        count += 1
    if count == 0:
        raise TraceError("empty trace")
    if trace.end is None:
        raise TraceError("no end record")
    if trace.read_data and not trace.read_beats:
        trace.read_beats = [c for c, *_ in trace.read_data]
    for name, records in (("R", trace.resets), ("I", trace.inputs), ("C", trace.writes), ("T", trace.states),
                          ("W", trace.write_commands), ("A", trace.write_answers),
                          ("H", trace.phases),
                          ("L", trace.read_data), ("G", trace.diag)):
        cycles = [r if isinstance(r, int) else r[0] for r in records]
        if cycles != sorted(cycles):
            raise TraceError(f"{name} records out of cycle order")
    if len(set(c for c, *_ in trace.inputs)) != len(trace.inputs):
        raise TraceError("two input records in one cycle")
    trace.write_taken = [c for c, *_ in trace.writes]
    trace.writes = held_writes(trace)
    return trace


def held_writes(trace):
    """Write beats moved to the cycle they act as if taken in.

    A write beat taken in cycle c acts in cycle max(c + 3, v + 1, p + 1), with v
    the last read beat returned for the reads taken before c and p the cycle the
    write before it acted in. The returned cycle is that one less 3, so the rest
    of the checker can keep counting from the cycle a beat is taken.
    """
    if not trace.reads:
        return trace.writes
    resets = sorted(trace.resets)
    commands = []
    beats = iter(sorted(trace.read_beats))
    for cycle, _, count in trace.reads:
        last = None
        for _ in range(max(count, 1)):
            last = next(beats, None)
        commands.append((cycle, last))
    moved = []
    previous = None
    for cycle, address, data, byteenable in trace.writes:
        cut = max((r for r in resets if r < cycle), default=None)
        if previous is not None and cut is not None and previous < cut:
            previous = None
        effect = cycle + 3
        for taken, last in commands:
            if taken >= cycle or (cut is not None and taken <= cut):
                continue
            if last is not None and last + 1 > effect:
                effect = last + 1
        if previous is not None:
            effect = max(effect, previous + 1)
        previous = effect
        moved.append((effect - 3, address, data, byteenable))
    return sorted(moved, key=lambda w: w[0])


def read(path):
    with open(path) as handle:
        return parse(handle)


def format_trace(trace):
    lines = [f"P {name} {value:x}" for name, value in trace.params.items()]
    records = [(c, 0, f"R {c}") for c in trace.resets]
    records += [(c, 1, f"C {c} {a:x} {d:x} {b:x}") for c, a, d, b in trace.writes]
    records += [(c, 2, f"I {c} {sv} {s:x} {tv} {t:x}") for c, sv, s, tv, t in trace.inputs]
    records += [(c, 3, f"O {c} {d:x}") for c, d in trace.decisions.items()]
    records += [(c, 4, f"X {c} {d:x}") for c, d in trace.txdac.items()]
    records += [(c, 5, f"Q {c} {v:x}") for c, v in trace.irq]
    records += [(c, 6, f"Z {c} {v:x}") for c, v in trace.reset_req]
    records += [(c, 7, f"D {c} {a:x} {n:x}") for c, a, n in trace.reads]
    records += [(c, 8, f"V {c}") for c in trace.read_beats]
    records += [(c, 9, f"L {c} {a:x} {d:08x} {r}") for c, a, d, r in trace.read_data]
    records += [(c, 10, f"T {c} {v:x}") for c, v in trace.states]
    records += [(c, 11, f"Y {c}") for c in trace.retrain]
    records += [(c, 12, f"G {c} {d:032x} {sop} {eop} {empty}") for c, d, sop, eop, empty in trace.diag]
    records += [(c, 13, f"H {c} {v:x}") for c, v in trace.phases]
    records += [(c, 14, f"W {c} {n:x}") for c, n in trace.write_commands]
    records += [(c, 15, f"A {c} {r}") for c, r in trace.write_answers]
    lines += [text for _, _, text in sorted(records)]
    lines.append(f"E {trace.end}")
    return "\n".join(lines) + "\n"
