"""Cable models for the testbench and the accuracy bounds.

Run as python3 -m dv.model.cable OUTDIR to write the cable response and
frozen coefficient files.
"""

import argparse
import sys
from dataclasses import dataclass
from pathlib import Path

import numpy as np
from scipy import signal

from .params import AGGRESSORS, PAIRS, PATHS, Build, sec

PHASES = 1 << sec("PHASE_W")
SYMBOL_VARIANCE = ((1 << sec("SYM_IDX_W")) ** 2 - 1) / 3.0
VELOCITY = 0.68 * 299_792_458.0
RESPONSE_SHIFT = 12
ROUND_TRIP = 8
WINDOW_SYMBOLS = 512
RATES = (400, 200)

# Far-end pulse timing inside the stored insertion-loss taps
IL_PRECURSORS = 3
ECHO_PRECURSORS = 2

# Composite receive level at the ADC, in LSB rms
RECEIVE_RMS = 100.0
# Echo suppression of the analog front end ahead of the ADC. The 10 dB figure
# is the one reported for a Gigabit Ethernet front end in Lee and Razavi, "A
# 125-MHz mixed-signal echo canceller for Gigabit Ethernet on copper wire",
# IEEE Journal of Solid-State Circuits, March 2001. Echo leaks from our own
# transmit signal, so its level follows our transmit level on every cable.
HYBRID_REJECTION_DB = 10.0
# Crosstalk peaks
NEXT_BELOW_TX_DB = 30.0
FEXT_BELOW_RX_DB = 38.0
# ADC noise the testbench adds (uniform in [-n, n]) plus quantization
ADC_NOISE = 1


@dataclass(frozen=True)
class CableSpec:
    name: str
    length: float
    reflections: tuple
    seed: int


# Reflections are (distance in metres, reflection coefficient). Every one lies
# inside the echo span at 400 MBd (about 81 m).
CABLES = (
    CableSpec("short", 10.0, ((3.0, 0.05), (10.0, 0.08)), 11),
    CableSpec("mid", 50.0, ((12.0, 0.08), (31.0, 0.06), (46.0, 0.07)), 22),
    CableSpec("long", 100.0, ((25.0, 0.06), (70.0, 0.08)), 33),
)
CABLE_BY_NAME = {c.name: c for c in CABLES}


def insertion_loss_db(freq, length):
    """Twisted-pair insertion loss, a sqrt(f) skin term plus a dielectric term."""
    mhz = np.maximum(np.abs(freq) / 1e6, 1.0)
    per_100m = 1.82 * np.sqrt(mhz) + 0.0091 * mhz + 0.25 / np.sqrt(mhz)
    return per_100m * length / 100.0


def minimum_phase(log_magnitude):
    """Minimum-phase spectrum for a log magnitude on a full FFT grid (real cepstrum)."""
    count = log_magnitude.size
    cepstrum = np.fft.ifft(log_magnitude).real
    fold = np.zeros(count)
    fold[0] = cepstrum[0]
    fold[1:count // 2] = 2 * cepstrum[1:count // 2]
    fold[count // 2] = cepstrum[count // 2]
    return np.exp(np.fft.fft(fold))


class Line:
    """Continuous-time responses on a grid of PHASES samples per symbol."""

    def __init__(self, spec, rate):
        self.spec = spec
        self.rate = rate
        self.symbol = 1.0 / (rate * 1e6)
        self.step = self.symbol / PHASES
        self.count = WINDOW_SYMBOLS * PHASES
        self.freq = np.fft.fftfreq(self.count, self.step)
        self.rng = np.random.default_rng(spec.seed * 1000 + rate)

        # transmit pulse, line driver pole, receive anti-alias filter
        omega = 2 * np.pi * self.freq
        pulse = np.sinc(self.freq * self.symbol) * np.exp(-1j * np.pi * self.freq * self.symbol)
        driver = 1.0 / (1.0 + 1j * self.freq / (0.8 * rate * 1e6))
        b, a = signal.butter(2, 2 * np.pi * 0.55 * rate * 1e6, analog=True)
        _, antialias = signal.freqs(b, a, worN=np.abs(omega))
        antialias = np.where(self.freq < 0, np.conj(antialias), antialias)
        self.front = pulse * driver * antialias

    def cable(self, length):
        loss = insertion_loss_db(self.freq, length) * np.log(10) / 20.0
        delay = np.exp(-2j * np.pi * self.freq * length / VELOCITY)
        return minimum_phase(-loss) * delay

    def wave(self, spectrum):
        return np.fft.ifft(spectrum).real

    def derivative(self):
        return 2j * np.pi * self.freq * self.symbol

    def responses(self):
        spec = self.spec
        tx_peak = np.max(np.abs(self.wave(self.front)))
        far = self.wave(self.front * self.cable(spec.length))
        far_peak = np.max(np.abs(far))

        # echo: hybrid leakage plus reflections that go out and back
        hybrid = self.wave(self.front)
        hybrid *= tx_peak * 10 ** (-HYBRID_REJECTION_DB / 20) / np.max(np.abs(hybrid))
        reflections = []
        for distance, coefficient in spec.reflections:
            reflections.append(coefficient * self.wave(self.front * self.cable(2 * distance)))
        echo_wave = hybrid + sum(reflections)

        # NEXT: random coupling points over the first 30 m, differentiated
        next_waves = []
        reach = min(spec.length, 30.0)
        points = np.arange(0.25, reach, 0.5)
        shapes = [self.front * self.derivative() * self.cable(2 * d) for d in points]
        for _ in range(PATHS):
            weights = self.rng.normal(size=points.size)
            wave = self.wave(sum(w * s for w, s in zip(weights, shapes)))
            next_waves.append(wave * tx_peak * 10 ** (-NEXT_BELOW_TX_DB / 20) / np.max(np.abs(wave)))

        # FEXT: the far-end pulse differentiated, one gain per path
        fext_shape = self.wave(self.front * self.derivative() * self.cable(spec.length))
        fext_shape *= far_peak * 10 ** (-FEXT_BELOW_RX_DB / 20) / np.max(np.abs(fext_shape))
        fext_waves = [fext_shape * self.rng.uniform(0.5, 1.0) * self.rng.choice((-1, 1)) for _ in range(PATHS)]

        # slightly different pair lengths give four insertion-loss shapes
        far_waves = []
        for p in range(PAIRS):
            wave = self.wave(self.front * self.cable(spec.length * (1 + 0.01 * p)))
            shift = int(round(spec.length * 0.01 * p / VELOCITY / self.step))
            far_waves.append(np.roll(wave, -shift))
        return far_waves, echo_wave, reflections, hybrid, next_waves, fext_waves

    def sample(self, wave, start, taps):
        """Rows of phase 0..PHASES-1, taps spaced one symbol from grid index start."""
        index = start + np.arange(PHASES)[:, None] + PHASES * np.arange(taps)[None, :]
        return wave[index % self.count]


@dataclass
class CableModel:
    """Sampled responses in ADC LSB per level unit."""

    name: str
    rate: int
    il: np.ndarray        # pair, phase, tap
    fext: np.ndarray      # path 3p+s, phase, tap (victim p, aggressor slot s)
    echo: np.ndarray      # pair, tap
    next: np.ndarray      # path 3p+s, tap
    reflection_taps: list
    reflection_distances: list
    noise_variance: float


def il_taps(rate):
    return 24 if rate == 400 else 16


def fext_taps(rate):
    return 8 if rate == 400 else 6


def generate(name, rate, echo_taps=None, next_taps=None):
    build = Build()
    echo_taps = echo_taps or build.echo_taps
    next_taps = next_taps or build.next_taps
    spec = CABLE_BY_NAME[name]
    line = Line(spec, rate)
    far_waves, echo_wave, reflections, hybrid, next_waves, fext_waves = line.responses()

    # far-end grid: cursor of pair 0 at tap IL_PRECURSORS, phase 0
    peak = int(np.argmax(far_waves[0]))
    il_start = peak - IL_PRECURSORS * PHASES
    il = np.stack([line.sample(w, il_start, il_taps(rate)) for w in far_waves])
    fext = np.stack([line.sample(w, il_start, fext_taps(rate)) for w in fext_waves])

    # echo and NEXT at our own phase, tap 0 ECHO_PRECURSORS symbols before the hybrid peak
    echo_start = int(np.argmax(np.abs(hybrid))) - ECHO_PRECURSORS * PHASES
    echo_row = line.sample(echo_wave, echo_start, echo_taps)[0]
    echo = np.stack([echo_row * (1 + 0.03 * p) for p in range(PAIRS)])
    nxt = np.stack([line.sample(w, echo_start, next_taps)[0] for w in next_waves])
    positions = [int(np.argmax(np.abs(line.sample(r, echo_start, echo_taps)[0]))) for r in reflections]

    # analog gain so the composite receive level sits at RECEIVE_RMS
    power = SYMBOL_VARIANCE * (np.sum(il[0, 0] ** 2) + np.sum(echo[0] ** 2)
                               + sum(np.sum(nxt[s] ** 2) for s in range(3))
                               + sum(np.sum(fext[s, 0] ** 2) for s in range(3)))
    gain = RECEIVE_RMS / np.sqrt(power)
    noise = ADC_NOISE * (ADC_NOISE + 1) / 3.0 + 1.0 / 12.0
    return CableModel(name, rate, il * gain, fext * gain, echo * gain, nxt * gain, positions,
                      [d for d, _ in spec.reflections], noise)


def echo_to_noise_db(model):
    """Raw echo power of the weakest pair against the ADC noise."""
    raw = SYMBOL_VARIANCE * np.min(np.sum(model.echo ** 2, axis=1))
    return 10 * np.log10(raw / model.noise_variance)


def quantized(values):
    return np.round(np.asarray(values) * (1 << RESPONSE_SHIFT)).astype(np.int64)


def write_cable(model, path, command):
    lines = [f"# generated by {command}; do not edit",
             f"# cable {model.name}, {model.rate} MBd, responses in ADC LSB per level unit times 2^shift",
             f"# far-end cursor at il tap {IL_PRECURSORS} of phase 0; echo tap 0 arrives round_trip beats "
             "after the line word",
             f"# reflections (distance m, echo tap): "
             + ", ".join(f"{d:g} {t}" for d, t in zip(model.reflection_distances, model.reflection_taps)),
             f"shift {RESPONSE_SHIFT}",
             f"round_trip {ROUND_TRIP}"]
    il = quantized(model.il)
    fext = quantized(model.fext)
    for p in range(PAIRS):
        for phase in range(PHASES):
            lines += [f"il {p} {phase} {k} {v}" for k, v in enumerate(il[p, phase]) if v]
    for p in range(PAIRS):
        for s, q in enumerate(AGGRESSORS[p]):
            for phase in range(PHASES):
                lines += [f"fext {q} {p} {phase} {k} {v}" for k, v in enumerate(fext[3 * p + s, phase]) if v]
    echo = quantized(model.echo)
    for p in range(PAIRS):
        lines += [f"echo {p} {k} {v}" for k, v in enumerate(echo[p])]
    nxt = quantized(model.next)
    for p in range(PAIRS):
        for s, q in enumerate(AGGRESSORS[p]):
            lines += [f"next {q} {p} {k} {v}" for k, v in enumerate(nxt[3 * p + s]) if v]
    Path(path).write_text("\n".join(lines) + "\n")


def read_cable(path):
    """Integer responses back from a cable file, as the testbench sees them."""
    values = {"il": {}, "fext": {}, "echo": {}, "next": {}}
    header = {}
    for line in Path(path).read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        words = line.split()
        if words[0] in values:
            values[words[0]][tuple(int(w) for w in words[1:-1])] = int(words[-1])
        else:
            header[words[0]] = int(words[1])
    return header, values


def simulate(model, far_levels, line_levels, phase=0, noise=ADC_NOISE, seed=1):
    """ADC samples the way the testbench cable and ADC models make them.

    Sample beat m carries the far-end levels up to beat m and the echo of
    line level m - ROUND_TRIP - k, all in integer arithmetic on the stored
    responses, then rounding, uniform noise and clipping at the rails.
    """
    far = np.asarray(far_levels, dtype=np.int64) << sec("TXDAC_FRAC")
    line = np.asarray(line_levels, dtype=np.int64) << sec("TXDAC_FRAC")
    count = far.shape[0]
    il = quantized(model.il)
    fext = quantized(model.fext)
    echo = quantized(model.echo)
    nxt = quantized(model.next)
    delayed = np.zeros_like(line)
    delayed[ROUND_TRIP:] = line[:count - ROUND_TRIP]
    analog = np.zeros((count, PAIRS), dtype=np.int64)
    for p in range(PAIRS):
        total = np.convolve(far[:, p], il[p, phase])[:count]
        total += np.convolve(delayed[:, p], echo[p])[:count]
        for s, q in enumerate(AGGRESSORS[p]):
            total += np.convolve(far[:, q], fext[3 * p + s, phase])[:count]
            total += np.convolve(delayed[:, q], nxt[3 * p + s])[:count]
        analog[:, p] = total
    shift = RESPONSE_SHIFT + sec("TXDAC_FRAC")
    code = (analog + (1 << (shift - 1))) >> shift
    if noise:
        code += np.random.default_rng(seed).integers(-noise, noise + 1, size=code.shape)
    top = (1 << (sec("SAMPLE_W") - 1)) - 1
    return np.clip(code, -top - 1, top)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write cable responses and frozen coefficient sets.")
    parser.add_argument("outdir")
    args = parser.parse_args(argv)
    from .mmse import write_coefficients, solve

    out = Path(args.outdir)
    out.mkdir(parents=True, exist_ok=True)
    command = "make cases (python3 -m dv.model.cable dv/tests/cases)"
    for spec in CABLES:
        for rate in RATES:
            model = generate(spec.name, rate)
            write_cable(model, out / f"cable_{spec.name}_{rate}.txt", command)
            solution = solve(model)
            write_coefficients(model, solution, out / f"coef_{spec.name}_{rate}.txt", command)
            print(f"{spec.name} {rate} MBd: SNR {solution.snr_db:.1f} dB, delay {solution.delay}, "
                  f"raw echo {echo_to_noise_db(model):.1f} dB above the ADC noise, "
                  f"reflections at taps {model.reflection_taps}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
