"""Stimulus for the gate-level frozen run, and its symbol error count.

python3 -m dv.gate.frozen_case OUTDIR NAME=VALUE... writes the management
writes, the sample and transmit streams and the run constants for
sec_gate_frozen_tb. python3 -m dv.gate.frozen_case --errors OUTDIR TRACE
counts the decisions that differ from the far-end symbols.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

from dv.model.cable import CableModel, ROUND_TRIP, read_cable, simulate
from dv.model.coef import COEF_MASK, decode
from dv.model.params import AGGRESSORS, PAIRS, TRACE_PARAMS, Build, sec
from dv.model.trace import read as read_trace

CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"
CABLE = "mid"
RATE = 400
SEED = 20

# Beats from an s_txsym beat to the sample with the echo of tap 0, as the
# testbench front end has them: the m_txdac latency rounded up to a beat, the
# cable, its output register and the ADC.
ECHO_ROUND_TRIP = sec("TXDAC_LAT") + 1 + ROUND_TRIP + 2
LINE_DELAY = ECHO_ROUND_TRIP - ROUND_TRIP

# The far-end cursor sits at tap 3 of the insertion-loss response
FAR_DELAY = 3

SAMPLE_W = sec("SAMPLE_W")
SYM_IDX_W = sec("SYM_IDX_W")
SOFT_W = sec("SOFT_W")
DEC_W = sec("DEC_W")
LEVELS = 1 << SYM_IDX_W


def cable_model(build):
    """The stored mid cable, its echo and NEXT cut to the reduced spans."""
    header, values = read_cable(CASES / f"cable_{CABLE}_{RATE}.txt")
    scale = float(1 << header["shift"])
    if header["round_trip"] != ROUND_TRIP:
        raise ValueError(f"cable round trip {header['round_trip']}, expected {ROUND_TRIP}")
    phases = 1 << sec("PHASE_W")
    il = np.zeros((PAIRS, phases, 1 + max(k for _, _, k in values["il"])))
    for (pair, phase, tap), value in values["il"].items():
        il[pair, phase, tap] = value / scale
    fext = np.zeros((3 * PAIRS, phases, 1 + max(k for *_, k in values["fext"])))
    for (aggressor, victim, phase, tap), value in values["fext"].items():
        fext[3 * victim + AGGRESSORS[victim].index(aggressor), phase, tap] = value / scale
    echo = np.zeros((PAIRS, build.echo_taps))
    for (pair, tap), value in values["echo"].items():
        if tap < build.echo_taps:
            echo[pair, tap] = value / scale
    crosstalk = np.zeros((3 * PAIRS, build.next_taps))
    for (aggressor, victim, tap), value in values["next"].items():
        if tap < build.next_taps:
            crosstalk[3 * victim + AGGRESSORS[victim].index(aggressor), tap] = value / scale
    return CableModel(CABLE, RATE, il, fext, echo, crosstalk, [], [], 0.0)


def register_writes():
    """CTRL at 400 MBd without automatic start, then the bulk delays."""
    ctrl = sec("CTRL_RESET") & ~(1 << sec("CTRL_RATE")) & ~(1 << sec("CTRL_AUTO_START"))
    writes = [(sec("REG_CTRL"), ctrl)]
    for pair in range(PAIRS):
        writes.append((sec("REG_DELAY0") + pair, (ECHO_ROUND_TRIP - sec("ALIGN_OFFSET")) << 8))
    return writes


def window_writes(build):
    """The frozen set of the cable into the shadow window, mapped words only."""
    words = []
    live = sec("LIVE_BASE")
    offset_mask = (1 << sec("WIN_OFS_W")) - 1
    for line in (CASES / f"coef_{CABLE}_{RATE}.txt").read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        address, data = (int(word, 16) for word in line.split())
        if address < live:
            raise ValueError(f"register write {address:x} in the coefficient set")
        offset = address & offset_mask
        if decode(build, offset) is None:
            continue
        data &= COEF_MASK
        if data >> (sec("COEF_W") - 1):
            data |= 0xFFFFFFFF & ~COEF_MASK
        words.append((sec("SHADOW_BASE") | offset, data))
    return words


def commands(build):
    """Writes as (address, data, burst count) beats, count 0 after a burst's first beat."""
    halt = 1 << sec("CMD_HALT")
    swap = 1 << sec("CMD_SWAP") | sec("SWAP_RX") << sec("CMD_CLASS_LSB")
    singles = [(sec("REG_CMD"), halt)] + register_writes()
    beats = [(address, data, 1) for address, data in singles]
    window = window_writes(build)
    start = 0
    while start < len(window):
        count = 1
        while (start + count < len(window) and count < sec("MM_MAX_BURST")
               and window[start + count][0] == window[start][0] + count):
            count += 1
        for index in range(count):
            address, data = window[start + index]
            beats.append((address, data, count if index == 0 else 0))
        start += count
    beats.append((sec("REG_CMD"), swap, 1))
    return beats


def streams(build, beats):
    rng = np.random.default_rng(SEED)
    far_index = rng.integers(0, LEVELS, size=(beats, PAIRS))
    tx_index = rng.integers(0, LEVELS, size=(beats, PAIRS))
    far = 2 * far_index - (LEVELS - 1)
    line = np.zeros((beats, PAIRS), dtype=np.int64)
    line[LINE_DELAY:] = 2 * tx_index[:beats - LINE_DELAY] - (LEVELS - 1)
    samples = simulate(cable_model(build), far, line, seed=SEED)
    return far_index, tx_index, samples


def pack(values, width):
    word = 0
    for pair, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * pair)
    return word


def write_case(out, build, beats):
    out.mkdir(parents=True, exist_ok=True)
    mm = commands(build)
    far_index, tx_index, samples = streams(build, beats)
    (out / "mm.hex").write_text("".join(f"{count:02x}{address:04x}{data:08x}\n" for address, data, count in mm))
    stream_lines = []
    for beat in range(beats):
        txsym = pack(tx_index[beat], SYM_IDX_W)
        sample = pack(samples[beat], SAMPLE_W)
        stream_lines.append(f"{txsym:04x}{sample:010x}\n")
    (out / "stream.hex").write_text("".join(stream_lines))
    np.savetxt(out / "far.txt", far_index, fmt="%d")
    params = [f"localparam {name} = {getattr(build, attr)};\n" for name, attr in TRACE_PARAMS.items()]
    params += [f"localparam MM_BEATS = {len(mm)};\n", f"localparam STREAM_BEATS = {beats};\n",
               f"localparam FLUSH = {build.flush};\n"]
    (out / "gate_case.vh").write_text("".join(params))
    return len(mm)


def symbol_errors(out, trace_path, build):
    """Decisions from the flush on that differ from the far-end symbol sent FAR_DELAY beats before."""
    far = np.loadtxt(out / "far.txt", dtype=np.int64).reshape(-1, PAIRS)
    trace = read_trace(trace_path)
    words = [trace.decisions[cycle] for cycle in sorted(trace.decisions)]
    errors = compared = 0
    for beat in range(build.flush + build.ffe_pre, len(words)):
        decision = beat - build.ffe_pre
        if decision - FAR_DELAY >= len(far):
            break
        for pair in range(PAIRS):
            index = words[beat] >> (DEC_W * pair + SOFT_W) & (LEVELS - 1)
            compared += 1
            errors += int(index != far[decision - FAR_DELAY, pair])
    return errors, compared


def build_of(words):
    values = {}
    for word in words:
        name, _, value = word.partition("=")
        if name not in TRACE_PARAMS or not value.isdigit():
            raise ValueError(f"cannot use size '{word}'")
        values[TRACE_PARAMS[name]] = int(value)
    return Build().with_params(**values)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Gate-level frozen run: stimulus or symbol errors.")
    parser.add_argument("out", type=Path)
    parser.add_argument("sizes", nargs="*", help="NAME=VALUE sizes of the netlist")
    parser.add_argument("--beats-after-flush", type=int, default=2048)
    parser.add_argument("--errors", type=Path, default=None, metavar="TRACE")
    args = parser.parse_args(argv)
    build = build_of(args.sizes)
    if args.errors is not None:
        errors, compared = symbol_errors(args.out, args.errors, build)
        if compared == 0:
            print("symbol errors: no decision past the flush")
            return 1
        print(f"symbol errors: {errors} of {compared}")
        return 0
    # the swap lands ECHO_TAPS + SWAP_LEAD beats into the stream, well before the flush
    beats = build.flush + build.ffe_pre + args.beats_after_flush
    commands_written = write_case(args.out, build, beats)
    print(f"gate case: {commands_written} write beats, {beats} stream beats, flush at decision {build.flush}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
