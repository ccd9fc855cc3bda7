"""Shared SEC_* constants and the build parameters of one run."""

import re
from dataclasses import dataclass, field, replace
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
DEFS_PATH = ROOT / "rtl" / "sec_defs.vh"


def parse_verilog_number(text):
    text = text.replace("_", "")
    match = re.fullmatch(r"(\d*)'([sS]?)([hHdDbBoO])([0-9a-fA-F]+)", text)
    if match:
        base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(3).lower()]
        return int(match.group(4), base)
    return int(text, 10)


def read_defs(path=DEFS_PATH):
    defs = {}
    for line in Path(path).read_text().splitlines():
        match = re.match(r"\s*`define\s+(SEC_\w+)\s+(\S+)", line)
        if match:
            try:
                defs[match.group(1)] = parse_verilog_number(match.group(2))
            except ValueError:
                pass
    return defs


DEFS = read_defs()


def sec(name):
    """Value of `SEC_<name> from rtl/sec_defs.vh."""
    return DEFS["SEC_" + name]


PAIRS = sec("PAIRS")
PATHS = sec("PATHS")

# aggressor q of victim p in slot s, slots in increasing pair order
AGGRESSORS = [[q for q in range(PAIRS) if q != p] for p in range(PAIRS)]


@dataclass(frozen=True)
class Build:
    thp: int = 0
    echo_taps: int = field(default_factory=lambda: sec("ECHO_TAPS"))
    next_taps: int = field(default_factory=lambda: sec("NEXT_TAPS"))
    fext_taps: int = field(default_factory=lambda: sec("FEXT_TAPS"))
    ffe_taps: int = field(default_factory=lambda: sec("FFE_TAPS"))
    ffe_pre: int = field(default_factory=lambda: sec("FFE_PRE"))
    dfe_taps: int = field(default_factory=lambda: sec("DFE_TAPS"))

    @property
    def thp_taps(self):
        return sec("THP_TAPS")

    @property
    def fb_taps(self):
        return self.thp_taps if self.thp else self.dfe_taps

    @property
    def flush(self):
        return self.echo_taps + sec("FLUSH_EXTRA")

    @property
    def held(self):
        """Decisions below this index after reset keep level 0: the flush less
        the longest lag of the DFE (or training feedback) and FEXT terms."""
        return self.flush - max(self.fb_taps, self.fext_taps + 1)

    def with_params(self, **changes):
        return replace(self, **changes)


# trace parameter names and the Build fields they set
TRACE_PARAMS = {
    "THP": "thp",
    "ECHO_TAPS": "echo_taps",
    "NEXT_TAPS": "next_taps",
    "FEXT_TAPS": "fext_taps",
    "FFE_TAPS": "ffe_taps",
    "FFE_PRE": "ffe_pre",
    "DFE_TAPS": "dfe_taps",
}
